# Bounded: depth 22, which takes a step of up to two events per lane from its first sample to
# its popped descriptor. Same harness as bin_conservation, with the released side checked.
[options]
mode bmc
depth 22
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top cb_time_binner_fv cb_pkg.sv cb_timer_if.sv cb_cfg_if.sv cb_sample_if.sv cb_desc_if.sv cb_pool_rd_if.sv cb_stat_if.sv cb_ram_ff.sv cb_ram_2p.sv cb_bin_pkg.sv cb_window_timer.sv cb_sample_queue.sv cb_xbar.sv cb_radix_pass.sv cb_pool_lane.sv cb_desc_queue.sv cb_bin_front.sv cb_time_binner.sv cb_time_binner_fv.sv
hierarchy -top cb_time_binner_fv
cutpoint w:u_binner.u_front.info_valid w:u_binner.u_front.info w:timer.now
prep -top cb_time_binner_fv
chformal -assert -remove * c:a_never_over_resolved c:a_conserved_at_rest %u %d

[files]
../../../rtl/pkg/cb_pkg.sv
../../../rtl/if/cb_timer_if.sv
../../../rtl/if/cb_cfg_if.sv
../../../rtl/if/cb_sample_if.sv
../../../rtl/if/cb_desc_if.sv
../../../rtl/if/cb_pool_rd_if.sv
../../../rtl/if/cb_stat_if.sv
../../../rtl/mem/cb_ram_ff.sv
../../../rtl/mem/cb_ram_2p.sv
../../../rtl/bin/cb_bin_pkg.sv
../../../rtl/bin/cb_window_timer.sv
../../../rtl/bin/cb_sample_queue.sv
../../../rtl/bin/cb_xbar.sv
../../../rtl/bin/cb_radix_pass.sv
../../../rtl/bin/cb_pool_lane.sv
../../../rtl/bin/cb_desc_queue.sv
../../../rtl/bin/cb_bin_front.sv
../../../rtl/bin/cb_time_binner.sv
../bin_conservation/cb_time_binner_fv.sv
