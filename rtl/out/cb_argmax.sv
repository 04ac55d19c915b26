// Largest of a set of signed values, ties to the lowest index, one cycle after the values.
module cb_argmax #(
    parameter int NumValues = 16,
    parameter int Width = 16,
    localparam int IndexW = (NumValues > 1) ? $clog2(NumValues) : 1
) (
    input  logic                            clk,
    input  logic                            load,
    input  logic [NumValues-1:0][Width-1:0] values,
    output logic [NumValues-1:0]            winner,  // one-hot
    output logic [   IndexW-1:0]            index
);

  // PAIRWISE COMPARE
  // Every pair is compared in parallel instead of in a tree, and the compare bits are registered,
  // so the values' own cycle holds only one comparator and the AND and encode follow a register.
  logic [NumValues-1:0][NumValues-1:0] not_below;  // [i][j], i < j: value i >= value j
  logic [NumValues-1:0][NumValues-1:0] not_below_q;

  always_comb begin
    not_below = '0;
    for (int i = 0; i < NumValues; i++) begin
      for (int j = i + 1; j < NumValues; j++) begin
        not_below[i][j] = $signed(values[i]) >= $signed(values[j]);
      end
    end
  end

  // Read only in the cycle after a load, so the compare bits need no reset
  always_ff @(posedge clk) begin
    if (load) not_below_q <= not_below;
  end

  // WINNER
  always_comb begin
    for (int i = 0; i < NumValues; i++) begin
      winner[i] = 1'b1;
      for (int j = 0; j < NumValues; j++) begin
        if (j > i) winner[i] = winner[i] & not_below_q[i][j];
        if (j < i) winner[i] = winner[i] & !not_below_q[j][i];
      end
    end
  end

  always_comb begin
    index = '0;
    for (int i = 0; i < NumValues; i++) begin
      if (winner[i]) index = index | IndexW'(i);
    end
  end

endmodule
