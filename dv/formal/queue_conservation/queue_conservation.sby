# Unbounded: 1-induction at the full queue depth of 32 with the release group invariant at
# every entry, about ten minutes on a loaded machine.
[options]
mode prove
depth 1
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang --top cb_desc_queue_fv cb_pkg.sv cb_desc_if.sv cb_ram_2p.sv cb_bin_pkg.sv cb_desc_queue.sv cb_desc_queue_fv.sv
prep -top cb_desc_queue_fv

[files]
../../../rtl/pkg/cb_pkg.sv
../../../rtl/if/cb_desc_if.sv
../../../rtl/mem/cb_ram_2p.sv
../../../rtl/bin/cb_bin_pkg.sv
../../../rtl/bin/cb_desc_queue.sv
cb_desc_queue_fv.sv
