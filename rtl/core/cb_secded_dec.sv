// SECDED (72,64) syndrome decoder and single-bit corrector.
module cb_secded_dec
  import cb_secded_pkg::*;
(
    input  logic [ DataW-1:0] data,
    input  logic [CheckW-1:0] check,
    output logic [ DataW-1:0] corrected,
    output logic              single,     // one bit in error, data corrected
    output logic              double      // uncorrectable
);

  logic [PosW-1:0] syndrome;
  logic            overall;
  logic            in_range;

  always_comb begin
    for (int j = 0; j < PosW; j++) syndrome[j] = check[j] ^ ^(data & CoverMask[j]);
  end

  assign overall  = ^data ^ ^check;
  assign in_range = syndrome <= LastPos;

  // A zero syndrome with odd parity is an error in the overall parity bit itself.
  assign single   = overall & in_range;
  assign double   = overall ? ~in_range : (syndrome != '0);

  always_comb begin
    for (int i = 0; i < DataW; i++) corrected[i] = data[i] ^ (overall & (syndrome == DataPos[i]));
  end

endmodule
