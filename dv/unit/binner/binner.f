rtl/pkg/cb_pkg.sv
rtl/if/cb_sample_if.sv
rtl/if/cb_timer_if.sv
rtl/if/cb_desc_if.sv
rtl/if/cb_pool_rd_if.sv
rtl/if/cb_cfg_if.sv
rtl/if/cb_stat_if.sv
rtl/mem/cb_ram_2p.sv
rtl/mem/cb_ram_ff.sv
rtl/bin/cb_bin_pkg.sv
rtl/bin/cb_window_timer.sv
rtl/bin/cb_sample_queue.sv
rtl/bin/cb_xbar.sv
rtl/bin/cb_radix_pass.sv
rtl/bin/cb_pool_lane.sv
rtl/bin/cb_desc_queue.sv
rtl/bin/cb_bin_front.sv
rtl/bin/cb_time_binner.sv
