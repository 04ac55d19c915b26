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

  logic [ PtrW-1:0] write_ptr_q;
  logic [ PtrW-1:0] read_ptr_q;
  logic [FillW-1:0] count_q;
  logic             pop;

  // A pop in the same cycle does not make room, so a full FIFO drops the record regardless of
  // tready.
  assign written = push && count_q != Full;
  assign dropped = push && count_q == Full;
  assign pop = axis.tvalid && axis.tready;

  cb_ram_ff #(
      .Depth(RecFifoDepth),
      .Width(RecW)
  ) u_records (
      .clk    (clk),
      .wr_en  (written),
      .wr_addr(write_ptr_q),
      .wr_data(push_record),
      .rd_addr(read_ptr_q),
      .rd_data(axis.tdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (written) write_ptr_q <= write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= read_ptr_q + 1'b1;
      count_q <= count_q + FillW'(written) - FillW'(pop);
    end
  end

  // AXI4-STREAM
  // Reset gates TVALID directly, because the count only clears at the first edge of the reset
  assign axis.tvalid = (count_q != '0) & rst_n;
  assign axis.tlast  = 1'b1;

endmodule
