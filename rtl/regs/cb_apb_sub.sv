// APB4 subordinate handshake with a registered decode and a registered response.
module cb_apb_sub (
    input  logic                clk,
    input  logic                rst_n,
           cb_apb_if.sub        apb,
    output logic                decode,      // address phase seen, decode result due this cycle
    input  logic                dec_error,
    input  logic                dec_wait,    // table command, answer when wait_done
    input  logic         [31:0] read_data,   // from the select registered at decode
    input  logic                wait_done,
    input  logic                wait_error,
    output logic                write_en,    // write completes without error
    output logic                waiting
);

  typedef enum logic [1:0] {
    ApbIdle,
    ApbRead,
    ApbAccess,
    ApbWait
  } apb_state_e;

  apb_state_e        state_q;
  logic              ready_q;
  logic              error_q;
  logic       [31:0] rdata_q;
  logic              complete;

  // Decode happens in the setup cycle. An access phase whose setup cycle fell into reset is
  // decoded late and answered one cycle later.
  assign decode   = state_q == ApbIdle && apb.psel;
  assign complete = ready_q & apb.psel & apb.penable;

  // A read spends one wait state in the read multiplexer, which works from the select that the
  // registers took at decode. Writes answer in the first access cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ApbIdle;
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      case (state_q)
        ApbIdle: begin
          if (decode) begin
            error_q <= dec_error;
            if (!apb.pwrite) begin
              state_q <= ApbRead;
            end else if (dec_wait) begin
              state_q <= ApbWait;
            end else begin
              state_q <= ApbAccess;
              ready_q <= 1'b1;
            end
          end
        end
        ApbRead: begin
          state_q <= ApbAccess;
          ready_q <= 1'b1;
          rdata_q <= error_q ? '0 : read_data;
        end
        ApbAccess: begin
          if (complete || !apb.psel) begin
            state_q <= ApbIdle;
            ready_q <= 1'b0;
            error_q <= 1'b0;
          end
        end
        ApbWait: begin
          if (wait_done) begin
            state_q <= ApbAccess;
            ready_q <= 1'b1;
            error_q <= wait_error;
            rdata_q <= '0;
          end
        end
        default: state_q <= ApbIdle;
      endcase
    end
  end

  // Reset gates PREADY directly, so no transfer completes at an edge that samples reset
  assign apb.pready = ready_q & rst_n;
  assign apb.pslverr = error_q & ready_q & rst_n;
  assign apb.prdata = rdata_q;

  assign write_en = complete & rst_n & apb.pwrite & ~error_q;
  assign waiting = state_q == ApbWait;

endmodule
