// Hit ingest of one port with flat ports.
module cb_hit_ingest_flat
  import cb_pkg::*;
#(
    parameter int Port = 0,
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    localparam int NumCh = NumPorts * ChPerPort,
    localparam int NumTags = 1 << TagW,
    localparam int ChLocalW = $clog2(ChPerPort)
) (
    input logic clk,
    input logic rst_n,

    // HITS
    input  logic      hit_valid,
    output logic      hit_ready,
    input  hit_word_t hit_data,

    // WINDOW TIMER
    input logic                          timer_rt_valid,
    input logic [   GsnW-1:0]            timer_rt_gsn,
    input logic [   GsnW-1:0]            timer_seal_ptr,
    input logic [NumTags-1:0]            timer_win_valid,
    input logic [NumTags-1:0][ GsnW-1:0] timer_win_base_gsn,
    input logic [NumTags-1:0][StepW-1:0] timer_win_last_step,

    // CONFIGURATION
    input logic cfg_init_busy,

    // STATUS
    output logic hit_accepted,
    output logic rej_parity,
    output logic rej_range,
    output logic rej_timestamp,
    output logic rej_duplicate,

    // CHECKED HITS
    output logic                ing_valid,
    input  logic                ing_ready,
    output logic [    GsnW-1:0] ing_gsn,
    output logic [ChLocalW-1:0] ing_channel,
    output logic [    AmpW-1:0] ing_amp,
    output logic [    GsnW-1:0] ing_open_gsn,
    input  logic [    GsnW-1:0] ing_take_gsn
);
  cb_hit_if hit ();
  cb_timer_if timer ();
  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort)
  ) stat ();
  cb_ingest_if #(.ChPerPort(ChPerPort)) ing ();

  // PORT MAPPING
  assign hit.valid           = hit_valid;
  assign hit.data            = hit_data;
  assign hit_ready           = hit.ready;

  assign timer.now           = '0;
  assign timer.rt_valid      = timer_rt_valid;
  assign timer.rt_gsn        = timer_rt_gsn;
  assign timer.seal_ptr      = timer_seal_ptr;
  assign timer.win_valid     = timer_win_valid;
  assign timer.win_base_gsn  = timer_win_base_gsn;
  assign timer.win_last_step = timer_win_last_step;

  assign cfg.init_busy       = cfg_init_busy;
  assign cfg.paused          = 1'b0;
  assign cfg.glob            = '0;
  assign cfg.pq              = '0;
  assign cfg.stuck_clear     = '0;

  assign hit_accepted        = stat.hit_accepted[Port];
  assign rej_parity          = stat.rej_parity[Port];
  assign rej_range           = stat.rej_range[Port];
  assign rej_timestamp       = stat.rej_timestamp[Port];
  assign rej_duplicate       = stat.rej_duplicate[Port];

  assign ing_valid           = ing.valid;
  assign ing.ready           = ing_ready;
  assign ing_gsn             = ing.gsn;
  assign ing_channel         = ing.channel;
  assign ing_amp             = ing.amp;
  assign ing_open_gsn        = ing.open_gsn;
  assign ing.take_gsn        = ing_take_gsn;

  cb_hit_ingest #(
      .Port     (Port),
      .ChPerPort(ChPerPort)
  ) u_ingest (
      .clk  (clk),
      .rst_n(rst_n),
      .hit  (hit),
      .timer(timer),
      .cfg  (cfg),
      .stat (stat),
      .ing  (ing)
  );

endmodule
