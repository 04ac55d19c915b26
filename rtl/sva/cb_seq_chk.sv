// Assertions on the step sequencer: event bus, phase order, pool reads and step length.
module cb_seq_chk
  import cb_pkg::*;
#(
    parameter  int NumPorts = NumPortsFull,
    localparam int NumLanes = NumPorts
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     pop,
    input logic                                     shed_q,
    input logic                                     step_end,
    input logic                                     merge_take,
    input logic                                     merge_valid,
    input logic                                     route_emit,
    input logic          [NumLanes-1:0]             lane_pop,
    input logic          [NumLanes-1:0][       1:0] lane_occ,
    input logic          [NumLanes-1:0]             lane_landing,
    input logic          [NumLanes-1:0]             pool_rd_en,
    input logic          [NumLanes-1:0][PoolAw-1:0] pool_rd_addr,
    input logic                                     ev_valid_q,
    input phase_e                                   ev_phase_q,
    input logic                                     fire_valid_q,
    input phase_e                                   fire_phase_q,
    input logic          [        15:0]             mon_step_cycles,
    input logic          [         8:0]             mon_n_in,
    input logic          [         7:0]             mon_n_s1,
    input logic          [         6:0]             mon_n_s2,
          cb_desc_if.seq                            desc,
          cb_stat_if.seq                            stat
);

  int unsigned failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("%m.%s", name);
  endfunction

  // ==========================================================================
  // REFERENCE STATE
  // ==========================================================================
  logic                                busy;
  logic   [        15:0]               elapsed;  // cycles since the pop
  phase_e                              last_fire;
  logic   [        15:0]               phase_events;
  logic   [        15:0]               step_in;
  logic   [        15:0]               step_s1;
  logic   [        15:0]               step_s2;
  logic   [        15:0]               last_event_age;  // cycles since the last event
  logic   [NumLanes-1:0][  PoolAw-1:0] range_base;
  logic   [NumLanes-1:0][PoolCntW-1:0] range_count;
  logic   [NumLanes-1:0][  PoolCntW:0] taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy           <= 1'b0;
      elapsed        <= '0;
      last_fire      <= PhaseIdle;
      phase_events   <= '0;
      step_in        <= '0;
      step_s1        <= '0;
      step_s2        <= '0;
      last_event_age <= '1;
      range_base     <= '0;
      range_count    <= '0;
      taken          <= '0;
    end else begin
      if (pop) begin
        busy      <= 1'b1;
        elapsed   <= 16'd1;
        last_fire <= PhaseIdle;
        step_in   <= '0;
        step_s1   <= '0;
        step_s2   <= '0;
        taken     <= '0;
        for (int k = 0; k < NumLanes; k++) begin
          range_base[k]  <= desc.head.lane_base[k];
          range_count[k] <= desc.head.lane_count[k];
        end
      end else begin
        elapsed <= elapsed + 1'b1;
        if (step_end) busy <= 1'b0;
        for (int k = 0; k < NumLanes; k++) begin
          taken[k] <= taken[k] + (PoolCntW + 1)'(lane_pop[k]);
        end
      end

      if (ev_valid_q) begin
        phase_events   <= phase_events + 1'b1;
        last_event_age <= 16'd1;
        unique case (ev_phase_q)
          PhaseL1: step_in <= step_in + 1'b1;
          PhaseL2: step_s1 <= step_s1 + 1'b1;
          default: step_s2 <= step_s2 + 1'b1;
        endcase
      end else if (last_event_age != '1) begin
        last_event_age <= last_event_age + 1'b1;
      end

      if (fire_valid_q) begin
        last_fire    <= fire_phase_q;
        phase_events <= '0;
      end
    end
  end

  // ==========================================================================
  // EVENT BUS
  // ==========================================================================
  a_one_event_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(merge_take && route_emit))
  else fail("a_one_event_source");

  a_no_event_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !ev_valid_q && !fire_valid_q)
  else fail("a_no_event_idle");

  a_event_phase_known :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid_q |-> ev_phase_q != PhaseIdle)
  else fail("a_event_phase_known");

  a_no_event_with_fire :
  assert property (@(posedge clk) disable iff (!rst_n) fire_valid_q |-> !ev_valid_q)
  else fail("a_no_event_with_fire");

  // ==========================================================================
  // PHASE ORDER
  // ==========================================================================
  a_event_phase_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid_q |-> (ev_phase_q == PhaseL1 && last_fire == PhaseIdle)
                  || (ev_phase_q == PhaseL2 && last_fire == PhaseL1)
                  || (ev_phase_q == PhaseRo && last_fire == PhaseL2))
  else fail("a_event_phase_order");

  a_fire_phase_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_valid_q |-> (fire_phase_q == PhaseL1 && last_fire == PhaseIdle)
                    || (fire_phase_q == PhaseL2 && last_fire == PhaseL1)
                    || (fire_phase_q == PhaseRo && last_fire == PhaseL2))
  else fail("a_fire_phase_order");

  a_step_ends_after_readout :
  assert property (@(posedge clk) disable iff (!rst_n) step_end |-> last_fire == PhaseRo && $past(
      fire_valid_q
  ))
  else fail("a_step_ends_after_readout");

  // ==========================================================================
  // FIXED-LATENCY PIPELINE
  // ==========================================================================
  a_fire_after_last_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_valid_q && phase_events != '0 |-> last_event_age == 16'(EventToCompare))
  else fail("a_fire_after_last_event");

  a_first_input_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid_q && ev_phase_q == PhaseL1 && step_in == '0
      |-> elapsed == 16'(FirstEventOffset))
  else fail("a_first_input_event");

  a_first_l2_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid_q && ev_phase_q == PhaseL2 && step_s1 == '0
      |-> $past(
      fire_valid_q, 2
  ) && $past(
      fire_phase_q, 2
  ) == PhaseL1)
  else fail("a_first_l2_event");

  a_first_ro_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid_q && ev_phase_q == PhaseRo && step_s2 == '0
      |-> $past(
      fire_valid_q, 2
  ) && $past(
      fire_phase_q, 2
  ) == PhaseL2)
  else fail("a_first_ro_event");

  a_l1_fire_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_valid_q && fire_phase_q == PhaseL1 |-> elapsed == 16'd6 + step_in)
  else fail("a_l1_fire_time");

  a_l2_fire_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_valid_q && fire_phase_q == PhaseL2 |-> elapsed == 16'd11 + step_in + step_s1)
  else fail("a_l2_fire_time");

  a_ro_fire_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_valid_q && fire_phase_q == PhaseRo
      |-> elapsed == 16'(StepOverhead - 2) + step_in + step_s1 + step_s2)
  else fail("a_ro_fire_time");

  // ==========================================================================
  // STEP LENGTH
  // ==========================================================================
  a_step_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_end |-> mon_step_cycles == 16'(StepOverhead) + step_in + step_s1 + step_s2
                && mon_step_cycles == elapsed + 1'b1)
  else fail("a_step_length");

  a_step_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_end |-> mon_n_in == step_in[8:0] && mon_n_s1 == step_s1[7:0]
                && mon_n_s2 == step_s2[6:0])
  else fail("a_step_counts");

  a_status_with_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_end |-> stat.step_done && desc.free_valid && stat.step_cycles == mon_step_cycles)
  else fail("a_status_with_step");

  a_free_only_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) desc.free_valid |-> step_end)
  else fail("a_free_only_at_end");

  a_nothing_lost_unshed :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_end && !shed_q |-> stat.spikes_dropped == '0 && stat.shed_hits == '0)
  else fail("a_nothing_lost_unshed");

  // ==========================================================================
  // INTAKE AND POOL READS
  // ==========================================================================
  a_pop_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !busy && desc.valid)
  else fail("a_pop_when_idle");

  a_busy_status :
  assert property (@(posedge clk) disable iff (!rst_n) stat.seq_busy == busy)
  else fail("a_busy_status");

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane
    logic [  PoolAw-1:0] offset;
    logic [PoolCntW-1:0] count;

    assign offset = pop ? '0 : PoolAw'(pool_rd_addr[k] - range_base[k]);
    assign count  = pop ? desc.head.lane_count[k] : range_count[k];

    a_read_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_rd_en[k] |-> (pop || busy) && offset < PoolAw'(count)
                       && (!pop || pool_rd_addr[k] == desc.head.lane_base[k]))
    else fail("a_read_in_range");

    a_prefetch_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_occ[k] == 2'd3 && !lane_pop[k] && !pop |=> lane_occ[k] == 2'd3)
    else fail("a_prefetch_no_overflow");

    // The lane's output flop puts read data on the port two cycles after the read, and the
    // merge occupancy includes that entry
    a_landing_after_read :
    assert property (@(posedge clk) disable iff (!rst_n) pool_rd_en[k] |-> ##2 lane_landing[k])
    else fail("a_landing_after_read");

    a_landing_counted :
    assert property (@(posedge clk) disable iff (!rst_n) lane_landing[k] |-> lane_occ[k] != '0)
    else fail("a_landing_counted");

    a_pop_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n) lane_pop[k] |-> lane_occ[k] != '0)
    else fail("a_pop_nonempty");

    // Once the first entries have landed, a lane with entries left always shows one
    a_lane_never_dry :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_take && taken[k] < (PoolCntW + 1)'(range_count[k]) |-> lane_occ[k] != '0)
    else fail("a_lane_never_dry");
  end

  a_take_has_winner :
  assert property (@(posedge clk) disable iff (!rst_n) merge_take |-> merge_valid)
  else fail("a_take_has_winner");

endmodule

bind cb_step_sequencer cb_seq_chk #(
    .NumPorts(NumPorts)
) u_seq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pop            (pop),
    .shed_q         (shed_q),
    .step_end       (step_end),
    .merge_take     (merge_take),
    .merge_valid    (merge_valid),
    .route_emit     (route_emit),
    .lane_pop       (u_merge.lane_pop),
    .lane_occ       (u_merge.occ_q),
    .lane_landing   (u_merge.landing_q),
    .pool_rd_en     (pool_rd_en),
    .pool_rd_addr   (pool_rd_addr),
    .ev_valid_q     (ev_valid_q),
    .ev_phase_q     (ev_phase_q),
    .fire_valid_q   (fire_valid_q),
    .fire_phase_q   (fire_phase_q),
    .mon_step_cycles(cycles_q),
    .mon_n_in       (n_in_q),
    .mon_n_s1       (n_s1_q),
    .mon_n_s2       (n_s2_q),
    .desc           (desc),
    .stat           (stat)
);
