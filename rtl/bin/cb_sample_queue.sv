// Sample queue of one port: macro rows behind a flip-flop head, handed to the crossbar in order.
module cb_sample_queue
  import cb_pkg::*;
  import cb_bin_pkg::*;
#(
    parameter  int ChPerPort = ChPerPortFull,
    localparam int Rows      = queue_rows(ChPerPort)
) (
    input logic clk,
    input logic rst_n,

    // CONDITIONER SIDE
    input  logic    in_valid,
    output logic    in_ready,
    input  sample_t in_data,

    // CROSSBAR SIDE
    output logic    out_valid,
    input  logic    out_ready,
    output sample_t out_data
);

  localparam int RowAw = $clog2(Rows);
  localparam int HeadAw = $clog2(HeadDepth);

  // ==========================================================================
  // PUSH
  // ==========================================================================
  queue_entry_t              in_entry;
  logic                      push;
  logic                      pop;
  logic                      bypass;
  logic                      row_write;
  logic                      row_read;
  logic         [ RowAw-1:0] wr_ptr_q;
  logic         [ RowAw-1:0] rd_ptr_q;
  logic         [   RowAw:0] rows_q;  // rows written and not yet read
  logic                      full_q;
  logic                      read_pending_q;  // macro read returns in this cycle
  logic         [  HeadAw:0] head_count_q;
  logic         [HeadAw-1:0] head_wr_q;
  logic         [HeadAw-1:0] head_rd_q;
  queue_entry_t              row_data;

  assign in_entry.kind = in_data.kind;
  assign in_entry.gsn_low = in_data.gsn[QueueGsnW-1:0];
  assign in_entry.input_idx = in_data.input_idx;
  assign in_entry.value = in_data.value;
  assign in_entry.hits = in_data.hits[QueueHitsW-1:0];

  // A full macro refuses even when its oldest row is read in the same cycle, because the write
  // would then hit the row being read and the macro has no conflict handling.
  assign in_ready = ~full_q;
  assign push = in_valid & in_ready;

  // Bypass into the head only while every older entry is already there
  assign bypass = push & (rows_q == '0) & ~read_pending_q &
      (head_count_q != (HeadAw + 1)'(HeadDepth));
  assign row_write = push & ~bypass;

  // Reads run ahead while the head has room for them
  assign row_read = rst_n & (rows_q != '0) &
      ((head_count_q + (HeadAw + 1)'(read_pending_q)) != (HeadAw + 1)'(HeadDepth));

  // ==========================================================================
  // MACRO
  // ==========================================================================
  cb_ram_2p #(
      .Depth(Rows),
      .Width($bits(queue_entry_t))
  ) u_rows (
      .clk    (clk),
      .wr_en  (row_write),
      .wr_addr(wr_ptr_q),
      .wr_data(in_entry),
      .rd_en  (row_read),
      .rd_addr(rd_ptr_q),
      .rd_data(row_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      rows_q         <= '0;
      full_q         <= 1'b0;
      read_pending_q <= 1'b0;
    end else begin
      if (row_write) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (row_read) rd_ptr_q <= rd_ptr_q + 1'b1;
      rows_q <= rows_q + (RowAw + 1)'(row_write) - (RowAw + 1)'(row_read);
      full_q <= (rows_q + (RowAw + 1)'(row_write) - (RowAw + 1)'(row_read)) == (RowAw + 1)'(Rows);
      read_pending_q <= row_read;
    end
  end

  // ==========================================================================
  // HEAD
  // ==========================================================================
  // The macro output goes straight into a head entry, so its clock to output time meets no
  // logic before the flip-flops.
  queue_entry_t              head_q       [HeadDepth];
  logic                      head_write;
  queue_entry_t              head_in;
  logic         [HeadAw-1:0] head_rd_step;
  queue_entry_t              head_held;  // entry under the next read pointer, if not written now
  logic                      head_take;  // the next read pointer names the entry written now
  queue_entry_t              head_out_q;  // entry at head_rd_q
  logic         [  GsnW-1:0] gsn_q;  // GSN of the head
  logic         [  GsnW-1:0] step_next_q;  // gsn_q + 1 before the last cycle's seal is counted
  logic                      step_event_q;  // a seal left in the last cycle
  logic         [  GsnW-1:0] gsn_after_seal;

  assign head_write = bypass | read_pending_q;
  assign head_in = read_pending_q ? row_data : in_entry;

  always_ff @(posedge clk) begin
    if (head_write) head_q[head_wr_q] <= head_in;
  end

  assign out_valid = (head_count_q != '0);
  assign pop = out_valid & out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_count_q <= '0;
      head_wr_q    <= '0;
      head_rd_q    <= '0;
      gsn_q        <= '0;
      step_next_q  <= GsnW'(1);
      step_event_q <= 1'b0;
    end else begin
      if (head_write) head_wr_q <= head_wr_q + 1'b1;
      if (pop) head_rd_q <= head_rd_q + 1'b1;
      head_count_q <= head_count_q + (HeadAw + 1)'(head_write) - (HeadAw + 1)'(pop);
      step_event_q <= pop && head_out_q.kind == SmpSeal;
      if (pop && head_out_q.kind == SmpSeal) gsn_q <= gsn_after_seal;
      if (step_event_q) step_next_q <= step_next_q + 1'b1;
    end
  end

  // OUTPUT COPY
  // head_out_q repeats head_q[head_rd_q] so that the outputs leave from flip-flops. A write
  // lands under the next read pointer only into an empty head or behind a last entry that
  // leaves, and the macro data is then given the last multiplexer to keep its late arrival
  // short. In reset the copy follows entry 0, which a read returning in that cycle can write.
  assign head_rd_step = head_rd_q + 1'b1;

  always_comb begin
    if (!rst_n) begin
      head_held = head_q[0];
      head_take = head_write && head_wr_q == '0;
    end else begin
      head_held = pop ? head_q[head_rd_step] : head_q[head_rd_q];
      head_take = head_write &&
          (head_count_q == '0 || (pop && head_count_q == (HeadAw + 1)'(1)));
    end
  end

  always_ff @(posedge clk) begin
    if (head_take && read_pending_q) head_out_q <= row_data;
    else if (head_take) head_out_q <= in_entry;
    else head_out_q <= head_held;
  end

  // GSN REBUILD
  // Every port seals each GSN once and in order, so the head's own seal count is the GSN. The
  // pop follows the lanes' ready late in the cycle, so it only selects the next gsn_q, and the
  // increment starts at flip-flops because step_next_q catches up a cycle after the seal.
  assign gsn_after_seal = step_event_q ? step_next_q + 1'b1 : step_next_q;

  assign out_data.kind = head_out_q.kind;
  assign out_data.gsn = gsn_q;
  assign out_data.input_idx = head_out_q.input_idx;
  assign out_data.value = head_out_q.value;
  assign out_data.hits = HitsW'(head_out_q.hits);

endmodule
