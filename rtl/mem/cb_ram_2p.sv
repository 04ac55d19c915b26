// Two-port RAM wrapper (one write port, one read port): IHP SG13G2 macro for the listed
// shapes, behavioral model otherwise. The macro has no conflict handling, so a read of the
// row being written in the same cycle returns an undefined value; callers must avoid it.
// With OutReg set, the read data passes a flop and arrives two cycles after rd_en.
module cb_ram_2p #(
    parameter  int Depth  = 1024,
    parameter  int Width  = 32,
    parameter  bit OutReg = 1'b0,
    localparam int AddrW  = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

  logic [Width-1:0] array_data;

`ifdef CB_IHP_MACROS
  // MACRO MAPPING
  if (Depth == 1024 && Width == 32) begin : g_1024x32
    // Port A writes, port B reads; both DLY inputs must be tied high.
    RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (wr_en),
        .A_WEN      (wr_en),
        .A_REN      (1'b0),
        .A_ADDR     (wr_addr),
        .A_DIN      (wr_data),
        .A_DLY      (1'b1),
        .A_DOUT     (),
        .A_BM       ({Width{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk),
        .B_MEN      (rd_en),
        .B_WEN      (1'b0),
        .B_REN      (rd_en),
        .B_ADDR     (rd_addr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (array_data),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if (Depth == 64 && Width == 22) begin : g_64x22
    RM_IHPSG13_2P_64x22_c2 u_macro (
        .A_CLK (clk),
        .A_MEN (wr_en),
        .A_WEN (wr_en),
        .A_REN (1'b0),
        .A_ADDR(wr_addr),
        .A_DIN (wr_data),
        .A_DLY (1'b1),
        .A_DOUT(),
        .B_CLK (clk),
        .B_MEN (rd_en),
        .B_WEN (1'b0),
        .B_REN (rd_en),
        .B_ADDR(rd_addr),
        .B_DIN ('0),
        .B_DLY (1'b1),
        .B_DOUT(array_data)
    );
  end else if (Depth == 64 && Width == 32) begin : g_64x32
    RM_IHPSG13_2P_64x32_c2 u_macro (
        .A_CLK (clk),
        .A_MEN (wr_en),
        .A_WEN (wr_en),
        .A_REN (1'b0),
        .A_ADDR(wr_addr),
        .A_DIN (wr_data),
        .A_DLY (1'b1),
        .A_DOUT(),
        .B_CLK (clk),
        .B_MEN (rd_en),
        .B_WEN (1'b0),
        .B_REN (rd_en),
        .B_ADDR(rd_addr),
        .B_DIN ('0),
        .B_DLY (1'b1),
        .B_DOUT(array_data)
    );
  end else begin : g_behav
    // BEHAVIORAL MODEL
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
      if (rd_en) array_data <= mem[rd_addr];
    end
  end
`else
  // BEHAVIORAL MODEL
  if (1) begin : g_behav
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
      if (rd_en) array_data <= mem[rd_addr];
    end
  end
`endif

  // OUTPUT REGISTER
  // The flop takes every cycle, because the data is qualified by the caller's own read tracking.
  if (OutReg) begin : g_out_reg
    always_ff @(posedge clk) begin
      rd_data <= array_data;
    end
  end else begin : g_out_direct
    assign rd_data = array_data;
  end

endmodule
