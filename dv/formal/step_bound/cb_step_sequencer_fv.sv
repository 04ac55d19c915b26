// Formal harness for the step length and event bounds of the sequencer, small configuration.
module cb_step_sequencer_fv
  import cb_pkg::*;
#(
    parameter int NumPorts  = 2,
    parameter int ChPerPort = 8,
    parameter int NumCores  = 2,
    parameter int CoreLanes = 4
) (
    input logic clk,
    input logic rst_n,

    // DESCRIPTOR SOURCE
    input logic        desc_valid,
    input desc_t       desc_head,
    input logic  [5:0] desc_backlog,

    // POOLS AND CORES
    input pool_entry_t [NumPorts-1:0]                pool_data,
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
  logic            pop;
  logic            step_end;
  logic [CntW-1:0] elapsed;  // cycles since the pop
  logic [CntW-1:0] step_in;
  logic [CntW-1:0] step_s1;
  logic [CntW-1:0] step_s2;
  logic [CntW-1:0] total_in;
  logic            shed;
  logic [ PqW-1:0] pq_idx;
  logic [CntW-1:0] row_s1;  // layer 1 spikes offered to the layer 2 phase
  logic [CntW-1:0] row_s2;  // layer 2 spikes offered to the readout phase
  logic [CntW-1:0] head_in;
  logic [CntW-1:0] spikes_l1;
  logic [CntW-1:0] spikes_l2;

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
  // INDUCTION INVARIANTS
  // ==========================================================================
  // These tie the sequencer's phase, counters, prefetch and router to the reference state, so
  // that the properties below are inductive and the proof holds for steps of any length.
  localparam logic [3:0] StIdle = 4'd0;
  localparam logic [3:0] StL1Fetch = 4'd1;
  localparam logic [3:0] StL1Events = 4'd2;
  localparam logic [3:0] StL1Drain = 4'd3;
  localparam logic [3:0] StL2Events = 4'd4;
  localparam logic [3:0] StL2Drain = 4'd5;
  localparam logic [3:0] StRoEvents = 4'd6;
  localparam logic [3:0] StRoDrain = 4'd7;
  localparam logic [3:0] StDecide = 4'd8;

  logic [3:0] state;
  logic [CntW-1:0] n_in;
  logic [CntW-1:0] n_s1;
  logic [CntW-1:0] n_s2;
  logic ev_l1;
  logic ev_l2;
  logic ev_ro;
  logic [CntW-1:0] drain_base;  // elapsed of the first drain cycle of the current phase
  logic [CntW-1:0] lanes_left;
  logic [CntW-1:0] pending_s1;
  logic [CntW-1:0] row_l1_now;
  logic [CntW-1:0] row_l2_now;
  logic [CntW-1:0] left;  // entries of a lane not yet taken
  logic [CntW-1:0] near;  // entries of a lane prefetched or in flight
  logic fetch_lanes_ok;
  logic l1_lanes_ok;

  assign state = u_seq.state_q;
  assign n_in  = CntW'(u_seq.n_in_q);
  assign n_s1  = CntW'(u_seq.n_s1_q);
  assign n_s2  = CntW'(u_seq.n_s2_q);
  assign ev_l1 = bus.ev_valid && bus.ev_phase == PhaseL1;
  assign ev_l2 = bus.ev_valid && bus.ev_phase == PhaseL2;
  assign ev_ro = bus.ev_valid && bus.ev_phase == PhaseRo;

  always_comb begin
    unique case (state)
      StL1Drain: drain_base = CntW'(3) + n_in;
      StL2Drain: drain_base = CntW'(8) + n_in + n_s1;
      default:   drain_base = CntW'(13) + n_in + n_s1 + n_s2;
    endcase

    lanes_left = '0;
    for (int k = 0; k < NumLanes; k++) begin
      lanes_left = lanes_left + CntW'(u_seq.u_merge.count_q[k]) -
          CntW'(u_seq.u_merge.issued_q[k]) + CntW'(u_seq.u_merge.occ_q[k]) +
          CntW'(u_seq.u_merge.inflight_q[k]);
    end

    // Prefetch state of each lane
    fetch_lanes_ok = 1'b1;
    l1_lanes_ok = 1'b1;
    for (int k = 0; k < NumLanes; k++) begin
      left = CntW'(u_seq.u_merge.count_q[k]) - CntW'(u_seq.u_merge.issued_q[k]) +
          CntW'(u_seq.u_merge.occ_q[k]) + CntW'(u_seq.u_merge.inflight_q[k]);
      near = CntW'(u_seq.u_merge.occ_q[k]) + CntW'(u_seq.u_merge.inflight_q[k]);
      fetch_lanes_ok &= u_seq.u_merge.count_q[k] == u_seq.step_q.lane_count[k] &&
          u_seq.u_merge.occ_q[k] == '0 &&
          u_seq.u_merge.inflight_q[k] == (u_seq.u_merge.count_q[k] != '0) &&
          u_seq.u_merge.issued_q[k] == PoolCntW'(u_seq.u_merge.count_q[k] != '0);
      l1_lanes_ok &= u_seq.u_merge.count_q[k] == u_seq.step_q.lane_count[k] &&
          u_seq.u_merge.issued_q[k] <= u_seq.u_merge.count_q[k] && near <= CntW'(3) &&
          (left == '0 || u_seq.u_merge.occ_q[k] != '0) && (left < CntW'(2) || near >= CntW'(2));
    end

    pending_s1 = '0;
    row_l1_now = '0;
    row_l2_now = '0;
    for (int i = 0; i < NumL1; i++) begin
      pending_s1 = pending_s1 + CntW'(u_seq.u_router.pending_q[i]);
      row_l1_now = row_l1_now + CntW'(spk_q[i/CoreLanes][i%CoreLanes]);
      if (i < NumL2) row_l2_now = row_l2_now + CntW'(spk_q[i/CoreLanes][i%CoreLanes]);
    end
  end

  always_comb begin
    if (rst_n) begin
      // Phase state and event counts
      h_busy : assert (busy == (state != StIdle) && state <= StDecide);
      h_event_phase : assert (!bus.ev_valid || bus.ev_phase inside {PhaseL1, PhaseL2, PhaseRo});
      h_counts :
      assert (n_in == step_in + CntW'(ev_l1) && n_s1 == step_s1 + CntW'(ev_l2) &&
                         n_s2 == step_s2 + CntW'(ev_ro));

      if (busy) begin
        h_cycles : assert (u_seq.cycles_q == 16'(elapsed) + 16'd1);
        h_step_copy :
        assert (total_in == CntW'(u_seq.total_in) && shed == u_seq.shed_q &&
                              pq_idx == u_seq.step_q.pq_idx);
      end
      if (busy && state != StL1Fetch) begin
        h_caps : assert (u_seq.cap_s1_q == cap_s1[7:0] && u_seq.cap_s2_q == cap_s2[7:0]);
      end

      // Compare pipeline, empty outside the drain states
      if (state inside {StL1Drain, StL2Drain, StRoDrain}) begin
        h_drain :
        assert (!bus.ev_valid && elapsed >= drain_base && elapsed <= drain_base + 3'd3 &&
                          u_seq.done_q == (elapsed == drain_base) &&
                          u_seq.fire_d1_q == (elapsed == drain_base + 1'b1) &&
                          u_seq.fire_d2_q == (elapsed == drain_base + 2'd2) &&
                          u_seq.fire_valid_q == (elapsed == drain_base + 2'd3) &&
                          !u_seq.route_first_q);
        h_drain_phase : assert (!u_seq.fire_valid_q || u_seq.fire_phase_q == phase_e'(state[2:1]));
      end else begin
        h_no_compare :
        assert (!u_seq.done_q && !u_seq.fire_d1_q && !u_seq.fire_d2_q && !u_seq.fire_valid_q);
      end

      unique case (state)
        StIdle: h_idle : assert (!bus.ev_valid && !u_seq.route_first_q);
        StL1Fetch: begin
          h_fetch :
          assert (elapsed == CntW'(1) && n_in == '0 && n_s1 == '0 && n_s2 == '0 &&
                            !bus.ev_valid && !u_seq.route_first_q);
          h_fetch_lanes : assert (fetch_lanes_ok);
        end
        StL1Events: begin
          h_l1 :
          assert (elapsed == CntW'(2) + n_in && n_s1 == '0 && n_s2 == '0 &&
                         CntW'(u_seq.remaining_q) + n_in == kept_in &&
                         bus.ev_valid == (n_in != '0) && !u_seq.route_first_q);
          // Entries not yet taken are either prefetched or still in the pool, and a lane
          // with entries left always shows one, and a second in flight when it has two.
          h_l1_left : assert (lanes_left == total_in - n_in);
          h_l1_lanes : assert (l1_lanes_ok);
        end
        StL1Drain:
        h_l1_drain :
        assert (u_seq.remaining_q == '0 && n_in == kept_in && n_s1 == '0 && n_s2 == '0);
        StL2Events: begin
          h_l2 :
          assert (elapsed == CntW'(7) + n_in + n_s1 && n_in == kept_in && n_s2 == '0 &&
                         bus.ev_valid == (n_s1 != '0) &&
                         u_seq.route_first_q == (n_s1 == '0) && row_s1 == row_l1_now);
          if (!u_seq.route_first_q) begin
            h_l2_router :
            assert (pending_s1 + n_s1 == row_s1 &&
                                  CntW'(u_seq.u_router.issued_q) == n_s1 &&
                                  (!shed || n_s1 <= cap_s1));
          end
        end
        StL2Drain: h_l2_drain : assert (n_in == kept_in && n_s1 == kept_s1 && n_s2 == '0);
        StRoEvents: begin
          h_ro :
          assert (elapsed == CntW'(12) + n_in + n_s1 + n_s2 && n_in == kept_in &&
                         n_s1 == kept_s1 && bus.ev_valid == (n_s2 != '0) &&
                         u_seq.route_first_q == (n_s2 == '0) && row_s2 == row_l2_now);
          if (!u_seq.route_first_q) begin
            h_ro_router :
            assert (pending_s1 + n_s2 == row_s2 &&
                                  CntW'(u_seq.u_router.issued_q) == n_s2 &&
                                  (!shed || n_s2 <= cap_s2));
          end
        end
        StRoDrain: h_ro_drain : assert (n_in == kept_in && n_s1 == kept_s1 && n_s2 == kept_s2);
        default: begin
          h_decide :
          assert (elapsed == CntW'(17) + n_in + n_s1 + n_s2 && !bus.ev_valid &&
                             n_in == kept_in && n_s1 == kept_s1 && n_s2 == kept_s2 &&
                             !u_seq.route_first_q);
        end
      endcase
    end
  end

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      a_no_event_idle : assert (busy || (!bus.ev_valid && !bus.fire_valid));
      a_busy_status : assert (stat.seq_busy == busy);
      a_take_has_winner : assert (!u_seq.merge_take || u_seq.merge_valid);
      if (step_end) begin
        a_step_length :
        assert (busy && elapsed + 1'b1 == step_cycles && stat.step_cycles == step_cycles);
        a_n_in_bound : assert (step_in <= total_in && (!shed || step_in <= cap_in));
        a_n_s1_bound : assert (step_s1 <= row_s1 && (!shed || step_s1 <= cap_s1));
        a_n_s2_bound : assert (step_s2 <= row_s2 && (!shed || step_s2 <= cap_s2));
        a_counts_exact : assert (step_in == kept_in && step_s1 == kept_s1 && step_s2 == kept_s2);
      end
    end
  end

endmodule
