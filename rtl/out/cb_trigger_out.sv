// Trigger alignment, record FIFO and AXI4-Stream manager.
module cb_trigger_out
  import cb_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    cb_cfg_if.trig        cfg,
    cb_timer_if.port      timer,
    cb_decision_if.trig   dec,
    cb_axis_if.mgr        axis,
    cb_stat_if.trig       stat,
    output logic          trigger
);
  // STUB
  assign cfg.rec_done = 1'b0;
  assign cfg.rec_pq_idx = '0;
  assign axis.tdata = '0;
  assign axis.tvalid = 1'b0;
  assign axis.tlast = 1'b1;
  assign stat.rec_written = 1'b0;
  assign stat.rec_dropped = 1'b0;
  assign stat.trig_issued = 1'b0;
  assign stat.trig_late = 1'b0;
  assign stat.trig_dropped = 1'b0;
  assign stat.degraded = 1'b0;
  assign trigger = 1'b0;
endmodule
