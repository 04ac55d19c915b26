// Readout accumulation and decision rules.
module cb_readout
  import cb_pkg::*;
#(
    parameter int CoreLanes = CoreLanesFull
) (
    input logic           clk,
    input logic           rst_n,
    cb_cfg_if.unit        cfg,
    cb_readout_if.readout ro,
    cb_stat_if.err        err,
    cb_decision_if.readout dec
);
  // STUB
  assign dec.dec_valid = 1'b0;
  assign dec.dec_trigger = 1'b0;
  assign dec.dec_t_end = '0;
  assign dec.dec_latency = '0;
  assign dec.dec_win_seq = '0;
  assign dec.rec_valid = 1'b0;
  assign dec.rec = '0;
  assign dec.rec_pq_idx = '0;
endmodule
