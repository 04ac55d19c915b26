// Indirect table access from the registers. The request is held until a target acknowledges
// it; each target drives only its own slot of ack and rdata.
interface cb_tbl_if #(
    parameter int NumTargets = 1
);
  import cb_pkg::*;

  logic                                    req;
  logic                                    we;
  tbl_sel_e                                sel;
  logic     [   TblIdxW-1:0]               index;
  logic     [  TblDataW-1:0]               wdata;

  logic     [NumTargets-1:0]               ack;
  logic     [NumTargets-1:0][TblDataW-1:0] rdata;

  modport host(
      output req,
      output we,
      output sel,
      output index,
      output wdata,
      input ack,
      input rdata
  );
  modport target(
      input req,
      input we,
      input sel,
      input index,
      input wdata,
      output ack,
      output rdata
  );
endinterface
