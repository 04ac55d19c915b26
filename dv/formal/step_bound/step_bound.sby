# Unbounded: k-induction over 4 cycles, with the harness invariants as induction lemmas
[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top cb_step_sequencer_fv cb_pkg.sv cb_cfg_if.sv cb_desc_if.sv cb_pool_rd_if.sv cb_evbus_if.sv cb_readout_if.sv cb_stat_if.sv cb_lane_merge.sv cb_spike_router.sv cb_step_sequencer.sv cb_step_sequencer_fv.sv
prep -top cb_step_sequencer_fv

[files]
../../../rtl/pkg/cb_pkg.sv
../../../rtl/if/cb_cfg_if.sv
../../../rtl/if/cb_desc_if.sv
../../../rtl/if/cb_pool_rd_if.sv
../../../rtl/if/cb_evbus_if.sv
../../../rtl/if/cb_readout_if.sv
../../../rtl/if/cb_stat_if.sv
../../../rtl/seq/cb_lane_merge.sv
../../../rtl/seq/cb_spike_router.sv
../../../rtl/seq/cb_step_sequencer.sv
cb_step_sequencer_fv.sv
