// Checked hits of one port from ingest to the noise conditioner, with the port's open step.
interface cb_ingest_if #(
    parameter int ChPerPort = cb_pkg::ChPerPortFull
);
  import cb_pkg::*;

  localparam int ChLocalW = $clog2(ChPerPort);

  logic                valid;
  logic                ready;
  logic [    GsnW-1:0] gsn;  // step of the hit, never later than open_gsn
  logic [ChLocalW-1:0] channel;  // channel within the port
  logic [    AmpW-1:0] amp;

  // Steps before open_gsn are sealed on the port once every hit ahead of them has been taken.
  logic [    GsnW-1:0] open_gsn;

  // A hit moves when valid and ready are high and its step is take_gsn, the conditioner's first
  // step not yet sealed. Both sides compare the step themselves.
  logic [    GsnW-1:0] take_gsn;

  modport src(
      output valid, output gsn, output channel, output amp, output open_gsn,
      input ready, input take_gsn
  );
  modport dst(
      input valid, input gsn, input channel, input amp, input open_gsn,
      output ready, output take_gsn
  );
  modport mon(
      input valid, input gsn, input channel, input amp, input open_gsn, input ready,
      input take_gsn
  );
endinterface
