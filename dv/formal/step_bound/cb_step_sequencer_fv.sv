// Formal harness for the step length and event bounds of the sequencer, small configuration.
module cb_step_sequencer_fv
  import cb_pkg::*;
#(
    parameter int NumPorts = 2,
    parameter int ChPerPort = 8,
    parameter int NumCores = 2,
    parameter int CoreLanes = 4
) (
    input logic clk,
    input logic rst_n,

    // DESCRIPTOR SOURCE
    input logic       desc_valid,
    input desc_t      desc_head,
    input logic [5:0] desc_backlog,

    // POOLS AND CORES
    input pool_entry_t [NumPorts-1:0]               pool_data,
    input logic        [NumCores-1:0][CoreLanes-1:0] spikes,

    // CONFIGURATION
    input win_params_t [PqDepth-1:0] pq
);

  localparam int NumLanes = NumPorts;
  localparam int NumL1 = NumCores * CoreLanes;
  localparam int NumL2 = NumCores / 2 * CoreLanes;
  localparam int CntW = 10;

  // ==========================================================================
  // DEVICE UNDER TEST
  // ==========================================================================
  cb_cfg_if #(.NumCh(NumPorts * ChPerPort)) cfg ();
  cb_desc_if desc ();
  cb_pool_rd_if pool[NumPorts] ();
  cb_evbus_if #(
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) bus ();
  cb_readout_if #(.CoreLanes(CoreLanes)) ro ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();

  logic [NumCores-1:0][CoreLanes-1:0] spk_q;

  assign cfg.init_busy = 1'b0;
  assign cfg.paused = 1'b0;
  assign cfg.glob = '0;
  assign cfg.pq = pq;
  assign cfg.stuck_clear = '0;

  assign desc.valid = desc_valid;
  assign desc.head = desc_head;
  assign desc.backlog = desc_backlog;

  for (genvar k = 0; k < NumPorts; k++) begin : g_pool
    assign pool[k].rd_data = pool_data[k];
  end

  assign bus.spk_bits = spk_q;

  cb_step_sequencer #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .desc (desc),
      .pool (pool),
      .bus  (bus),
      .ro   (ro),
      .stat (stat)
  );

  // Spike rows change only with a compare and hold until the next one, as in the cores
  always_ff @(posedge clk) begin
    if (!rst_n) spk_q <= '0;
    else if (bus.fire_valid) spk_q <= spikes;
  end

  // ==========================================================================
  // INPUT PROTOCOL
  // ==========================================================================
  logic                      started = 1'b0;
  logic                      past_rst_n;
  logic                      past_desc_valid;
  logic                      past_desc_ready;
  desc_t                     past_desc_head;
  logic        [        5:0] past_desc_backlog;
  win_params_t [PqDepth-1:0] past_pq;
  logic                      busy;

  always_ff @(posedge clk) begin
    started           <= 1'b1;
    past_rst_n        <= rst_n;
    past_desc_valid   <= desc.valid;
    past_desc_ready   <= desc.ready;
    past_desc_head    <= desc.head;
    past_desc_backlog <= desc.backlog;
    past_pq           <= pq;
  end

  // The backlog may grow while the head waits, and parameter entries stay put while a step
  // uses them.
  always_comb begin
    assume (rst_n == started);
    if (!rst_n) assume (!desc_valid);
    if (started && past_rst_n && past_desc_valid && !past_desc_ready) begin
      assume (desc_valid && desc_head == past_desc_head && desc_backlog >= past_desc_backlog);
    end
    if (busy) assume (pq == past_pq);
    for (int k = 0; k < NumLanes; k++) begin
      assume (desc_head.lane_count[k] <= PoolCntW'(ChPerPort));
    end
  end

  // ==========================================================================
  // REFERENCE STATE
  // ==========================================================================
  logic                pop;
  logic                step_end;
  logic [    CntW-1:0] elapsed;  // cycles since the pop
  logic [    CntW-1:0] step_in;
  logic [    CntW-1:0] step_s1;
  logic [    CntW-1:0] step_s2;
  logic [    CntW-1:0] total_in;
  logic                shed;
  logic [     PqW-1:0] pq_idx;
  logic [    CntW-1:0] row_s1;  // layer 1 spikes offered to the layer 2 phase
  logic [    CntW-1:0] row_s2;  // layer 2 spikes offered to the readout phase
  logic [    CntW-1:0] head_in;
  logic [    CntW-1:0] spikes_l1;
  logic [    CntW-1:0] spikes_l2;

  assign pop = desc.valid & desc.ready;
  assign step_end = stat.step_done;

  always_comb begin
    head_in = '0;
    for (int k = 0; k < NumLanes; k++) head_in = head_in + CntW'(desc.head.lane_count[k]);
    spikes_l1 = '0;
    spikes_l2 = '0;
    for (int i = 0; i < NumL1; i++) begin
      spikes_l1 = spikes_l1 + CntW'(spikes[i/CoreLanes][i%CoreLanes]);
      if (i < NumL2) spikes_l2 = spikes_l2 + CntW'(spikes[i/CoreLanes][i%CoreLanes]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy     <= 1'b0;
      elapsed  <= '0;
      step_in  <= '0;
      step_s1  <= '0;
      step_s2  <= '0;
      total_in <= '0;
      shed     <= 1'b0;
      pq_idx   <= '0;
      row_s1   <= '0;
      row_s2   <= '0;
    end else begin
      if (pop) begin
        busy     <= 1'b1;
        elapsed  <= CntW'(1);
        step_in  <= '0;
        step_s1  <= '0;
        step_s2  <= '0;
        total_in <= head_in;
        shed     <= desc.backlog >= 6'(ShedBacklog);
        pq_idx   <= desc.head.pq_idx;
      end else begin
        if (elapsed != '1) elapsed <= elapsed + 1'b1;
        if (step_end) busy <= 1'b0;
      end

      if (bus.ev_valid) begin
        unique case (bus.ev_phase)
          PhaseL1: step_in <= step_in + 1'b1;
          PhaseL2: step_s1 <= step_s1 + 1'b1;
          default: step_s2 <= step_s2 + 1'b1;
        endcase
      end

      if (bus.fire_valid && bus.fire_phase == PhaseL1) row_s1 <= spikes_l1;
      if (bus.fire_valid && bus.fire_phase == PhaseL2) row_s2 <= spikes_l2;
    end
  end

  // ==========================================================================
  // EXPECTED COUNTS
  // ==========================================================================
  logic [CntW-1:0] cap_in;
  logic [CntW-1:0] cap_s1;
  logic [CntW-1:0] cap_s2;
  logic [CntW-1:0] kept_in;
  logic [CntW-1:0] kept_s1;
  logic [CntW-1:0] kept_s2;
  logic [CntW-1:0] step_cycles;

  assign cap_in = CntW'(pq[pq_idx].shed_inputs);
  assign cap_s1 = CntW'(pq[pq_idx].shed_spikes1);
  assign cap_s2 = CntW'(pq[pq_idx].shed_spikes2);
  assign kept_in = (shed && cap_in < total_in) ? cap_in : total_in;
  assign kept_s1 = (shed && cap_s1 < row_s1) ? cap_s1 : row_s1;
  assign kept_s2 = (shed && cap_s2 < row_s2) ? cap_s2 : row_s2;
  assign step_cycles = CntW'(StepOverhead) + step_in + step_s1 + step_s2;

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      a_no_event_idle : assert (busy || (!bus.ev_valid && !bus.fire_valid));
      a_busy_status : assert (stat.seq_busy == busy);
      a_take_has_winner : assert (!u_seq.merge_take || u_seq.merge_valid);
      if (step_end) begin
        a_step_length : assert (busy && elapsed + 1'b1 == step_cycles &&
                                stat.step_cycles == step_cycles);
        a_n_in_bound : assert (step_in <= total_in && (!shed || step_in <= cap_in));
        a_n_s1_bound : assert (step_s1 <= row_s1 && (!shed || step_s1 <= cap_s1));
        a_n_s2_bound : assert (step_s2 <= row_s2 && (!shed || step_s2 <= cap_s2));
        a_counts_exact : assert (step_in == kept_in && step_s1 == kept_s1 &&
                                 step_s2 == kept_s2);
      end
    end
  end

endmodule
