// Hit port with flat ports, for layout of one port on its own.
module cb_hit_port_flat
  import cb_pkg::*;
#(
    parameter  int Port = 0,
    parameter  int NumPorts = NumPortsFull,
    parameter  int ChPerPort = ChPerPortFull,
    parameter  int NumCores = NumCoresFull,
    localparam int NumCh = NumPorts * ChPerPort,
    localparam int NumTargets = NumPorts + NumCores,
    localparam int NumTags = 1 << TagW
) (
    input logic clk,
    input logic rst_n,

    // HITS
    input  logic      hit_valid,
    output logic      hit_ready,
    input  hit_word_t hit_data,

    // WINDOW TIMER
    input logic [  TimeW-1:0]            timer_now,
    input logic                          timer_rt_valid,
    input logic [   GsnW-1:0]            timer_rt_gsn,
    input logic [   GsnW-1:0]            timer_seal_ptr,
    input logic [NumTags-1:0]            timer_win_valid,
    input logic [NumTags-1:0][ GsnW-1:0] timer_win_base_gsn,
    input logic [NumTags-1:0][StepW-1:0] timer_win_last_step,

    // CONFIGURATION
    input logic                      cfg_init_busy,
    input logic                      cfg_paused,
    input glob_cfg_t                 cfg_glob,
    input win_params_t [PqDepth-1:0] cfg_pq,
    input logic        [  NumCh-1:0] cfg_stuck_clear,

    // TABLE ACCESS
    input  logic                tbl_req,
    input  logic                tbl_we,
    input  tbl_sel_e            tbl_sel,
    input  logic [ TblIdxW-1:0] tbl_index,
    input  logic [TblDataW-1:0] tbl_wdata,
    output logic                tbl_ack,
    output logic [TblDataW-1:0] tbl_rdata,

    // STATUS
    output logic                 hit_accepted,
    output logic                 rej_parity,
    output logic                 rej_range,
    output logic                 rej_timestamp,
    output logic                 rej_duplicate,
    output logic                 rej_threshold,
    output logic                 masked,
    output logic                 stuck_event,
    output logic [ChPerPort-1:0] mask_state,
    output logic [ChPerPort-1:0] stuck_state,

    // SAMPLES
    output logic    smp_valid,
    input  logic    smp_ready,
    output sample_t smp_data
);
  cb_hit_if hit ();
  cb_timer_if timer ();
  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_tbl_if #(.NumTargets(NumTargets)) tbl ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();
  cb_sample_if smp ();

  // PORT MAPPING
  assign hit.valid           = hit_valid;
  assign hit.data            = hit_data;
  assign hit_ready           = hit.ready;

  assign timer.now           = timer_now;
  assign timer.rt_valid      = timer_rt_valid;
  assign timer.rt_gsn        = timer_rt_gsn;
  assign timer.seal_ptr      = timer_seal_ptr;
  assign timer.win_valid     = timer_win_valid;
  assign timer.win_base_gsn  = timer_win_base_gsn;
  assign timer.win_last_step = timer_win_last_step;

  assign cfg.init_busy       = cfg_init_busy;
  assign cfg.paused          = cfg_paused;
  assign cfg.glob            = cfg_glob;
  assign cfg.pq              = cfg_pq;
  assign cfg.stuck_clear     = cfg_stuck_clear;

  assign tbl.req             = tbl_req;
  assign tbl.we              = tbl_we;
  assign tbl.sel             = tbl_sel;
  assign tbl.index           = tbl_index;
  assign tbl.wdata           = tbl_wdata;
  assign tbl_ack             = tbl.ack[Port];
  assign tbl_rdata           = tbl.rdata[Port];

  assign hit_accepted        = stat.hit_accepted[Port];
  assign rej_parity          = stat.rej_parity[Port];
  assign rej_range           = stat.rej_range[Port];
  assign rej_timestamp       = stat.rej_timestamp[Port];
  assign rej_duplicate       = stat.rej_duplicate[Port];
  assign rej_threshold       = stat.rej_threshold[Port];
  assign masked              = stat.masked[Port];
  assign stuck_event         = stat.stuck_event[Port];
  assign mask_state          = stat.mask_state[Port];
  assign stuck_state         = stat.stuck_state[Port];

  assign smp_valid           = smp.valid;
  assign smp_data            = smp.data;
  assign smp.ready           = smp_ready;

  cb_hit_port #(
      .Port      (Port),
      .NumPorts  (NumPorts),
      .ChPerPort (ChPerPort),
      .NumCores  (NumCores),
      .NumTargets(NumTargets)
  ) u_hit_port (
      .clk  (clk),
      .rst_n(rst_n),
      .hit  (hit),
      .timer(timer),
      .cfg  (cfg),
      .tbl  (tbl),
      .stat (stat),
      .smp  (smp)
  );

endmodule
