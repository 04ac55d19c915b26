// APB4 registers, parameter queue, counters, table access and interrupts.
module cb_regs
  import cb_pkg::*;
#(
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    parameter int CoreLanes = CoreLanesFull,
    parameter int NumTargets = NumPortsFull + NumCoresFull
) (
    input  logic          clk,
    input  logic          rst_n,
    cb_apb_if.sub         apb,
    cb_cfg_if.regs        cfg,
    cb_tbl_if.host        tbl,
    cb_stat_if.regs       stat,
    output logic          irq
);
  // STUB
  assign apb.prdata = '0;
  assign apb.pready = 1'b0;
  assign apb.pslverr = 1'b0;
  assign cfg.init_busy = 1'b1;
  assign cfg.paused = 1'b0;
  assign cfg.glob = '0;
  assign cfg.pq = '0;
  assign cfg.ws_pause = 1'b1;
  assign cfg.ws_commit_pending = 1'b0;
  assign cfg.ws_pq_full = 1'b0;
  assign cfg.ws_pq_idx = '0;
  assign cfg.ws_fe = '0;
  assign cfg.stuck_clear = '0;
  assign tbl.req = 1'b0;
  assign tbl.we = 1'b0;
  assign tbl.sel = TblChannel;
  assign tbl.index = '0;
  assign tbl.wdata = '0;
  assign irq = 1'b0;
endmodule
