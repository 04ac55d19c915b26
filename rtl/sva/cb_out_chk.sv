// Assertions on the output: stream protocol, record FIFO and trigger order.
module cb_out_chk
  import cb_pkg::*;
#(
    localparam int QueueFillW = $clog2(TrigQueueDepth + 1),
    localparam int FifoFillW  = $clog2(RecFifoDepth + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic               [     TimeW-1:0] now,
    input logic                                trigger,
    input logic                                accept,
    input logic                                drop,
    input logic                                push_entry,
    input logic               [     TimeW-1:0] due,
    input logic               [     TimeW-1:0] arrival,
    input logic                                no_latency,
    input logic               [QueueFillW-1:0] pending,
    input logic               [QueueFillW-1:0] stored,
    input logic               [ FifoFillW-1:0] fifo_count,
    input logic                                fifo_written,
    input logic                                fifo_dropped,
    input logic                                push,
          cb_decision_if.trig                  dec,
          cb_axis_if.mgr                       axis,
          cb_cfg_if.trig                       cfg
);

  localparam int MaxWait = (1 << TrigLatW) + TrigQueueDepth;
  localparam int PtrW = $clog2(TrigQueueDepth);
  localparam logic [PtrW-1:0] LastEntry = PtrW'(TrigQueueDepth - 1);
  localparam int MinRecordGap = TrigPath - 1;

  function automatic logic later(input logic [TimeW-1:0] a, input logic [TimeW-1:0] b);
    logic [TimeW-1:0] diff;
    diff = a - b;
    return !diff[TimeW-1] && diff != '0;
  endfunction

  // ==========================================================================
  // REFERENCE STATE
  // ==========================================================================
  // Accepted decisions in decision order, retired by the pin.
  logic [TrigQueueDepth-1:0][TimeW-1:0] ref_due;
  logic [TrigQueueDepth-1:0][TimeW-1:0] ref_arrival;
  logic [TrigQueueDepth-1:0]            ref_no_latency;
  logic [          PtrW-1:0]            ref_write;
  logic [          PtrW-1:0]            ref_read;
  logic [            PtrW:0]            ref_count;
  logic                                 window_decided;  // decision seen, record not yet
  logic [         WseqW-1:0]            decided_seq;
  logic [               7:0]            record_gap;  // cycles since the last record, saturating
  logic                                 trigger_q;
  logic                                 stalled;
  logic                                 before_arrival;
  logic                                 before_due;
  logic                                 at_arrival;
  logic                                 at_due;

  assign before_arrival = later(ref_arrival[ref_read], now);
  assign before_due = later(ref_due[ref_read], now);
  assign at_arrival = now == ref_arrival[ref_read];
  assign at_due = !ref_no_latency[ref_read] && now == ref_due[ref_read];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_due        <= '0;
      ref_arrival    <= '0;
      ref_no_latency <= '0;
      ref_write      <= '0;
      ref_read       <= '0;
      ref_count      <= '0;
      window_decided <= 1'b0;
      decided_seq    <= '0;
      record_gap     <= '1;
      trigger_q      <= 1'b0;
    end else begin
      trigger_q <= trigger;
      if (accept) begin
        ref_due[ref_write]        <= due;
        ref_arrival[ref_write]    <= arrival;
        ref_no_latency[ref_write] <= no_latency;
        ref_write                 <= (ref_write == LastEntry) ? '0 : ref_write + 1'b1;
      end
      if (trigger) ref_read <= (ref_read == LastEntry) ? '0 : ref_read + 1'b1;
      ref_count <= ref_count + (PtrW + 1)'(accept) - (PtrW + 1)'(trigger);

      if (dec.rec_valid) window_decided <= 1'b0;
      else if (dec.dec_valid) window_decided <= 1'b1;
      if (dec.dec_valid) decided_seq <= dec.dec_win_seq;

      if (dec.rec_valid) record_gap <= '0;
      else if (record_gap != '1) record_gap <= record_gap + 1'b1;
    end
  end

  // ==========================================================================
  // AXI4-STREAM
  // ==========================================================================
  assign stalled = axis.tvalid && !axis.tready;

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> axis.tvalid);

  a_tdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> $stable(axis.tdata));

  a_tlast_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> $stable(axis.tlast));

  a_tlast_set :
  assert property (@(posedge clk) disable iff (!rst_n) axis.tvalid |-> axis.tlast);

  a_tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !axis.tvalid);

  a_trigger_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !trigger);

  // ==========================================================================
  // RECORD FIFO
  // ==========================================================================
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= FifoFillW'(RecFifoDepth));

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_written |-> fifo_count < FifoFillW'(RecFifoDepth));

  a_fifo_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_dropped |-> fifo_count == FifoFillW'(RecFifoDepth));

  a_fifo_tvalid :
  assert property (@(posedge clk) disable iff (!rst_n) axis.tvalid == (fifo_count != '0));

  a_record_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg.rec_done == (fifo_written || fifo_dropped) && cfg.rec_done == push);

  // ==========================================================================
  // TRIGGER QUEUE AND PIN
  // ==========================================================================
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending <= QueueFillW'(TrigQueueDepth) && stored <= pending);

  // The specification's limits bound the pending triggers by the queue depth, so a decision
  // never finds the queue full and the drop path stays unused.
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !drop);

  a_entry_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_entry |-> stored < QueueFillW'(TrigQueueDepth));

  a_queue_tracks_reference :
  assert property (@(posedge clk) disable iff (!rst_n) (PtrW + 1)'(pending) == ref_count);

  a_pin_has_decision :
  assert property (@(posedge clk) disable iff (!rst_n) trigger |-> ref_count != '0);

  a_pin_not_before_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) trigger |-> !before_arrival);

  a_pin_not_before_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      trigger && !ref_no_latency[ref_read] |-> !before_due);

  // A pin later than both bounds is only held back by the previous decision's pin.
  a_pin_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      trigger && !at_arrival && !at_due |-> trigger_q);

  a_pin_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_count != '0 |-> (now - ref_arrival[ref_read]) <= TimeW'(MaxWait));

  // ==========================================================================
  // DECISIONS AND RECORDS
  // ==========================================================================
  a_decisions_apart :
  assert property (@(posedge clk) disable iff (!rst_n) dec.dec_valid |=> !dec.dec_valid);

  a_one_decision_per_window :
  assert property (@(posedge clk) disable iff (!rst_n) dec.dec_valid |-> !window_decided);

  a_decision_in_window_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec.rec_valid && window_decided |-> dec.rec.win_seq == decided_seq);

  a_decision_with_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec.rec_valid && dec.dec_valid |-> dec.rec.win_seq == dec.dec_win_seq);

  a_undecided_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec.rec_valid && !dec.rec.decided |-> dec.rec.result == '0 && !dec.rec.early);

  a_early_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec.rec_valid && dec.rec.early |-> window_decided);

  a_trigger_fields_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec.rec_valid |-> !dec.rec.trig_issued && !dec.rec.trig_late);

  a_record_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec.rec_valid |-> record_gap >= 8'(MinRecordGap));

endmodule

bind cb_trigger_out cb_out_chk u_out_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .now         (timer.now),
    .trigger     (trigger),
    .accept      (u_queue.accept),
    .drop        (u_queue.drop),
    .push_entry  (u_queue.push),
    .due         (u_queue.s2_due),
    .arrival     (u_queue.s2_arrival),
    .no_latency  (u_queue.s2_no_latency),
    .pending     (u_queue.pending_q),
    .stored      (u_queue.stored_q),
    .fifo_count  (u_fifo.count_q),
    .fifo_written(u_fifo.written),
    .fifo_dropped(u_fifo.dropped),
    .push        (push),
    .dec         (dec),
    .axis        (axis),
    .cfg         (cfg)
);
