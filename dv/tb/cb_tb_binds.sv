// Bind of the testbench monitors into the engine.
module cb_tb_binds;
  bind cb_step_sequencer cb_tb_seq_mon u_tb_seq_mon (
      .clk            (clk),
      .rst_n          (rst_n),
      .mon_step_valid (step_end),
      .mon_step_gsn   (step_q.gsn),
      .mon_step_start (start_q),
      .mon_step_cycles(cycles_q),
      .mon_step_shed  (shed_q),
      .mon_n_in       (n_in_q),
      .mon_n_s1       (n_s1_q),
      .mon_n_s2       (n_s2_q)
  );

  bind cb_neuron_core cb_tb_core_mon #(
      .Core     (Core),
      .CoreLanes(CoreLanes)
  ) u_tb_core_mon (
      .clk            (clk),
      .rst_n          (rst_n),
      .mon_wb_valid   (wb_valid & ~cfg.init_busy),
      .mon_wb_layer   (wb_layer),
      .mon_wb_row     (wb_row),
      .mon_fire_valid (fire_now),
      .mon_fire_layer (fire_layer),
      .mon_fire_spikes(fire_spike)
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
