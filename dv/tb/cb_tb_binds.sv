// Bind of the testbench monitors into the engine.
module cb_tb_binds;
  bind cb_step_sequencer cb_tb_seq_mon u_tb_seq_mon (
      .clk            (clk),
      .rst_n          (rst_n),
      .mon_step_valid (mon_step_valid),
      .mon_step_gsn   (mon_step_gsn),
      .mon_step_start (mon_step_start),
      .mon_step_cycles(mon_step_cycles),
      .mon_step_shed  (mon_step_shed),
      .mon_n_in       (mon_n_in),
      .mon_n_s1       (mon_n_s1),
      .mon_n_s2       (mon_n_s2)
  );

  bind cb_core_slice cb_tb_core_mon #(
      .Core     (Core),
      .CoreLanes(CoreLanes)
  ) u_tb_core_mon (
      .clk            (clk),
      .rst_n          (rst_n),
      .mon_wb_valid   (mon_wb_valid),
      .mon_wb_layer   (mon_wb_layer),
      .mon_wb_row     (mon_wb_row),
      .mon_fire_valid (mon_fire_valid),
      .mon_fire_layer (mon_fire_layer),
      .mon_fire_spikes(mon_fire_spikes)
  );

  bind cb_readout cb_tb_readout_mon #(
      .CoreLanes(CoreLanes)
  ) u_tb_readout_mon (
      .clk          (clk),
      .rst_n        (rst_n),
      .mon_ro_valid (mon_ro_valid),
      .mon_ro_values(mon_ro_values)
  );

  bind cb_ram_1p cb_tb_ram_probe #(
      .Depth(Depth),
      .Width(Width)
  ) u_tb_probe ();

  bind cb_ram_ff cb_tb_ff_probe #(
      .Depth(Depth),
      .Width(Width)
  ) u_tb_ff_probe (
      .clk(clk)
  );
endmodule
