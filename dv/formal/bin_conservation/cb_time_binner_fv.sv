// Formal harness for hit conservation from the sample streams to the step descriptors.
module cb_time_binner_fv
  import cb_pkg::*;
#(
    parameter int NumPorts  = 2,
    parameter int ChPerPort = 8,
    parameter int NumCores  = 2
) (
    input logic clk,
    input logic rst_n,

    // SAMPLE SOURCES
    input logic    [NumPorts-1:0] smp_valid,
    input sample_t [NumPorts-1:0] smp_data,

    // DESCRIPTOR SINK
    input logic desc_ready
);

  localparam int NumInputs = NumPorts * ChPerPort;
  localparam int NumLanes = NumPorts;
  localparam int LocalW = $clog2(ChPerPort);

  // ==========================================================================
  // DEVICE UNDER TEST
  // ==========================================================================
  cb_timer_if timer ();
  cb_cfg_if #(.NumCh(NumInputs)) cfg ();
  cb_sample_if smp[NumPorts] ();
  cb_desc_if desc ();
  cb_pool_rd_if pool[NumPorts] ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();

  logic [NumPorts-1:0] smp_ready;

  // The window timer is cut at its step info and time (cutpoint in the script), so step info
  // and releases can come in any cycle. Its own inputs stay quiet.
  assign cfg.init_busy = 1'b0;
  assign cfg.paused = 1'b0;
  assign cfg.glob = '0;
  assign cfg.pq = '0;
  assign cfg.ws_pause = 1'b1;
  assign cfg.ws_commit_pending = 1'b0;
  assign cfg.ws_pq_full = 1'b0;
  assign cfg.ws_pq_idx = '0;
  assign cfg.ws_fe = '0;
  assign cfg.stuck_clear = '0;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign smp[p].valid = smp_valid[p];
    assign smp[p].data = smp_data[p];
    assign smp_ready[p] = smp[p].ready;
    assign pool[p].rd_en = 1'b0;
    assign pool[p].rd_addr = '0;
  end

  assign desc.ready = desc_ready;

  cb_time_binner #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) u_binner (
      .clk         (clk),
      .rst_n       (rst_n),
      .window_start(1'b0),
      .window_tag  ('0),
      .eos         (1'b0),
      .timer       (timer),
      .cfg         (cfg),
      .smp         (smp),
      .desc        (desc),
      .pool        (pool),
      .stat        (stat)
  );

  // Pool entries return one cycle after the pop, earlier than the sequencer would return them
  logic pop;
  logic free_q;
  logic [MaxLanes-1:0][PoolCntW-1:0] free_count_q;

  assign pop = desc.valid & desc.ready;
  assign desc.free_valid = free_q;
  assign desc.free_count = free_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q       <= 1'b0;
      free_count_q <= '0;
    end else begin
      free_q       <= pop;
      free_count_q <= desc.head.lane_count;
    end
  end

  // ==========================================================================
  // PREVIOUS CYCLE
  // ==========================================================================
  logic                             started = 1'b0;
  logic                             past_rst_n;
  logic    [NumPorts-1:0]           past_smp_valid;
  logic    [NumPorts-1:0]           past_smp_ready;
  sample_t [NumPorts-1:0]           past_smp_data;
  logic    [NumPorts-1:0][GsnW-1:0] next_seal;  // step each port is flushing

  always_ff @(posedge clk) begin
    started        <= 1'b1;
    past_rst_n     <= rst_n;
    past_smp_valid <= smp_valid;
    past_smp_ready <= smp_ready;
    past_smp_data  <= smp_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seal <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (smp_valid[p] && smp_ready[p] && smp_data[p].kind == SmpSeal) begin
          next_seal[p] <= next_seal[p] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // RESET
  // ==========================================================================
  always_comb assume (rst_n == started);

  // ==========================================================================
  // SAMPLE PROTOCOL
  // ==========================================================================
  // What each port guarantees, proved on the port by hit_conservation: a sample holds until
  // it is taken, samples carry the step that the port flushes, seals come once per step in
  // order, and a data sample names an existing input.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!rst_n) assume (!smp_valid[p]);
      if (started && past_rst_n && past_smp_valid[p] && !past_smp_ready[p]) begin
        assume (smp_valid[p] && smp_data[p] == past_smp_data[p]);
      end
      if (smp_valid[p]) begin
        assume (smp_data[p].gsn == next_seal[p]);
        if (smp_data[p].kind == SmpData) assume (smp_data[p].input_idx < InW'(NumInputs));
      end
    end
  end

  // ==========================================================================
  // ONE COUNTED HIT
  // ==========================================================================
  // Hit counts only pass through adders and storage in the binner, and no control decision
  // reads them, so the counts that leave are a sum of the counts taken, and conservation
  // follows from conservation of every single hit. One sample of the run, data or seal,
  // carries a count of one and every other a count of zero. That sample is chosen freely, so
  // every position, port, input and step is covered.
  logic counted_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted_taken <= 1'b0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (smp_valid[p] && smp_ready[p] && smp_data[p].hits != '0) counted_taken <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      if (smp_valid[p]) begin
        assume (smp_data[p].hits <= HitsW'(1));
        if (counted_taken) assume (smp_data[p].hits == '0 || !smp_ready[p]);
      end
    end
    assume (!(smp_valid[0] && smp_ready[0] && smp_data[0].hits != '0 && smp_valid[1] &&
              smp_ready[1] && smp_data[1].hits != '0));
  end

  // ==========================================================================
  // HITS IN AND OUT
  // ==========================================================================
  // Hits in: every sample's hit count, data or seal. Hits out: total and masked hits of every
  // popped descriptor.
  logic [HitsW-1:0] hits_in;
  logic [HitsW-1:0] hits_out;
  logic [HitsW-1:0] in_now;

  always_comb begin
    in_now = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (smp_valid[p] && smp_ready[p]) in_now = in_now + smp_data[p].hits;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hits_in  <= '0;
      hits_out <= '0;
    end else begin
      hits_in <= hits_in + in_now;
      if (pop) hits_out <= hits_out + desc.head.total_hits + desc.head.masked_hits;
    end
  end

  // ==========================================================================
  // EMPTY BINNER
  // ==========================================================================
  // Nothing is held in the crossbar buffers, partial tables, flush, slots, done queues or the
  // descriptor queue.
  logic [NumPorts-1:0] xbar_empty;
  logic [NumLanes-1:0] lane_empty;
  logic                binner_empty;

  for (genvar p = 0; p < NumPorts; p++) begin : g_xbar
    assign xbar_empty[p] = u_binner.u_xbar.g_port[p].count_q == '0;
  end

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane
    assign lane_empty[k] = u_binner.g_lane[k].u_lane.touched_q == '0 &&
        u_binner.g_lane[k].u_lane.sealed_q == '0 && !u_binner.g_lane[k].u_lane.flush_run_q &&
        u_binner.g_lane[k].u_lane.list_full_q == '0 &&
        u_binner.g_lane[k].u_lane.sorted_full_q == '0 &&
        u_binner.g_lane[k].u_lane.done_wr_q == u_binner.g_lane[k].u_lane.done_rd_q;
  end

  assign binner_empty = xbar_empty == '1 && lane_empty == '1 &&
      u_binner.u_desc_queue.wr_q == u_binner.u_desc_queue.rd_q;

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      a_never_over_resolved : assert (hits_out <= hits_in);
      if (binner_empty) a_conserved_at_rest : assert (hits_out == hits_in);
    end
  end

endmodule
