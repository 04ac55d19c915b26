// One front-end port: hit ingest followed by the noise conditioner.
module cb_hit_port
  import cb_pkg::*;
#(
    parameter int Port = 0,
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    parameter int NumTargets = NumPortsFull + NumCoresFull
) (
    input logic           clk,
    input logic           rst_n,
    cb_hit_if.dst         hit,
    cb_timer_if.port      timer,
    cb_cfg_if.unit        cfg,
    cb_tbl_if.target      tbl,
    cb_stat_if.hit        stat,
    cb_sample_if.src      smp
);
  // STUB
  assign hit.ready = 1'b0;
  assign smp.valid = 1'b0;
  assign smp.data = '0;
  assign tbl.ack[Port] = 1'b0;
  assign tbl.rdata[Port] = '0;
  assign stat.hit_accepted[Port] = 1'b0;
  assign stat.rej_parity[Port] = 1'b0;
  assign stat.rej_range[Port] = 1'b0;
  assign stat.rej_timestamp[Port] = 1'b0;
  assign stat.rej_duplicate[Port] = 1'b0;
  assign stat.rej_threshold[Port] = 1'b0;
  assign stat.masked[Port] = 1'b0;
  assign stat.stuck_event[Port] = 1'b0;
  assign stat.mask_state[Port] = '0;
  assign stat.stuck_state[Port] = '0;
endmodule
