// Record FIFO with the AXI4-Stream manager on its read side.
module cb_record_fifo
  import cb_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          push,
    input  record_t       push_record,
    output logic          written,
    output logic          dropped,
           cb_axis_if.mgr axis
);

  localparam int PtrW = $clog2(RecFifoDepth);
  localparam int FillW = $clog2(RecFifoDepth + 1);
  localparam logic [FillW-1:0] Full = FillW'(RecFifoDepth);

  logic    [ PtrW-1:0] write_ptr_q;
  logic    [ PtrW-1:0] read_ptr_q;
  logic    [ PtrW-1:0] read_ptr_d;
  logic    [FillW-1:0] count_q;
  logic    [FillW-1:0] count_d;
  logic                valid_q;  // count_q != 0
  logic                pop;
  record_t             next_stored;
  record_t             head_q;  // record at read_ptr_q

  // A pop in the same cycle does not make room, so a full FIFO drops the record regardless of
  // tready.
  assign written = push && count_q != Full;
  assign dropped = push && count_q == Full;
  assign pop = axis.tvalid && axis.tready;

  // POINTERS AND FILL
  // The read pointer is reset through read_ptr_d, so that the head also follows slot 0 during
  // reset.
  always_comb begin
    read_ptr_d = read_ptr_q;
    if (!rst_n) read_ptr_d = '0;
    else if (pop) read_ptr_d = read_ptr_q + 1'b1;
  end

  assign count_d = count_q + FillW'(written) - FillW'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      count_q     <= '0;
      valid_q     <= 1'b0;
    end else begin
      if (written) write_ptr_q <= write_ptr_q + 1'b1;
      count_q <= count_d;
      valid_q <= count_d != '0;
    end
  end

  // RECORD STORE
  // The RAM is read at the next read pointer, and a record written to that slot in the same
  // cycle is taken straight from the push.
  cb_ram_ff #(
      .Depth(RecFifoDepth),
      .Width(RecW)
  ) u_records (
      .clk    (clk),
      .wr_en  (written),
      .wr_addr(write_ptr_q),
      .wr_data(push_record),
      .rd_addr(read_ptr_d),
      .rd_data(next_stored)
  );

  always_ff @(posedge clk) begin
    read_ptr_q <= read_ptr_d;
    head_q     <= (written && write_ptr_q == read_ptr_d) ? push_record : next_stored;
  end

  // AXI4-STREAM
  // Reset gates TVALID directly, because the flag only clears at the first edge of the reset
  assign axis.tvalid = valid_q & rst_n;
  assign axis.tdata  = head_q;
  assign axis.tlast  = 1'b1;

endmodule
