// Assertions on the descriptor queue: FIFO bounds, GSN order, release schedule and backlog.
module cb_bin_desc_chk
  import cb_pkg::*;
  import cb_bin_pkg::*;
#(
    parameter int NumLanes = NumPortsFull,
    parameter int Depth    = DescDepth,
    parameter int EntryW   = 168
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             info_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Whole step records are passed in and only their order and release fields are checked.
    input step_info_t                       info,
    input logic                             info_empty,
    input logic       [$clog2(InfoDepth):0] info_wr_q,
    input logic       [$clog2(InfoDepth):0] info_rd_q,
    input logic                             push,
    input logic                             pop,
    input logic                             full,
    input logic       [    $clog2(Depth):0] wr_q,
    input logic       [    $clog2(Depth):0] rd_q,
    input step_info_t                       info_head,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [          TimeW-1:0] now,
    input logic                             pending,
    input logic       [          TimeW-1:0] pend_release,
    input lane_done_t [       NumLanes-1:0] done_data,
    input logic       [         EntryW-1:0] push_entry,
    input logic       [         EntryW-1:0] head_entry,
    input logic       [    $clog2(Depth):0] pend_q,
    input logic       [                5:0] backlog
);

  localparam int InfoAw = $clog2(InfoDepth);
  localparam int DescAw = $clog2(Depth);

  logic [ GsnW-1:0] info_gsn_q;
  logic [ GsnW-1:0] push_gsn_q;
  logic [TimeW-1:0] release_q;
  logic             release_any_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      info_gsn_q    <= '0;
      push_gsn_q    <= '0;
      release_q     <= '0;
      release_any_q <= 1'b0;
    end else begin
      if (info_valid) begin
        info_gsn_q    <= info_gsn_q + 1'b1;
        release_q     <= info.t_release;
        release_any_q <= 1'b1;
      end
      if (push) push_gsn_q <= push_gsn_q + 1'b1;
    end
  end

  // ==========================================================================
  // FIFO BOUNDS
  // ==========================================================================
  a_info_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_valid |-> (InfoAw + 1)'(info_wr_q - info_rd_q) < (InfoAw + 1)'(InfoDepth))
  else $error("step info FIFO overflow");

  a_desc_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("descriptor FIFO overflow");

  a_desc_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> wr_q != rd_q)
  else $error("descriptor FIFO underflow");

  a_desc_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      (DescAw + 1)'(wr_q - rd_q) <= (DescAw + 1)'(Depth))
  else $error("descriptor FIFO level");

  // ==========================================================================
  // PREFETCHED HEADS
  // ==========================================================================
  // Both FIFOs keep their head in flops in front of a macro. The heads are compared with a
  // copy of every entry written, which covers the forwarding around a read of the row being
  // written.
  step_info_t              info_copy [InfoDepth];
  logic       [EntryW-1:0] entry_copy[    Depth];

  always_ff @(posedge clk) begin
    if (info_valid) info_copy[info_wr_q[InfoAw-1:0]] <= info;
    if (push) entry_copy[wr_q[DescAw-1:0]] <= push_entry;
  end

  a_info_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      !info_empty |-> info_head == info_copy[info_rd_q[InfoAw-1:0]])
  else $error("step info head differs from entry %0d", info_rd_q);

  a_desc_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_q != rd_q |-> head_entry == entry_copy[rd_q[DescAw-1:0]])
  else $error("descriptor head differs from entry %0d", rd_q);

  // ==========================================================================
  // ORDER AND RELEASE
  // ==========================================================================
  a_info_order :
  assert property (@(posedge clk) disable iff (!rst_n) info_valid |-> info.gsn == info_gsn_q)
  else $error("step %0d ended out of order", info.gsn);

  a_release_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_valid && release_any_q |-> !(info.t_release - release_q >= 32'h8000_0000))
  else $error("release of step %0d before the previous one", info.gsn);

  a_release_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_valid |-> !(info.t_release - info.t_end >= 32'h8000_0000))
  else $error("release of step %0d before its end", info.gsn);

  a_push_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> info_head.gsn == push_gsn_q && !info_empty)
  else $error("descriptor %0d pushed, %0d expected", info_head.gsn, push_gsn_q);

  // Only the first pending entry is compared, so it must never be found already due
  a_pend_not_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending |-> (pend_release - now - 1'b1) < 32'h8000_0000)
  else $error("pending release %0d already due at %0d", pend_release, now);

  // The backlog is a register loaded from the next pointers and must match the pointers it
  // stands for in every cycle.
  a_backlog :
  assert property (@(posedge clk) disable iff (!rst_n)
      backlog == 6'(pend_q - rd_q) - 6'(pend_q != rd_q))
  else $error("backlog %0d with %0d entries released", backlog, pend_q - rd_q);

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane
    a_lane_step :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> done_data[k].gsn == info_head.gsn)
    else
      $error(
          "lane %0d finished step %0d with step %0d at the head", k, done_data[k].gsn, info_head.gsn
      );
  end

endmodule

bind cb_desc_queue cb_bin_desc_chk #(
    .NumLanes(NumLanes),
    .Depth   (Depth),
    .EntryW  ($bits(push_entry))
) u_desc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .info_valid  (info_valid),
    .info        (info),
    .info_empty  (info_empty),
    .info_wr_q   (info_wr_q),
    .info_rd_q   (info_rd_q),
    .push        (push),
    .pop         (pop),
    .full        (full),
    .wr_q        (wr_q),
    .rd_q        (rd_q),
    .info_head   (info_head),
    .now         (now),
    .pending     (pending),
    .pend_release(release_q[pend_q[$clog2(Depth)-1:0]]),
    .done_data   (done_data),
    .push_entry  (push_entry),
    .head_entry  (head_entry),
    .pend_q      (pend_q),
    .backlog     (backlog_q)
);
