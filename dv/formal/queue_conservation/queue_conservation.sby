# Bounded: depth 6 at a queue depth of 4, a few pushes and pops after reset. Deeper runs
# did not finish within ten minutes. The invariants of the harness are checked as well, see
# doc/verification.rst for the induction that did not close.
[options]
mode bmc
depth 6
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top cb_desc_queue_fv -G Depth=4 cb_pkg.sv cb_desc_if.sv cb_ram_2p.sv cb_bin_pkg.sv cb_desc_queue.sv cb_desc_queue_fv.sv
prep -top cb_desc_queue_fv

[files]
../../../rtl/pkg/cb_pkg.sv
../../../rtl/if/cb_desc_if.sv
../../../rtl/mem/cb_ram_2p.sv
../../../rtl/bin/cb_bin_pkg.sv
../../../rtl/bin/cb_desc_queue.sv
cb_desc_queue_fv.sv
