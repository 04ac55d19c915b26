rtl/sva/cb_binner_chk.sv
rtl/sva/cb_bin_lane_chk.sv
rtl/sva/cb_bin_queue_chk.sv
rtl/sva/cb_bin_desc_chk.sv
rtl/sva/cb_regs_chk.sv
rtl/sva/cb_hit_port_chk.sv
rtl/sva/cb_hit_ingest_chk.sv
rtl/sva/cb_hit_conditioner_chk.sv
rtl/sva/cb_out_chk.sv
rtl/sva/cb_readout_chk.sv
rtl/sva/cb_seq_chk.sv
rtl/sva/cb_core_chk.sv
rtl/sva/cb_bin_conservation_chk.sv
rtl/sva/cb_seal_masked_chk.sv
