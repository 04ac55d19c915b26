[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang --top cb_synapse_mem_fv cb_pkg.sv cb_secded_pkg.sv cb_wgt_if.sv cb_ram_1p.sv cb_secded_enc.sv cb_secded_dec.sv cb_scrubber.sv cb_synapse_mem.sv cb_synapse_mem_fv.sv
prep -top cb_synapse_mem_fv

[files]
../../../rtl/pkg/cb_pkg.sv
../../../rtl/core/cb_secded_pkg.sv
../../../rtl/if/cb_wgt_if.sv
../../../rtl/mem/cb_ram_1p.sv
../../../rtl/core/cb_secded_enc.sv
../../../rtl/core/cb_secded_dec.sv
../../../rtl/core/cb_scrubber.sv
../../../rtl/core/cb_synapse_mem.sv
cb_synapse_mem_fv.sv
