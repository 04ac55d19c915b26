// Assertions on the time binner boundary: handshakes, order, release and the window start.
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
    input logic    [NumPorts-1:0] pool_stall,
    input logic                   desc_full,
    input logic                   desc_valid,
    input logic                   desc_ready,
    input desc_t                  desc_head,
    input logic    [         5:0] desc_backlog,
    input logic    [   TimeW-1:0] now,
    input logic                   rt_valid,
    input logic    [    GsnW-1:0] rt_gsn,
    input logic    [    GsnW-1:0] seal_ptr,
    input logic                   init_busy,
    input logic                   timer_init,

    // TIMING PINS AND START DECISION
    input logic                                window_start,
    input logic [       TagW-1:0]              window_tag,
    input logic                                eos,
    input logic                                ws_accept,
    input logic                                ws_refuse,
    input logic                                win_opened,
    input logic                                win_refused,
    input logic                                window_open,
    input logic [(1 << TagW)-1:0]              win_valid,
    input logic [(1 << TagW)-1:0][   GsnW-1:0] win_base_gsn,
    input logic                                info_valid,
    input logic                                info_last,
    input logic                                info_eos
);

  localparam int NumInputs = NumPorts * ChPerPort;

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
  // QUEUE HOLD
  // ==========================================================================
  // A queue is held from a pool stall or a full descriptor queue until it is next empty while
  // neither holds. Outside a hold it takes every sample and stays within the steps that the
  // longest HIT_LATENCY at the shortest STEP_PERIOD can queue.
  localparam int QueueLimit = cb_bin_pkg::queue_steps(ChPerPort) * (ChPerPort + 1);
  localparam int EntryW = $clog2(cb_bin_pkg::queue_rows(ChPerPort) + cb_bin_pkg::HeadDepth) + 1;

  // Read from the queues by upward name, because a bind cannot list a parameterized number of
  // generate instances.
  logic [NumPorts-1:0][EntryW-1:0] queue_entries;
  logic                            hold_cause;
  logic [NumPorts-1:0]             held;
  logic [NumPorts-1:0]             held_q;

  for (genvar p = 0; p < NumPorts; p++) begin : g_queue_view
    assign queue_entries[p] = EntryW'(g_queue[p].u_queue.rows_q)
        + EntryW'(g_queue[p].u_queue.read_pending_q) + EntryW'(g_queue[p].u_queue.head_count_q);
  end

  assign hold_cause = (|pool_stall) | desc_full;

  for (genvar p = 0; p < NumPorts; p++) begin : g_hold
    assign held[p] = hold_cause | (held_q[p] & (queue_entries[p] != '0));

    a_queue_takes :
    assert property (@(posedge clk) disable iff (!rst_n) smp_valid[p] && !smp_ready[p] |-> held[p])
    else $error("port %0d sample refused outside a queue hold", p);

    a_queue_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        !held[p] |-> int'(queue_entries[p]) <= QueueLimit)
    else $error("port %0d queue holds %0d entries outside a hold", p, queue_entries[p]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) held_q <= '0;
    else held_q <= held;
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
  // WINDOW START AND EOS
  // ==========================================================================
  // The pins act one cycle after they are sampled, and a pin sampled in reset is lost. An eos
  // that acts while a window is open, or with the start that opens one, ends the step in
  // progress.
  logic            start_pin_q;
  logic [TagW-1:0] tag_pin_q;
  logic            eos_pin_q;
  logic            opened_q;
  logic [TagW-1:0] opened_tag_q;
  logic            eos_due;
  logic            eos_due_q;

  assign eos_due = eos_due_q | (eos_pin_q & (window_open | ws_accept));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pin_q  <= 1'b0;
      tag_pin_q    <= '0;
      eos_pin_q    <= 1'b0;
      opened_q     <= 1'b0;
      opened_tag_q <= '0;
      eos_due_q    <= 1'b0;
    end else begin
      start_pin_q  <= window_start;
      tag_pin_q    <= window_tag;
      eos_pin_q    <= eos;
      opened_q     <= ws_accept;
      opened_tag_q <= tag_pin_q;
      eos_due_q    <= eos_due & ~info_valid;
    end
  end

  a_start_decided :
  assert property (@(posedge clk) disable iff (!rst_n) (ws_accept || ws_refuse) == start_pin_q)
  else $error("start decision %0b %0b without window_start one cycle before", ws_accept, ws_refuse);

  a_start_one_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ws_accept && ws_refuse) && win_opened == ws_accept && win_refused == ws_refuse)
  else $error("start accepted %0b and refused %0b", ws_accept, ws_refuse);

  a_start_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) window_open |-> !ws_accept)
  else $error("start accepted while a window is open");

  a_start_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      opened_q |-> window_open && win_valid[opened_tag_q] && win_base_gsn[opened_tag_q] == rt_gsn)
  else $error("window opened without tag %0d of its strobe", opened_tag_q);

  a_eos_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_valid |-> info_eos == eos_due && (info_last || !eos_due))
  else $error("step ended with eos %0b last %0b, eos acted %0b", info_eos, info_last, eos_due);

  // ==========================================================================
  // INIT
  // ==========================================================================
  a_init_copy :
  assert property (@(posedge clk) disable iff (!rst_n) timer_init == init_busy)
  else $error("timer init window %0b, init_busy %0b", timer_init, init_busy);

endmodule

bind cb_bin_front cb_binner_chk #(
    .NumPorts (NumPorts),
    .ChPerPort(ChPerPort)
) u_binner_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .smp_valid   (smp_valid),
    .smp_ready   (smp_ready),
    .smp_data    (smp_data),
    .pool_stall  (lane_stall),
    .desc_full   (u_desc_queue.full),
    .desc_valid  (desc.valid),
    .desc_ready  (desc.ready),
    .desc_head   (desc.head),
    .desc_backlog(desc.backlog),
    .now         (timer.now),
    .rt_valid    (timer.rt_valid),
    .rt_gsn      (timer.rt_gsn),
    .seal_ptr    (timer.seal_ptr),
    .init_busy   (cfg.init_busy),
    .timer_init  (u_timer.init_q),
    .window_start(window_start),
    .window_tag  (window_tag),
    .eos         (eos),
    .ws_accept   (cfg.ws_accept),
    .ws_refuse   (cfg.ws_refuse),
    .win_opened  (stat.win_opened),
    .win_refused (stat.win_refused),
    .window_open (stat.window_open),
    .win_valid   (timer.win_valid),
    .win_base_gsn(timer.win_base_gsn),
    .info_valid  (info_valid),
    .info_last   (info.last),
    .info_eos    (info.eos)
);
