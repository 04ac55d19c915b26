// Weight row from a synapse memory to its neuron core, two cycles after the event, with the
// bits its SECDED decoder corrects.
interface cb_wgt_if #(
    parameter int CoreLanes = cb_pkg::CoreLanesFull
);
  import cb_pkg::*;

  logic                           valid;
  logic                           spike;  // spike event, adders only
  logic                           carry;  // adds into the recurrent carry
  logic [     ValW-1:0]           value;  // layer 1 input value
  logic [CoreLanes-1:0][WgtW-1:0] weight;  // as read, before correction
  logic [CoreLanes-1:0][WgtW-1:0] flip;  // bits to invert, at most one per half row
  logic [CoreLanes-1:0]           drop;  // half row with a double error contributes zero

  modport mem(
      output valid,
      output spike,
      output carry,
      output value,
      output weight,
      output flip,
      output drop
  );
  modport core(
      input valid,
      input spike,
      input carry,
      input value,
      input weight,
      input flip,
      input drop
  );
endinterface
