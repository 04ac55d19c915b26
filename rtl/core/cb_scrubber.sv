// Background walk over the synapse rows that corrects single-bit errors by write-back.
module cb_scrubber
  import cb_secded_pkg::*;
#(
    parameter int Rows  = 448,
    parameter int AddrW = 9
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // MACRO ACCESS
    output logic                rd_req,
    output logic                wr_req,
    output logic [   AddrW-1:0] row,
    output logic [RowDataW-1:0] wdata,   // corrected data of both halves
    input  logic                grant,

    // DECODED READ, two cycles after the granted read
    input logic [RowDataW-1:0] decoded_data,
    input logic                decoded_single,
    input logic                decoded_double,

    // TABLE WRITES
    input logic             load_valid,
    input logic [AddrW-1:0] load_row,

    output logic busy,       // a row is between its read and its write-back
    output logic scrub_sec,
    output logic scrub_ded
);

  typedef enum logic [2:0] {
    ScrubIdle,
    ScrubRead,
    ScrubWait,
    ScrubCheck,
    ScrubWrite
  } scrub_state_e;

  localparam logic [AddrW-1:0] LastRow = AddrW'(Rows - 1);

  scrub_state_e state_q;
  scrub_state_e state_d;
  logic [AddrW-1:0] row_q;
  logic cancel_q;
  logic [RowDataW-1:0] data_q;
  logic advance;
  logic cancel_now;

  assign rd_req = state_q == ScrubRead;
  assign wr_req = state_q == ScrubWrite;
  assign row = row_q;
  assign wdata = data_q;
  assign busy = state_q inside {ScrubWait, ScrubCheck, ScrubWrite};

  // A table write to the row in flight makes its read data stale, so the write-back and the
  // row's event are dropped.
  assign cancel_now = busy & load_valid & (load_row == row_q);

  // ==========================================================================
  // WALK
  // ==========================================================================
  always_comb begin
    state_d = state_q;
    advance = 1'b0;
    unique case (state_q)
      ScrubIdle: if (enable) state_d = ScrubRead;
      ScrubRead: if (grant) state_d = ScrubWait;
      ScrubWait: state_d = ScrubCheck;
      ScrubCheck: begin
        if (decoded_single && !decoded_double && !cancel_q && !cancel_now) begin
          state_d = ScrubWrite;
        end else begin
          advance = 1'b1;
          state_d = enable ? ScrubRead : ScrubIdle;
        end
      end
      ScrubWrite: begin
        if (cancel_q || cancel_now || grant) begin
          advance = 1'b1;
          state_d = enable ? ScrubRead : ScrubIdle;
        end
      end
      default:   state_d = ScrubIdle;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= ScrubIdle;
      row_q     <= '0;
      cancel_q  <= 1'b0;
      scrub_sec <= 1'b0;
      scrub_ded <= 1'b0;
    end else begin
      state_q   <= state_d;
      scrub_sec <= wr_req & grant & ~cancel_q & ~cancel_now;
      scrub_ded <= (state_q == ScrubCheck) & decoded_double & ~cancel_q & ~cancel_now;
      if (advance) row_q <= (row_q == LastRow) ? '0 : row_q + 1'b1;
      if (state_q == ScrubRead) cancel_q <= 1'b0;
      else if (cancel_now) cancel_q <= 1'b1;
    end
  end

  // Corrected row held for the write-back
  always_ff @(posedge clk) begin
    if (state_q == ScrubCheck) data_q <= decoded_data;
  end

endmodule
