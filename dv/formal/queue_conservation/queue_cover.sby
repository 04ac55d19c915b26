# Reachability of the properties of queue_conservation: a followed entry that joined a group
# pops with hits, and the queue fills up after it left.
[options]
mode cover
depth 40
timeout 600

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
