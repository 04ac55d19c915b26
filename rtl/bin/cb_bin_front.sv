// Binner front end: window timer, sample queues, crossbar and descriptor queue.
module cb_bin_front
  import cb_pkg::*;
  import cb_bin_pkg::*;
#(
    parameter  int NumPorts  = NumPortsFull,
    parameter  int ChPerPort = ChPerPortFull,
    localparam int NumLanes  = NumPorts
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        window_start,
    input logic             [TagW-1:0] window_tag,
    input logic                        eos,
          cb_timer_if.timer            timer,
          cb_cfg_if.binner             cfg,
          cb_sample_if.dst             smp         [NumPorts],
          cb_desc_if.binner            desc,
          cb_stat_if.binner            stat,

    // LANES
    output logic       [NumLanes-1:0][NumPorts-1:0] lane_valid,
    input  logic       [NumLanes-1:0][NumPorts-1:0] lane_ready,
    output sample_t    [NumPorts-1:0]               lane_data,
    input  logic       [NumLanes-1:0]               done_valid,
    output logic       [NumLanes-1:0]               done_ready,
    input  lane_done_t [NumLanes-1:0]               done_data,
    input  logic       [NumLanes-1:0]               lane_stall
);

  // ==========================================================================
  // WINDOW TIMER
  // ==========================================================================
  logic       info_valid;
  step_info_t info;

  cb_window_timer u_timer (
      .clk         (clk),
      .rst_n       (rst_n),
      .window_start(window_start),
      .window_tag  (window_tag),
      .eos         (eos),
      .timer       (timer),
      .cfg         (cfg),
      .info_valid  (info_valid),
      .info        (info),
      .window_open (stat.window_open),
      .win_opened  (stat.win_opened),
      .win_refused (stat.win_refused)
  );

  // ==========================================================================
  // SAMPLE QUEUES
  // ==========================================================================
  logic    [NumPorts-1:0] smp_valid;
  logic    [NumPorts-1:0] smp_ready;
  sample_t [NumPorts-1:0] smp_data;
  logic    [NumPorts-1:0] head_valid;
  logic    [NumPorts-1:0] head_ready;
  sample_t [NumPorts-1:0] head_data;

  for (genvar p = 0; p < NumPorts; p++) begin : g_queue
    assign smp_valid[p] = smp[p].valid;
    assign smp_data[p]  = smp[p].data;
    assign smp[p].ready = smp_ready[p];

    cb_sample_queue #(
        .ChPerPort(ChPerPort)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (smp_valid[p]),
        .in_ready (smp_ready[p]),
        .in_data  (smp_data[p]),
        .out_valid(head_valid[p]),
        .out_ready(head_ready[p]),
        .out_data (head_data[p])
    );
  end

  // ==========================================================================
  // CROSSBAR
  // ==========================================================================
  cb_xbar #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort)
  ) u_xbar (
      .in_valid (head_valid),
      .in_ready (head_ready),
      .in_data  (head_data),
      .out_valid(lane_valid),
      .out_ready(lane_ready),
      .out_data (lane_data)
  );

  // ==========================================================================
  // DESCRIPTORS AND RELEASE
  // ==========================================================================
  cb_desc_queue #(
      .NumLanes(NumLanes)
  ) u_desc_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (timer.now),
      .info_valid  (info_valid),
      .info        (info),
      .done_valid  (done_valid),
      .done_ready  (done_ready),
      .done_data   (done_data),
      .desc        (desc),
      .release_miss(stat.release_miss)
  );

  // ==========================================================================
  // STATUS
  // ==========================================================================
  assign stat.pool_stall = |lane_stall;
  assign stat.backlog    = desc.backlog;

endmodule
