// Time binner: the front end beside the pooling lanes and their event pools.
// NumCores is part of the shared unit header and has no use in the binner.
// verilator lint_off UNUSEDPARAM
module cb_time_binner
  import cb_pkg::*;
#(
    parameter int NumPorts  = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores  = NumCoresFull
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         window_start,
    input logic              [TagW-1:0] window_tag,
    input logic                         eos,
          cb_timer_if.timer             timer,
          cb_cfg_if.binner              cfg,
          cb_sample_if.dst              smp         [NumPorts],
          cb_desc_if.binner             desc,
          cb_pool_rd_if.pool            pool        [NumPorts],
          cb_stat_if.binner             stat
);
  // verilator lint_on UNUSEDPARAM
  localparam int NumLanes = NumPorts;

  if (NumLanes > MaxLanes) begin : g_size_check
    $error("descriptor fields hold at most MaxLanes pooling lanes");
  end

  logic                   [NumLanes-1:0][NumPorts-1:0] lane_valid;
  logic                   [NumLanes-1:0][NumPorts-1:0] lane_ready;
  sample_t                [NumPorts-1:0]               lane_data;
  logic                   [NumLanes-1:0]               done_valid;
  logic                   [NumLanes-1:0]               done_ready;
  cb_bin_pkg::lane_done_t [NumLanes-1:0]               done_data;
  logic                   [NumLanes-1:0]               lane_stall;

  // ==========================================================================
  // FRONT END
  // ==========================================================================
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

  // ==========================================================================
  // POOLING LANES
  // ==========================================================================
  for (genvar k = 0; k < NumLanes; k++) begin : g_lane
    cb_pool_lane #(
        .NumPorts (NumPorts),
        .ChPerPort(ChPerPort),
        .Lane     (k)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (lane_valid[k]),
        .in_ready  (lane_ready[k]),
        .in_data   (lane_data),
        .pool      (pool[k]),
        .free_valid(desc.free_valid),
        .free_count(desc.free_count[k]),
        .pool_stall(lane_stall[k]),
        .done_valid(done_valid[k]),
        .done_ready(done_ready[k]),
        .done_data (done_data[k])
    );
  end

endmodule
