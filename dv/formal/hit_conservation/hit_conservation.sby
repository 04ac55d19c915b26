# Unbounded: 1-induction over the invariants of the harness, with the hit balance split at the
# ingest FIFO and kept per channel for the conditioner.
[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top cb_hit_port_fv cb_pkg.sv cb_hit_if.sv cb_sample_if.sv cb_timer_if.sv cb_cfg_if.sv cb_tbl_if.sv cb_stat_if.sv cb_ingest_if.sv cb_ram_ff.sv cb_ram_1p.sv cb_hit_ingest.sv cb_tagged_queue.sv cb_noise_conditioner.sv cb_hit_port.sv cb_hit_port_fv.sv
prep -top cb_hit_port_fv

[files]
../../../rtl/pkg/cb_pkg.sv
../../../rtl/if/cb_hit_if.sv
../../../rtl/if/cb_sample_if.sv
../../../rtl/if/cb_timer_if.sv
../../../rtl/if/cb_cfg_if.sv
../../../rtl/if/cb_tbl_if.sv
../../../rtl/if/cb_stat_if.sv
../../../rtl/if/cb_ingest_if.sv
../../../rtl/mem/cb_ram_ff.sv
../../../rtl/mem/cb_ram_1p.sv
../../../rtl/hit/cb_hit_ingest.sv
../../../rtl/hit/cb_tagged_queue.sv
../../../rtl/hit/cb_noise_conditioner.sv
../../../rtl/hit/cb_hit_port.sv
cb_hit_port_fv.sv
