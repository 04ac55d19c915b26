// Window timer, crossbar, pooling lanes, event pools and release schedule.
module cb_time_binner
  import cb_pkg::*;
#(
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull
) (
    input logic             clk,
    input logic             rst_n,
    input logic             window_start,
    input logic [TagW-1:0]  window_tag,
    input logic             eos,
    cb_timer_if.timer       timer,
    cb_cfg_if.binner        cfg,
    cb_sample_if.dst        smp [NumPorts],
    cb_desc_if.binner       desc,
    cb_pool_rd_if.pool      pool [NumPorts],
    cb_stat_if.binner       stat
);
  // STUB
  assign timer.now = '0;
  assign timer.rt_valid = 1'b0;
  assign timer.rt_gsn = '0;
  assign timer.seal_ptr = '0;
  assign timer.win_valid = '0;
  assign timer.win_base_gsn = '0;
  assign timer.win_last_step = '0;
  assign cfg.ws_accept = 1'b0;
  assign cfg.ws_refuse = 1'b0;
  for (genvar p = 0; p < NumPorts; p++) begin : g_p
    assign smp[p].ready = 1'b0;
    assign pool[p].rd_data = '0;
  end
  assign desc.valid = 1'b0;
  assign desc.head = '0;
  assign desc.backlog = '0;
  assign stat.win_opened = 1'b0;
  assign stat.win_refused = 1'b0;
  assign stat.release_miss = 1'b0;
  assign stat.pool_stall = 1'b0;
  assign stat.window_open = 1'b0;
  assign stat.backlog = '0;
endmodule
