// Core slice with flat ports, for layout of one slice on its own.
module cb_core_slice_flat
  import cb_pkg::*;
#(
    parameter int Core = 0,
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    parameter int CoreLanes = CoreLanesFull,
    localparam int NumCh = NumPorts * ChPerPort,
    localparam int NumTargets = NumPorts + NumCores
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input logic                      cfg_init_busy,
    input logic                      cfg_paused,
    input glob_cfg_t                 cfg_glob,
    input win_params_t [PqDepth-1:0] cfg_pq,

    // TABLE ACCESS
    input  logic                    tbl_req,
    input  logic                    tbl_we,
    input  tbl_sel_e                tbl_sel,
    input  logic     [ TblIdxW-1:0] tbl_index,
    input  logic     [TblDataW-1:0] tbl_wdata,
    output logic                    tbl_ack,
    output logic     [TblDataW-1:0] tbl_rdata,

    // EVENT BUS
    input  logic                   ev_valid,
    input  phase_e                 ev_phase,
    input  logic   [          7:0] ev_src,
    input  logic   [     ValW-1:0] ev_value,
    input  logic                   ev_carry,
    input  logic                   fire_valid,
    input  phase_e                 fire_phase,
    input  logic                   fire_last,
    input  logic   [      PqW-1:0] fire_pq,
    output logic   [CoreLanes-1:0] spk_bits,

    // STATUS
    output logic [1:0] sec,
    output logic [1:0] ded,
    output logic parity,
    output logic scrub_sec,
    output logic scrub_ded
);
  localparam int Target = NumPorts + Core;

  if (Core == NumCores / 2) begin : g_bad_core
    $error("cb_core_slice_flat: the readout core has outputs this wrapper does not carry");
  end

  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_tbl_if #(.NumTargets(NumTargets)) tbl ();
  cb_evbus_if #(
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) bus ();
  cb_readout_if #(.CoreLanes(CoreLanes)) ro ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();

  // PORT MAPPING
  assign cfg.init_busy   = cfg_init_busy;
  assign cfg.paused      = cfg_paused;
  assign cfg.glob        = cfg_glob;
  assign cfg.pq          = cfg_pq;
  assign cfg.stuck_clear = '0;

  assign tbl.req         = tbl_req;
  assign tbl.we          = tbl_we;
  assign tbl.sel         = tbl_sel;
  assign tbl.index       = tbl_index;
  assign tbl.wdata       = tbl_wdata;
  assign tbl_ack         = tbl.ack[Target];
  assign tbl_rdata       = tbl.rdata[Target];

  assign bus.ev_valid    = ev_valid;
  assign bus.ev_phase    = ev_phase;
  assign bus.ev_src      = ev_src;
  assign bus.ev_value    = ev_value;
  assign bus.ev_carry    = ev_carry;
  assign bus.fire_valid  = fire_valid;
  assign bus.fire_phase  = fire_phase;
  assign bus.fire_last   = fire_last;
  assign bus.fire_pq     = fire_pq;
  assign spk_bits        = bus.spk_bits[Core];

  assign sec             = stat.sec[Core];
  assign ded             = stat.ded[Core];
  assign parity          = stat.parity[Core];
  assign scrub_sec       = stat.scrub_sec[Core];
  assign scrub_ded       = stat.scrub_ded[Core];

  cb_core_slice #(
      .Core      (Core),
      .NumPorts  (NumPorts),
      .ChPerPort (ChPerPort),
      .NumCores  (NumCores),
      .CoreLanes (CoreLanes),
      .NumTargets(NumTargets)
  ) u_core (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .tbl  (tbl),
      .bus  (bus),
      .ro   (ro),
      .stat (stat)
  );

endmodule
