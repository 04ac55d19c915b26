// Binner front end with flat ports, for layout of the binner without its pooling lanes.
module cb_binner_flat
  import cb_pkg::*;
  import cb_bin_pkg::*;
#(
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    localparam int NumLanes = NumPorts,
    localparam int NumCh = NumPorts * ChPerPort,
    localparam int NumTags = 1 << TagW
) (
    input logic clk,
    input logic rst_n,

    // WINDOW CONTROL
    input logic            window_start,
    input logic [TagW-1:0] window_tag,
    input logic            eos,

    // WINDOW TIMER
    output logic [  TimeW-1:0]            timer_now,
    output logic                          timer_rt_valid,
    output logic [   GsnW-1:0]            timer_rt_gsn,
    output logic [   GsnW-1:0]            timer_seal_ptr,
    output logic [NumTags-1:0]            timer_win_valid,
    output logic [NumTags-1:0][ GsnW-1:0] timer_win_base_gsn,
    output logic [NumTags-1:0][StepW-1:0] timer_win_last_step,

    // WINDOW START
    input  logic                 cfg_ws_pause,
    input  logic                 cfg_ws_commit_pending,
    input  logic                 cfg_ws_pq_full,
    input  logic       [PqW-1:0] cfg_ws_pq_idx,
    input  fe_params_t           cfg_ws_fe,
    output logic                 cfg_ws_accept,
    output logic                 cfg_ws_refuse,

    // SAMPLES
    input  logic    [NumPorts-1:0] smp_valid,
    output logic    [NumPorts-1:0] smp_ready,
    input  sample_t [NumPorts-1:0] smp_data,

    // LANES
    output logic       [NumLanes-1:0][NumPorts-1:0] lane_valid,
    input  logic       [NumLanes-1:0][NumPorts-1:0] lane_ready,
    output sample_t    [NumPorts-1:0]               lane_data,
    input  logic       [NumLanes-1:0]               done_valid,
    output logic       [NumLanes-1:0]               done_ready,
    input  lane_done_t [NumLanes-1:0]               done_data,
    input  logic       [NumLanes-1:0]               lane_stall,

    // DESCRIPTORS
    output logic        desc_valid,
    input  logic        desc_ready,
    output desc_t       desc_head,
    output logic  [5:0] desc_backlog,

    // STATUS
    output logic win_opened,
    output logic win_refused,
    output logic release_miss,
    output logic pool_stall,
    output logic window_open
);
  cb_timer_if timer ();
  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_sample_if smp[NumPorts] ();
  cb_desc_if desc ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort)
  ) stat ();

  // PORT MAPPING
  assign timer_now             = timer.now;
  assign timer_rt_valid        = timer.rt_valid;
  assign timer_rt_gsn          = timer.rt_gsn;
  assign timer_seal_ptr        = timer.seal_ptr;
  assign timer_win_valid       = timer.win_valid;
  assign timer_win_base_gsn    = timer.win_base_gsn;
  assign timer_win_last_step   = timer.win_last_step;

  assign cfg.init_busy         = 1'b0;
  assign cfg.glob              = '0;
  assign cfg.ws_pause          = cfg_ws_pause;
  assign cfg.ws_commit_pending = cfg_ws_commit_pending;
  assign cfg.ws_pq_full        = cfg_ws_pq_full;
  assign cfg.ws_pq_idx         = cfg_ws_pq_idx;
  assign cfg.ws_fe             = cfg_ws_fe;
  assign cfg_ws_accept         = cfg.ws_accept;
  assign cfg_ws_refuse         = cfg.ws_refuse;

  for (genvar p = 0; p < NumPorts; p++) begin : g_smp
    assign smp[p].valid = smp_valid[p];
    assign smp[p].data  = smp_data[p];
    assign smp_ready[p] = smp[p].ready;
  end

  assign desc_valid      = desc.valid;
  assign desc.ready      = desc_ready;
  assign desc_head       = desc.head;
  assign desc_backlog    = desc.backlog;
  assign desc.free_valid = 1'b0;
  assign desc.free_count = '0;

  assign win_opened      = stat.win_opened;
  assign win_refused     = stat.win_refused;
  assign release_miss    = stat.release_miss;
  assign pool_stall      = stat.pool_stall;
  assign window_open     = stat.window_open;

  cb_bin_front #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort)
  ) u_front (
      .clk         (clk),
      .rst_n       (rst_n),
      .window_start(window_start),
      .window_tag  (window_tag),
      .eos         (eos),
      .timer       (timer),
      .cfg         (cfg),
      .smp         (smp),
      .desc        (desc),
      .stat        (stat),
      .lane_valid  (lane_valid),
      .lane_ready  (lane_ready),
      .lane_data   (lane_data),
      .done_valid  (done_valid),
      .done_ready  (done_ready),
      .done_data   (done_data),
      .lane_stall  (lane_stall)
  );

endmodule
