// Membrane decay after the fire compare, one multiplier shared by each group of lanes.
module cb_decay_unit
  import cb_pkg::*;
#(
    parameter int CoreLanes = CoreLanesFull,
    parameter int Passes = 4
) (
    input logic clk,
    input logic rst_n,

    // JOB, taken in the cycle after the compare
    input logic                               start,
    input layer_e                             layer,
    input logic                               if_mode,
    input logic                               last,     // store zero
    input logic   [CoreLanes-1:0][  MemW-1:0] value,    // membrane after reset
    input logic   [CoreLanes-1:0][DecayW-1:0] beta,

    // RESULT, every lane registered
    output logic                             done,
    output layer_e                           done_layer,
    output logic   [CoreLanes-1:0][MemW-1:0] result
);

  localparam int Mults = CoreLanes / Passes;
  localparam int PassW = $clog2(Passes);
  localparam int ProdW = MemW + DecayW;
  localparam logic [PassW-1:0] LastPass = PassW'(Passes - 1);

  // ==========================================================================
  // JOB
  // ==========================================================================
  logic [CoreLanes-1:0][MemW-1:0] value_q;
  logic [CoreLanes-1:0][DecayW-1:0] beta_q;
  layer_e layer_q;
  logic if_mode_q;
  logic last_q;
  logic active_q;
  logic [PassW-1:0] pass_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      pass_q   <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      pass_q   <= '0;
    end else if (active_q) begin
      active_q <= pass_q != LastPass;
      pass_q   <= pass_q + 1'b1;
    end
  end

  // The lanes of the coming pass are always at the bottom of the job registers, so the
  // multipliers see flip-flops and no pass select.
  always_ff @(posedge clk) begin
    if (start) begin
      value_q   <= value;
      beta_q    <= beta;
      layer_q   <= layer;
      if_mode_q <= if_mode;
      last_q    <= last;
    end else if (active_q) begin
      value_q <= value_q >> (Mults * MemW);
      beta_q  <= beta_q >> (Mults * DecayW);
    end
  end

  // ==========================================================================
  // STAGE 1, PRODUCT
  // ==========================================================================
  // IF mode passes the value through the same rounding as v * 256, which is exact.
  logic [Mults-1:0][ProdW-1:0] prod_q;
  logic s1_valid_q;
  logic [PassW-1:0] s1_pass_q;
  layer_e s1_layer_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < Mults; k++) begin
      logic signed [ProdW-1:0] product;
      product = $signed(value_q[k]) * $signed({1'b0, beta_q[k]});
      if (last_q) prod_q[k] <= '0;
      else if (if_mode_q) prod_q[k] <= {value_q[k], DecayW'(0)};
      else prod_q[k] <= product;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_pass_q  <= '0;
      s1_layer_q <= LayerL1;
    end else begin
      s1_valid_q <= active_q;
      s1_pass_q  <= pass_q;
      s1_layer_q <= layer_q;
    end
  end

  // ==========================================================================
  // STAGE 2, CONVERGENT ROUNDING
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      for (int k = 0; k < Mults; k++) begin
        logic signed [ProdW-1:0] product;
        logic round_up;
        product  = prod_q[k];
        round_up = product[DecayW-1] & ((|product[DecayW-2:0]) | product[DecayW]);
        result[s1_pass_q*Mults+k] <= product[ProdW-1:DecayW] + MemW'(round_up);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done       <= 1'b0;
      done_layer <= LayerL1;
    end else begin
      done       <= s1_valid_q & (s1_pass_q == LastPass);
      done_layer <= s1_layer_q;
    end
  end

endmodule
