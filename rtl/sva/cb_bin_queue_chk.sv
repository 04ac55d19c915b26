// Assertions on one sample queue: capacity, macro ports, order, GSN rebuild, output copy and reset.
module cb_bin_queue_chk
  import cb_pkg::*;
  import cb_bin_pkg::*;
#(
    parameter int ChPerPort = ChPerPortFull
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             in_valid,
    input logic                                             in_ready,
    input sample_t                                          in_data,
    input logic                                             out_valid,
    input logic                                             out_ready,
    input sample_t                                          out_data,
    input logic                                             row_write,
    input logic                                             row_read,
    input logic         [$clog2(queue_rows(ChPerPort))-1:0] wr_ptr_q,
    input logic         [$clog2(queue_rows(ChPerPort))-1:0] rd_ptr_q,
    input logic                                             read_pending_q,
    input logic         [              $clog2(HeadDepth):0] head_count_q,
    input queue_entry_t                                     head_out_q,
    input queue_entry_t                                     head_at_rd
);

  localparam int Capacity = queue_rows(ChPerPort) + HeadDepth;
  localparam int MirrorAw = $clog2(Capacity);
  localparam int MirrorCountW = MirrorAw + 1;

  // ==========================================================================
  // MIRROR QUEUE
  // ==========================================================================
  sample_t                    mirror_q       [Capacity];
  logic    [    MirrorAw-1:0] mirror_wr_q;
  logic    [    MirrorAw-1:0] mirror_rd_q;
  logic    [MirrorCountW-1:0] mirror_count_q;
  logic                       push;
  logic                       pop;

  assign push = in_valid & in_ready;
  assign pop  = out_valid & out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mirror_wr_q    <= '0;
      mirror_rd_q    <= '0;
      mirror_count_q <= '0;
    end else begin
      if (push) begin
        mirror_q[mirror_wr_q] <= in_data;
        mirror_wr_q <= (int'(mirror_wr_q) == Capacity - 1) ? '0 : mirror_wr_q + 1'b1;
      end
      if (pop) mirror_rd_q <= (int'(mirror_rd_q) == Capacity - 1) ? '0 : mirror_rd_q + 1'b1;
      mirror_count_q <= mirror_count_q + MirrorCountW'(push) - MirrorCountW'(pop);
    end
  end

  // ==========================================================================
  // CAPACITY AND MACRO PORTS
  // ==========================================================================
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> int'(mirror_count_q) < Capacity)
  else $error("queue took an entry while holding %0d", mirror_count_q);

  a_row_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_write && row_read |-> wr_ptr_q != rd_ptr_q)
  else $error("queue row %0d written and read in one cycle", wr_ptr_q);

  a_head_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(head_count_q) + int'(read_pending_q) <= HeadDepth)
  else $error("head holds %0d entries with a read pending", head_count_q);

  a_hits_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> in_data.hits < HitsW'(1 << QueueHitsW))
  else $error("queue entry carries %0d hits", in_data.hits);

  // ==========================================================================
  // ORDER AND GSN
  // ==========================================================================
  // Every offered head equals the oldest entry taken and not yet passed on, so an entry leaves
  // exactly once, in order and with its GSN.
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> mirror_count_q != '0 && out_data == mirror_q[mirror_rd_q])
  else $error("queue offers step %0d input %0d out of order", out_data.gsn, out_data.input_idx);

  a_gsn_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> head_out_q.gsn_low == out_data.gsn[QueueGsnW-1:0])
  else $error("head entry of GSN bits %0d at step %0d", head_out_q.gsn_low, out_data.gsn);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("queue head withdrawn before it was taken");

  // ==========================================================================
  // OUTPUT REGISTERS
  // ==========================================================================
  // The outputs leave from copies of the head entry and the seal count. They are compared in
  // every cycle, also while nothing is offered.
  logic [GsnW-1:0] seals_q;

  always_ff @(posedge clk) begin
    if (!rst_n) seals_q <= '0;
    else if (pop && out_data.kind == SmpSeal) seals_q <= seals_q + 1'b1;
  end

  a_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n) head_out_q == head_at_rd)
  else $error("head copy differs from the entry at the read pointer");

  a_gsn_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_data.gsn == seals_q)
  else $error("queue offers step %0d after %0d seals", out_data.gsn, seals_q);

  // ==========================================================================
  // RESET
  // ==========================================================================
  logic after_reset_q;

  always_ff @(posedge clk) after_reset_q <= !rst_n;

  // A read issued in the cycle before a reset returns in the reset cycle and must be dropped
  a_reset_drops_read :
  assert property (@(posedge clk) after_reset_q && rst_n |-> !read_pending_q && head_count_q == '0)
  else $error("queue head not empty in the first cycle after reset");

endmodule

bind cb_sample_queue cb_bin_queue_chk #(
    .ChPerPort(ChPerPort)
) u_queue_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .in_data       (in_data),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_data      (out_data),
    .row_write     (row_write),
    .row_read      (row_read),
    .wr_ptr_q      (wr_ptr_q),
    .rd_ptr_q      (rd_ptr_q),
    .read_pending_q(read_pending_q),
    .head_count_q  (head_count_q),
    .head_out_q    (head_out_q),
    .head_at_rd    (head_q[head_rd_q])
);
