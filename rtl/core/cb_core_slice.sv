// One core: synapse memory and the neuron core behind it.
module cb_core_slice
  import cb_pkg::*;
#(
    parameter int Core = 0,
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    parameter int CoreLanes = CoreLanesFull,
    parameter int NumTargets = NumPortsFull + NumCoresFull
) (
    input logic           clk,
    input logic           rst_n,
    cb_cfg_if.unit        cfg,
    cb_tbl_if.target      tbl,
    cb_evbus_if.core      bus,
    cb_readout_if.core    ro,
    cb_stat_if.core       stat
);
  localparam int Target = NumPorts + Core;
  localparam int RoCore = NumCores / 2;

  // STUB
  assign tbl.ack[Target] = 1'b0;
  assign tbl.rdata[Target] = '0;
  assign bus.spk_bits[Core] = '0;
  if (Core == RoCore) begin : g_ro
    assign ro.ro_valid = 1'b0;
    assign ro.ro_v = '0;
    assign ro.ro_spike = '0;
  end
  assign stat.sec[Core] = 1'b0;
  assign stat.ded[Core] = 1'b0;
  assign stat.parity[Core] = 1'b0;
  assign stat.scrub_sec[Core] = 1'b0;
  assign stat.scrub_ded[Core] = 1'b0;
endmodule
