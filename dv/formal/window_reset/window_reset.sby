[options]
mode prove
timeout 480

[engines]
abc pdr

[script]
read_slang --top cb_core_slice_fv cb_pkg.sv cb_secded_pkg.sv cb_cfg_if.sv cb_tbl_if.sv cb_evbus_if.sv cb_readout_if.sv cb_stat_if.sv cb_wgt_if.sv cb_ram_ff.sv cb_ram_1p.sv cb_secded_enc.sv cb_secded_dec.sv cb_scrubber.sv cb_synapse_mem.sv cb_decay_unit.sv cb_neuron_core.sv cb_core_slice.sv cb_core_slice_fv.sv
prep -top cb_core_slice_fv

[files]
../../../rtl/pkg/cb_pkg.sv
../../../rtl/core/cb_secded_pkg.sv
../../../rtl/if/cb_cfg_if.sv
../../../rtl/if/cb_tbl_if.sv
../../../rtl/if/cb_evbus_if.sv
../../../rtl/if/cb_readout_if.sv
../../../rtl/if/cb_stat_if.sv
../../../rtl/if/cb_wgt_if.sv
../../../rtl/mem/cb_ram_ff.sv
../../../rtl/mem/cb_ram_1p.sv
../../../rtl/core/cb_secded_enc.sv
../../../rtl/core/cb_secded_dec.sv
../../../rtl/core/cb_scrubber.sv
../../../rtl/core/cb_synapse_mem.sv
../../../rtl/core/cb_decay_unit.sv
../../../rtl/core/cb_neuron_core.sv
../../../rtl/core/cb_core_slice.sv
cb_core_slice_fv.sv
