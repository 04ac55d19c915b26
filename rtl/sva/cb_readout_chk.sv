// Assertions on the parameter set the readout decides with.
module cb_readout_chk
  import cb_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           ro_valid,
    input logic [PqW-1:0] pq_idx
);

  // ==========================================================================
  // PARAMETER SET
  // ==========================================================================
  // The readout takes the set's fields in the cycle before the decision cycle, while the row
  // registers take the index in the decision cycle. The index must therefore hold across the
  // two, which also puts the record's index on the set that was decided with.
  a_ro_set_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ro_valid |-> $stable(pq_idx));

endmodule

bind cb_readout cb_readout_chk u_readout_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .ro_valid(ro.ro_valid),
    .pq_idx  (ro.pq_idx)
);
