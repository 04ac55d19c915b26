// Assertions on the descriptor queue: FIFO bounds, GSN order and release schedule.
module cb_bin_desc_chk
  import cb_pkg::*;
  import cb_bin_pkg::*;
#(
    parameter int NumLanes = NumPortsFull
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
    input logic       [$clog2(DescDepth):0] wr_q,
    input logic       [$clog2(DescDepth):0] rd_q,
    input step_info_t                       info_head,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [          TimeW-1:0] now,
    input logic                             pending,
    input logic       [          TimeW-1:0] pend_release,
    input lane_done_t [       NumLanes-1:0] done_data
);

  localparam int InfoAw = $clog2(InfoDepth);
  localparam int DescAw = $clog2(DescDepth);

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
      (DescAw + 1)'(wr_q - rd_q) <= (DescAw + 1)'(DescDepth))
  else $error("descriptor FIFO level");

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
    .NumLanes(NumLanes)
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
    .pend_release(release_q[pend_q[$clog2(DescDepth)-1:0]]),
    .done_data   (done_data)
);
