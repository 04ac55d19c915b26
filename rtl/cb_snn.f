rtl/pkg/cb_pkg.sv
rtl/core/cb_secded_pkg.sv
rtl/if/cb_hit_if.sv
rtl/if/cb_sample_if.sv
rtl/if/cb_timer_if.sv
rtl/if/cb_desc_if.sv
rtl/if/cb_pool_rd_if.sv
rtl/if/cb_evbus_if.sv
rtl/if/cb_readout_if.sv
rtl/if/cb_decision_if.sv
rtl/if/cb_cfg_if.sv
rtl/if/cb_tbl_if.sv
rtl/if/cb_stat_if.sv
rtl/if/cb_ingest_if.sv
rtl/if/cb_wgt_if.sv
rtl/if/cb_apb_if.sv
rtl/if/cb_axis_if.sv
rtl/mem/cb_ram_1p.sv
rtl/mem/cb_ram_2p.sv
rtl/mem/cb_ram_ff.sv
rtl/hit/cb_hit_ingest.sv
rtl/hit/cb_tagged_queue.sv
rtl/hit/cb_noise_conditioner.sv
rtl/hit/cb_hit_port.sv
rtl/bin/cb_bin_pkg.sv
rtl/bin/cb_window_timer.sv
rtl/bin/cb_sample_queue.sv
rtl/bin/cb_xbar.sv
rtl/bin/cb_radix_pass.sv
rtl/bin/cb_pool_lane.sv
rtl/bin/cb_desc_queue.sv
rtl/bin/cb_bin_front.sv
rtl/bin/cb_time_binner.sv
rtl/seq/cb_lane_merge.sv
rtl/seq/cb_spike_router.sv
rtl/seq/cb_step_sequencer.sv
rtl/core/cb_secded_enc.sv
rtl/core/cb_secded_dec.sv
rtl/core/cb_synapse_mem.sv
rtl/core/cb_scrubber.sv
rtl/core/cb_decay_unit.sv
rtl/core/cb_neuron_core.sv
rtl/core/cb_core_slice.sv
rtl/out/cb_argmax.sv
rtl/out/cb_trigger_queue.sv
rtl/out/cb_record_fifo.sv
rtl/out/cb_readout.sv
rtl/out/cb_trigger_out.sv
rtl/regs/cb_regs_pkg.sv
rtl/regs/cb_apb_sub.sv
rtl/regs/cb_param_queue.sv
rtl/regs/cb_counters.sv
rtl/regs/cb_table_access.sv
rtl/regs/cb_reg_store.sv
rtl/regs/cb_regs.sv
rtl/top/cb_snn.sv
