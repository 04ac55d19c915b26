// Flip-flop RAM wrapper for small tables: one synchronous write port, one combinational read port.
module cb_ram_ff #(
    parameter  int Depth = 16,
    parameter  int Width = 32,
    localparam int AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

  // Packed on purpose, so synthesis builds flip-flops and never infers a memory that the flow
  // would refuse above 4096 bits. Contents are not reset.
  logic [Depth-1:0][Width-1:0] mem;

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  assign rd_data = mem[rd_addr];

endmodule
