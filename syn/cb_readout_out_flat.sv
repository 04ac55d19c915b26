// Readout and trigger output with flat ports, for layout of the two units together.
module cb_readout_out_flat
  import cb_pkg::*;
#(
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    parameter int CoreLanes = CoreLanesFull,
    localparam int NumCh = NumPorts * ChPerPort
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input  logic                      cfg_init_busy,
    input  logic                      cfg_paused,
    input  glob_cfg_t                 cfg_glob,
    input  win_params_t [PqDepth-1:0] cfg_pq,
    output logic                      rec_done,
    output logic        [    PqW-1:0] rec_pq_idx,
    input  logic        [  TimeW-1:0] timer_now,

    // READOUT ROW AND STEP CONTEXT
    input logic                           ro_valid,
    input logic [CoreLanes-1:0][MemW-1:0] ro_v,
    input logic [CoreLanes-1:0]           ro_spike,
    input logic [    WseqW-1:0]           ro_win_seq,
    input logic [    StepW-1:0]           ro_step,
    input logic                           ro_last,
    input logic                           ro_eos,
    input logic [      PqW-1:0]           ro_pq_idx,
    input logic [    TimeW-1:0]           ro_t_end,
    input logic                           ro_shed_mode,
    input logic [    HitsW-1:0]           ro_shed_hits,
    input logic [    HitsW-1:0]           ro_masked_hits,
    input logic [ NumCores-1:0][     1:0] ded,
    input logic [ NumCores-1:0]           parity,

    // TRIGGER AND RECORDS
    output logic            trigger,
    output logic [RecW-1:0] m_axis_tdata,
    output logic            m_axis_tvalid,
    output logic            m_axis_tlast,
    input  logic            m_axis_tready,

    // STATUS
    output logic rec_written,
    output logic rec_dropped,
    output logic trig_issued,
    output logic trig_late,
    output logic trig_dropped,
    output logic degraded
);
  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_timer_if timer ();
  cb_readout_if #(.CoreLanes(CoreLanes)) ro ();
  cb_decision_if dec ();
  cb_axis_if axis ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) err ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();

  // PORT MAPPING
  assign cfg.init_busy       = cfg_init_busy;
  assign cfg.paused          = cfg_paused;
  assign cfg.glob            = cfg_glob;
  assign cfg.pq              = cfg_pq;
  assign cfg.stuck_clear     = '0;
  assign rec_done            = cfg.rec_done;
  assign rec_pq_idx          = cfg.rec_pq_idx;

  // The trigger unit reads only the cycle count of the timer.
  assign timer.now           = timer_now;
  assign timer.rt_valid      = 1'b0;
  assign timer.rt_gsn        = '0;
  assign timer.seal_ptr      = '0;
  assign timer.win_valid     = '0;
  assign timer.win_base_gsn  = '0;
  assign timer.win_last_step = '0;

  assign ro.ro_valid         = ro_valid;
  assign ro.ro_v             = ro_v;
  assign ro.ro_spike         = ro_spike;
  assign ro.win_seq          = ro_win_seq;
  assign ro.step             = ro_step;
  assign ro.last             = ro_last;
  assign ro.eos              = ro_eos;
  assign ro.pq_idx           = ro_pq_idx;
  assign ro.t_end            = ro_t_end;
  assign ro.shed_mode        = ro_shed_mode;
  assign ro.shed_hits        = ro_shed_hits;
  assign ro.masked_hits      = ro_masked_hits;
  assign err.ded             = ded;
  assign err.parity          = parity;

  assign m_axis_tdata        = axis.tdata;
  assign m_axis_tvalid       = axis.tvalid;
  assign m_axis_tlast        = axis.tlast;
  assign axis.tready         = m_axis_tready;

  assign rec_written         = stat.rec_written;
  assign rec_dropped         = stat.rec_dropped;
  assign trig_issued         = stat.trig_issued;
  assign trig_late           = stat.trig_late;
  assign trig_dropped        = stat.trig_dropped;
  assign degraded            = stat.degraded;

  cb_readout #(
      .CoreLanes(CoreLanes)
  ) u_readout (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ro   (ro),
      .err  (err),
      .dec  (dec)
  );

  cb_trigger_out u_trigger_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .timer  (timer),
      .dec    (dec),
      .axis   (axis),
      .stat   (stat),
      .trigger(trigger)
  );

endmodule
