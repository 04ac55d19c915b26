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

  localparam int LaneW = $clog2(CoreLanes);
  localparam int NeuronW = 8;
  localparam bit HostsL2 = Core < RoCore;
  localparam bit HostsRo = Core == RoCore;
  localparam int CoreIdxLsb = SynAw;

  if (Target >= NumTargets) begin : g_bad_target
    $error("table target slot out of range");
  end

  // ==========================================================================
  // TABLE DECODE
  // ==========================================================================
  // One acknowledge per request: a request still high after its acknowledge is ignored.
  logic                  served_q;
  logic                  wgt_req;
  logic                  wgt_ack;
  logic   [TblDataW-1:0] wgt_rdata;
  logic                  nrn_req;
  logic                  nrn_ack;
  logic   [    ThrW-1:0] nrn_rd_thr;
  logic   [  DecayW-1:0] nrn_rd_decay;
  logic   [TblDataW-1:0] nrn_rdata;
  layer_e                nrn_layer;
  logic   [ NeuronW-1:0] nrn_neuron;
  logic                  nrn_hosted;

  assign nrn_layer  = layer_e'(tbl.index[NeuronW+:2]);
  assign nrn_neuron = tbl.index[NeuronW-1:0];

  always_comb begin
    unique case (nrn_layer)
      LayerL1: nrn_hosted = nrn_neuron[NeuronW-1:LaneW] == (NeuronW - LaneW)'(Core);
      LayerL2: nrn_hosted = HostsL2 && nrn_neuron[NeuronW-1:LaneW] == (NeuronW - LaneW)'(Core);
      LayerRo: nrn_hosted = HostsRo && nrn_neuron[NeuronW-1:LaneW] == '0;
      default: nrn_hosted = 1'b0;
    endcase
    if (tbl.index[TblIdxW-1:NeuronW+2] != '0) nrn_hosted = 1'b0;
  end

  assign wgt_req = tbl.req & ~served_q & (tbl.sel == TblWeight) &
      (tbl.index[TblIdxW-1:CoreIdxLsb] == (TblIdxW - CoreIdxLsb)'(Core));
  assign nrn_req = tbl.req & ~served_q & (tbl.sel == TblNeuron) & nrn_hosted;

  always_ff @(posedge clk) begin
    if (!rst_n) served_q <= 1'b0;
    else if (!tbl.req) served_q <= 1'b0;
    else if (tbl.ack[Target]) served_q <= 1'b1;
  end

  always_comb begin
    nrn_rdata = '0;
    nrn_rdata[NrnThrLsb+:ThrW] = nrn_rd_thr;
    nrn_rdata[NrnDecayLsb+:DecayW] = nrn_rd_decay;
  end

  assign tbl.ack[Target]   = wgt_ack | nrn_ack;
  assign tbl.rdata[Target] = wgt_ack ? wgt_rdata : nrn_rdata;

  // ==========================================================================
  // SYNAPSE MEMORY
  // ==========================================================================
  cb_wgt_if #(.CoreLanes(CoreLanes)) wgt ();

  cb_synapse_mem #(
      .Core     (Core),
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) u_syn (
      .clk      (clk),
      .rst_n    (rst_n),
      .scrub_en (cfg.glob.scrub_en),
      .ev_valid (bus.ev_valid),
      .ev_phase (bus.ev_phase),
      .ev_src   (bus.ev_src),
      .ev_value (bus.ev_value),
      .ev_carry (bus.ev_carry),
      .tbl_req  (wgt_req),
      .tbl_we   (tbl.we),
      .tbl_row  (tbl.index[SynAw-1:0]),
      .tbl_wdata(tbl.wdata),
      .tbl_ack  (wgt_ack),
      .tbl_rdata(wgt_rdata),
      .wgt      (wgt),
      .sec      (stat.sec[Core]),
      .ded      (stat.ded[Core]),
      .scrub_sec(stat.scrub_sec[Core]),
      .scrub_ded(stat.scrub_ded[Core])
  );

  // ==========================================================================
  // NEURON CORE
  // ==========================================================================
  // Left open in every core but the readout core.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           ro_valid;
  logic [CoreLanes-1:0][MemW-1:0] ro_v;
  logic [CoreLanes-1:0]           ro_spike;
  /* verilator lint_on UNUSEDSIGNAL */

  cb_neuron_core #(
      .Core     (Core),
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) u_neuron (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .bus         (bus),
      .wgt         (wgt),
      .nrn_req     (nrn_req),
      .nrn_we      (tbl.we),
      .nrn_slot    (nrn_layer != LayerL1),
      .nrn_lane    (nrn_neuron[LaneW-1:0]),
      .nrn_thr     (tbl.wdata[NrnThrLsb+:ThrW]),
      .nrn_decay   (tbl.wdata[NrnDecayLsb+:DecayW]),
      .nrn_ack     (nrn_ack),
      .nrn_rd_thr  (nrn_rd_thr),
      .nrn_rd_decay(nrn_rd_decay),
      .ro_valid    (ro_valid),
      .ro_v        (ro_v),
      .ro_spike    (ro_spike),
      .parity_error(stat.parity[Core])
  );

  if (Core == RoCore) begin : g_ro
    assign ro.ro_valid = ro_valid;
    assign ro.ro_v = ro_v;
    assign ro.ro_spike = ro_spike;
  end

endmodule
