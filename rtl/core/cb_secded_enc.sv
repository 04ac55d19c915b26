// SECDED (72,64) check bit generator.
module cb_secded_enc
  import cb_secded_pkg::*;
(
    input  logic [ DataW-1:0] data,
    output logic [CheckW-1:0] check
);

  logic [PosW-1:0] hamming;

  always_comb begin
    for (int j = 0; j < PosW; j++) hamming[j] = ^(data & CoverMask[j]);
  end

  // Overall parity over data and Hamming bits
  assign check = {^data ^ ^hamming, hamming};

endmodule
