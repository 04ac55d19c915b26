// Noise conditioner of one port with flat ports.
module cb_noise_conditioner_flat
  import cb_pkg::*;
#(
    parameter int Port = 0,
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    localparam int NumCh = NumPorts * ChPerPort,
    localparam int NumTargets = NumPorts + NumCores,
    localparam int ChLocalW = $clog2(ChPerPort)
) (
    input logic clk,
    input logic rst_n,

    // CHECKED HITS
    input  logic                ing_valid,
    output logic                ing_ready,
    input  logic [    GsnW-1:0] ing_gsn,
    input  logic [ChLocalW-1:0] ing_channel,
    input  logic [    AmpW-1:0] ing_amp,
    input  logic [    GsnW-1:0] ing_open_gsn,
    output logic [    GsnW-1:0] ing_take_gsn,

    // CONFIGURATION
    input logic                      cfg_init_busy,
    input glob_cfg_t                 cfg_glob,
    input logic      [ChPerPort-1:0] cfg_stuck_clear,

    // TABLE ACCESS
    input  logic                    tbl_req,
    input  logic                    tbl_we,
    input  tbl_sel_e                tbl_sel,
    input  logic     [ TblIdxW-1:0] tbl_index,
    input  logic     [TblDataW-1:0] tbl_wdata,
    output logic                    tbl_ack,
    output logic     [TblDataW-1:0] tbl_rdata,

    // STATUS
    output logic                 rej_threshold,
    output logic                 masked,
    output logic                 stuck_event,
    output logic [ChPerPort-1:0] mask_state,
    output logic [ChPerPort-1:0] stuck_state,

    // SAMPLES
    output logic    smp_valid,
    input  logic    smp_ready,
    output sample_t smp_data
);
  cb_ingest_if #(.ChPerPort(ChPerPort)) ing ();
  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_tbl_if #(.NumTargets(NumTargets)) tbl ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();
  cb_sample_if smp ();

  // PORT MAPPING
  assign ing.valid       = ing_valid;
  assign ing_ready       = ing.ready;
  assign ing.gsn         = ing_gsn;
  assign ing.channel     = ing_channel;
  assign ing.amp         = ing_amp;
  assign ing.open_gsn    = ing_open_gsn;
  assign ing_take_gsn    = ing.take_gsn;

  assign cfg.init_busy   = cfg_init_busy;
  assign cfg.paused      = 1'b0;
  assign cfg.glob        = cfg_glob;
  assign cfg.pq          = '0;
  assign cfg.stuck_clear = NumCh'(cfg_stuck_clear) << (Port * ChPerPort);

  assign tbl.req         = tbl_req;
  assign tbl.we          = tbl_we;
  assign tbl.sel         = tbl_sel;
  assign tbl.index       = tbl_index;
  assign tbl.wdata       = tbl_wdata;
  assign tbl_ack         = tbl.ack[Port];
  assign tbl_rdata       = tbl.rdata[Port];

  assign rej_threshold   = stat.rej_threshold[Port];
  assign masked          = stat.masked[Port];
  assign stuck_event     = stat.stuck_event[Port];
  assign mask_state      = stat.mask_state[Port];
  assign stuck_state     = stat.stuck_state[Port];

  assign smp_valid       = smp.valid;
  assign smp_data        = smp.data;
  assign smp.ready       = smp_ready;

  cb_noise_conditioner #(
      .Port     (Port),
      .ChPerPort(ChPerPort)
  ) u_conditioner (
      .clk  (clk),
      .rst_n(rst_n),
      .ing  (ing),
      .cfg  (cfg),
      .tbl  (tbl),
      .stat (stat),
      .smp  (smp)
  );

endmodule
