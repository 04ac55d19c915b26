// Assertions on the time binner boundary: sample and descriptor handshakes, order and release.
module cb_binner_chk
  import cb_pkg::*;
#(
    parameter int NumPorts  = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic    [NumPorts-1:0] smp_valid,
    input logic    [NumPorts-1:0] smp_ready,
    input sample_t [NumPorts-1:0] smp_data,
    input logic    [NumPorts-1:0] lane_taken,    // sample handed to lane 0, which takes every seal
    input sample_t [NumPorts-1:0] lane_data,
    input logic                   desc_valid,
    input logic                   desc_ready,
    input desc_t                  desc_head,
    input logic    [         5:0] desc_backlog,
    input logic    [   TimeW-1:0] now,
    input logic                   rt_valid,
    input logic    [    GsnW-1:0] rt_gsn,
    input logic    [    GsnW-1:0] seal_ptr,
    input logic                   init_busy,
    input logic                   timer_init
);

  localparam int NumInputs = NumPorts * ChPerPort;
  localparam int NumLanes = NumPorts;

  function automatic logic time_reached(input logic [TimeW-1:0] t_now, input logic [TimeW-1:0] t);
    logic [TimeW-1:0] diff;
    diff = t_now - t;
    return ~diff[TimeW-1];
  endfunction

  // ==========================================================================
  // SAMPLE STREAMS
  // ==========================================================================
  logic [NumPorts-1:0][GsnW-1:0] open_gsn_q;  // step each port is flushing

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_gsn_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (smp_valid[p] && smp_ready[p] && smp_data[p].kind == SmpSeal)
          open_gsn_q[p] <= open_gsn_q[p] + 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_smp_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        smp_valid[p] && !smp_ready[p] |=> smp_valid[p] && $stable(
        smp_data[p]
    ))
    else $error("port %0d sample withdrawn before it was taken", p);

    // One seal per GSN in order, and samples only of the step being flushed
    a_smp_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        smp_valid[p] |-> smp_data[p].gsn == open_gsn_q[p])
    else
      $error(
          "port %0d sample of step %0d while step %0d is open", p, smp_data[p].gsn, open_gsn_q[p]
      );

    a_smp_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        smp_valid[p] && smp_data[p].kind == SmpData |-> int'(smp_data[p].input_idx) < NumInputs)
    else $error("port %0d sample for input %0d", p, smp_data[p].input_idx);

    // A step is flushed only once the timer or a later hit may have sealed it
    a_smp_sealed :
    assert property (@(posedge clk) disable iff (!rst_n) smp_valid[p] |-> rt_valid)
    else $error("port %0d sample before any step started", p);
  end

  // ==========================================================================
  // PARTIAL TABLE WAIT
  // ==========================================================================
  // A lane keeps a port's table of step s sealed until every port has sealed s and the lane
  // has flushed s - 1, so the port's samples of s + 2 wait. The flush can start one cycle after
  // the lanes take the last seal token of s or finish s - 1, it frees the tables at most
  // ChPerPort + 3 cycles after its start, and the held sample is taken one cycle later. Every
  // cycle in which the flush waits for a free list buffer adds one.
  localparam int TableWait = ChPerPort + 5;
  localparam int Slots = 8;  // steps tracked at once
  localparam int SlotW = $clog2(Slots);
  localparam int PortCountW = $clog2(NumPorts + 1);

  // Read from the lanes by upward name, because a bind cannot list a parameterized number of
  // generate instances.
  logic [NumLanes-1:0]           lane_freed;
  logic [NumLanes-1:0][GsnW-1:0] lane_flush_gsn;
  logic [NumLanes-1:0]           lane_list_wait;

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane_view
    assign lane_freed[k] = g_lane[k].u_lane.flush_done;
    assign lane_flush_gsn[k] = g_lane[k].u_lane.flush_gsn_q;
    assign lane_list_wait[k] = !g_lane[k].u_lane.flush_run_q && g_lane[k].u_lane.all_sealed &&
        g_lane[k].u_lane.list_full_q[g_lane[k].u_lane.list_wr_q];
  end

  // Per step: seal tokens taken by the lanes, list buffer waits and lanes that freed it
  logic [Slots-1:0][      GsnW-1:0] sealed_gsn_q;
  logic [Slots-1:0][PortCountW-1:0] sealed_count_q;
  logic [Slots-1:0][     TimeW-1:0] sealed_at_q;
  logic [Slots-1:0][     TimeW-1:0] list_wait_q;
  logic [Slots-1:0][      GsnW-1:0] freed_gsn_q;
  logic [Slots-1:0][PortCountW-1:0] freed_count_q;
  logic [Slots-1:0][     TimeW-1:0] freed_at_q;

  logic [Slots-1:0][      GsnW-1:0] sealed_gsn_next;
  logic [Slots-1:0][PortCountW-1:0] sealed_count_next;
  logic [Slots-1:0][     TimeW-1:0] sealed_at_next;
  logic [Slots-1:0][     TimeW-1:0] list_wait_next;
  logic [Slots-1:0][      GsnW-1:0] freed_gsn_next;
  logic [Slots-1:0][PortCountW-1:0] freed_count_next;
  logic [Slots-1:0][     TimeW-1:0] freed_at_next;
  logic [Slots-1:0]                 list_wait_now;

  always_comb begin
    logic [SlotW-1:0] slot;
    sealed_gsn_next   = sealed_gsn_q;
    sealed_count_next = sealed_count_q;
    sealed_at_next    = sealed_at_q;
    list_wait_next    = list_wait_q;
    freed_gsn_next    = freed_gsn_q;
    freed_count_next  = freed_count_q;
    freed_at_next     = freed_at_q;
    list_wait_now     = '0;

    // The first seal token of a step takes over the slot of the step eight earlier
    for (int p = 0; p < NumPorts; p++) begin
      slot = lane_data[p].gsn[SlotW-1:0];
      if (lane_taken[p] && lane_data[p].kind == SmpSeal) begin
        if (sealed_gsn_next[slot] != lane_data[p].gsn) begin
          sealed_gsn_next[slot]   = lane_data[p].gsn;
          sealed_count_next[slot] = '0;
          list_wait_next[slot]    = '0;
        end
        sealed_count_next[slot] = sealed_count_next[slot] + 1'b1;
        sealed_at_next[slot]    = now;
      end
    end

    for (int k = 0; k < NumLanes; k++) begin
      slot = lane_flush_gsn[k][SlotW-1:0];
      if (lane_list_wait[k]) list_wait_now[slot] = 1'b1;
      if (lane_freed[k]) begin
        if (freed_gsn_next[slot] != lane_flush_gsn[k]) begin
          freed_gsn_next[slot]   = lane_flush_gsn[k];
          freed_count_next[slot] = '0;
        end
        freed_count_next[slot] = freed_count_next[slot] + 1'b1;
        freed_at_next[slot]    = now;
      end
    end

    for (int i = 0; i < Slots; i++) begin
      list_wait_next[i] = list_wait_next[i] + TimeW'(list_wait_now[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sealed_gsn_q   <= '0;
      sealed_count_q <= '0;
      sealed_at_q    <= '0;
      list_wait_q    <= '0;
      freed_gsn_q    <= '0;
      freed_count_q  <= '0;
      freed_at_q     <= '0;
    end else begin
      sealed_gsn_q   <= sealed_gsn_next;
      sealed_count_q <= sealed_count_next;
      sealed_at_q    <= sealed_at_next;
      list_wait_q    <= list_wait_next;
      freed_gsn_q    <= freed_gsn_next;
      freed_count_q  <= freed_count_next;
      freed_at_q     <= freed_at_next;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_wait
    logic [ GsnW-1:0] held_step;  // step whose tables the held sample waits for
    logic [ GsnW-1:0] before_step;
    logic [SlotW-1:0] held_slot;
    logic [SlotW-1:0] before_slot;
    logic             known;
    logic [TimeW-1:0] start;
    logic [TimeW-1:0] limit;

    assign held_step = smp_data[p].gsn - GsnW'(2);
    assign before_step = smp_data[p].gsn - GsnW'(3);
    assign held_slot = held_step[SlotW-1:0];
    assign before_slot = before_step[SlotW-1:0];

    // Until every port has sealed the step and every lane has flushed the one before, the
    // flush cannot start and any wait is allowed.
    assign known = sealed_gsn_q[held_slot] == held_step &&
        sealed_count_q[held_slot] == PortCountW'(NumPorts) &&
        freed_gsn_q[before_slot] == before_step &&
        freed_count_q[before_slot] == PortCountW'(NumLanes);
    assign start = time_reached(
        sealed_at_q[held_slot], freed_at_q[before_slot]
    ) ? sealed_at_q[held_slot] : freed_at_q[before_slot];
    assign limit = start + TimeW'(TableWait) + list_wait_q[held_slot];

    a_table_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        smp_valid[p] && !smp_ready[p] && known |-> time_reached(
        limit, now
    ))
    else
      $error(
          "port %0d sample of step %0d held at %0d, tables of step %0d free by %0d",
          p,
          smp_data[p].gsn,
          now,
          held_step,
          limit
      );
  end

  // ==========================================================================
  // DESCRIPTORS
  // ==========================================================================
  logic [GsnW-1:0] pop_gsn_q;

  always_ff @(posedge clk) begin
    if (!rst_n) pop_gsn_q <= '0;
    else if (desc_valid && desc_ready) pop_gsn_q <= pop_gsn_q + 1'b1;
  end

  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_head
  ))
  else $error("descriptor withdrawn before it was taken");

  a_desc_order :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> desc_head.gsn == pop_gsn_q)
  else $error("descriptor %0d offered, %0d expected", desc_head.gsn, pop_gsn_q);

  a_desc_release :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> time_reached(
      now, desc_head.t_release
  ))
  else $error("descriptor %0d offered before its release cycle", desc_head.gsn);

  a_desc_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> time_reached(
      now, desc_head.t_end
  ))
  else $error("descriptor %0d offered before its step ended", desc_head.gsn);

  a_backlog_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !desc_valid |-> desc_backlog == '0)
  else $error("backlog without a released head");

  a_backlog_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(desc_backlog) < DescDepth)
  else $error("backlog %0d", desc_backlog);

  // ==========================================================================
  // TIMER
  // ==========================================================================
  a_seal_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_valid |-> (GsnW'(rt_gsn - seal_ptr + 1'b1) < GsnW'(DescDepth * 2)))
  else $error("timer seal pointer %0d past the step in progress %0d", seal_ptr, rt_gsn);

  a_rt_steps :
  assert property (@(posedge clk) disable iff (!rst_n) rt_valid && $past(
      rt_valid
  ) |-> rt_gsn == $past(
      rt_gsn
  ) || rt_gsn == $past(
      rt_gsn
  ) + 1'b1)
  else $error("step in progress jumped from %0d to %0d", $past(rt_gsn), rt_gsn);

  // ==========================================================================
  // INIT
  // ==========================================================================
  a_init_copy :
  assert property (@(posedge clk) disable iff (!rst_n) timer_init == init_busy)
  else $error("timer init window %0b, init_busy %0b", timer_init, init_busy);

endmodule

bind cb_time_binner cb_binner_chk #(
    .NumPorts (NumPorts),
    .ChPerPort(ChPerPort)
) u_binner_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .smp_valid   (smp_valid),
    .smp_ready   (smp_ready),
    .smp_data    (smp_data),
    .lane_taken  (lane_valid[0]),
    .lane_data   (lane_data),
    .desc_valid  (desc.valid),
    .desc_ready  (desc.ready),
    .desc_head   (desc.head),
    .desc_backlog(desc.backlog),
    .now         (timer.now),
    .rt_valid    (timer.rt_valid),
    .rt_gsn      (timer.rt_gsn),
    .seal_ptr    (timer.seal_ptr),
    .init_busy   (cfg.init_busy),
    .timer_init  (u_timer.init_q)
);
