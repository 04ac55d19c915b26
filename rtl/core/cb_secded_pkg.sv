// Extended Hamming (72,64) code tables shared by the SECDED encoder and decoder.
package cb_secded_pkg;

  localparam int DataW = 64;
  localparam int CheckW = 8;
  localparam int PosW = 7;  // Hamming positions 1 to 71
  localparam int RowDataW = 2 * DataW;  // both halves of a synapse row

  // Data bit i takes the i-th position, counting up from 3, that is not a power of two.
  function automatic logic [DataW-1:0][PosW-1:0] data_positions();
    logic [DataW-1:0][PosW-1:0] positions;
    int                         count;
    positions = '0;
    count = 0;
    for (int p = 3; p < 2 ** PosW; p++) begin
      if ((p & (p - 1)) != 0 && count < DataW) begin
        positions[count] = PosW'(p);
        count++;
      end
    end
    return positions;
  endfunction

  localparam logic [DataW-1:0][PosW-1:0] DataPos = data_positions();

  // Check bit j covers the data bits whose position has bit j set.
  function automatic logic [PosW-1:0][DataW-1:0] cover_masks();
    logic [PosW-1:0][DataW-1:0] masks;
    for (int j = 0; j < PosW; j++) begin
      for (int i = 0; i < DataW; i++) masks[j][i] = DataPos[i][j];
    end
    return masks;
  endfunction

  localparam logic [PosW-1:0][DataW-1:0] CoverMask = cover_masks();

  // Highest Hamming position in use
  localparam logic [PosW-1:0] LastPos = PosW'(DataW + PosW);

endpackage
