rtl/pkg/cb_pkg.sv
rtl/if/cb_hit_if.sv
rtl/if/cb_sample_if.sv
rtl/if/cb_timer_if.sv
rtl/if/cb_cfg_if.sv
rtl/if/cb_tbl_if.sv
rtl/if/cb_stat_if.sv
rtl/if/cb_ingest_if.sv
rtl/mem/cb_ram_1p.sv
rtl/mem/cb_ram_ff.sv
rtl/hit/cb_hit_ingest.sv
rtl/hit/cb_tagged_queue.sv
rtl/hit/cb_noise_conditioner.sv
rtl/hit/cb_hit_port.sv
rtl/sva/cb_hit_ingest_chk.sv
rtl/sva/cb_hit_conditioner_chk.sv
rtl/sva/cb_hit_port_chk.sv
dv/unit/hit_port/hit_port_model_pkg.sv
dv/unit/hit_port/tb_hit_port.sv
