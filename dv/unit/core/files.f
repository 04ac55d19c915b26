rtl/pkg/cb_pkg.sv
rtl/if/cb_cfg_if.sv
rtl/if/cb_tbl_if.sv
rtl/if/cb_evbus_if.sv
rtl/if/cb_readout_if.sv
rtl/if/cb_stat_if.sv
rtl/if/cb_wgt_if.sv
rtl/mem/cb_ram_1p.sv
rtl/mem/cb_ram_ff.sv
rtl/core/cb_secded_pkg.sv
rtl/core/cb_secded_enc.sv
rtl/core/cb_secded_dec.sv
rtl/core/cb_scrubber.sv
rtl/core/cb_synapse_mem.sv
rtl/core/cb_decay_unit.sv
rtl/core/cb_neuron_core.sv
rtl/core/cb_core_slice.sv
rtl/regs/cb_counters.sv
rtl/sva/cb_core_chk.sv
dv/unit/core/tb_core.sv
