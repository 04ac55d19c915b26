// Flat-port shell of the readout for equivalence runs on planted faults.
module cb_readout_eqy
  import cb_pkg::*;
#(
    parameter int CoreLanes = 4,
    parameter int NumCores  = 2
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  init_busy,
    input  logic                                  paused,
    input  glob_cfg_t                             glob,
    input  win_params_t [  PqDepth-1:0]           pq,
    input  logic        [ NumCores-1:0][     1:0] ded,
    input  logic        [ NumCores-1:0]           parity,
    input  logic                                  ro_valid,
    input  logic        [CoreLanes-1:0][MemW-1:0] ro_v,
    input  logic        [CoreLanes-1:0]           ro_spike,
    input  logic        [    WseqW-1:0]           win_seq,
    input  logic        [    StepW-1:0]           step,
    input  logic                                  last,
    input  logic                                  eos,
    input  logic        [      PqW-1:0]           pq_idx,
    input  logic        [    TimeW-1:0]           t_end,
    input  logic                                  shed_mode,
    input  logic        [    HitsW-1:0]           shed_hits,
    input  logic        [    HitsW-1:0]           masked_hits,
    output logic                                  dec_valid,
    output logic                                  dec_trigger,
    output logic        [    TimeW-1:0]           dec_t_end,
    output logic        [ TrigLatW-1:0]           dec_latency,
    output logic        [    WseqW-1:0]           dec_win_seq,
    output logic                                  rec_valid,
    output record_t                               rec,
    output logic        [      PqW-1:0]           rec_pq_idx
);

  cb_cfg_if cfg ();
  cb_readout_if #(.CoreLanes(CoreLanes)) ro ();
  cb_stat_if #(.NumCores(NumCores)) stat ();
  cb_decision_if dec ();

  // INPUTS
  assign cfg.init_busy   = init_busy;
  assign cfg.paused      = paused;
  assign cfg.glob        = glob;
  assign cfg.pq          = pq;
  assign cfg.stuck_clear = '0;
  assign stat.ded        = ded;
  assign stat.parity     = parity;
  assign ro.ro_valid     = ro_valid;
  assign ro.ro_v         = ro_v;
  assign ro.ro_spike     = ro_spike;
  assign ro.win_seq      = win_seq;
  assign ro.step         = step;
  assign ro.last         = last;
  assign ro.eos          = eos;
  assign ro.pq_idx       = pq_idx;
  assign ro.t_end        = t_end;
  assign ro.shed_mode    = shed_mode;
  assign ro.shed_hits    = shed_hits;
  assign ro.masked_hits  = masked_hits;

  cb_readout #(
      .CoreLanes(CoreLanes)
  ) u_readout (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ro   (ro),
      .err  (stat),
      .dec  (dec)
  );

  // OUTPUTS
  assign dec_valid   = dec.dec_valid;
  assign dec_trigger = dec.dec_trigger;
  assign dec_t_end   = dec.dec_t_end;
  assign dec_latency = dec.dec_latency;
  assign dec_win_seq = dec.dec_win_seq;
  assign rec_valid   = dec.rec_valid;
  assign rec         = dec.rec;
  assign rec_pq_idx  = dec.rec_pq_idx;

endmodule
