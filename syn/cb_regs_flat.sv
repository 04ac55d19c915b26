// Registers with flat ports, for layout of the register unit on its own.
module cb_regs_flat
  import cb_pkg::*;
#(
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    parameter int CoreLanes = CoreLanesFull,
    localparam int NumCh = NumPorts * ChPerPort,
    localparam int NumTargets = NumPorts + NumCores
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    // CONFIGURATION
    output logic                      cfg_init_busy,
    output logic                      cfg_paused,
    output glob_cfg_t                 cfg_glob,
    output win_params_t [PqDepth-1:0] cfg_pq,
    output logic                      ws_pause,
    output logic                      ws_commit_pending,
    output logic                      ws_pq_full,
    output logic        [    PqW-1:0] ws_pq_idx,
    output fe_params_t                ws_fe,
    input  logic                      ws_accept,
    input  logic                      ws_refuse,
    input  logic                      rec_done,
    input  logic        [    PqW-1:0] rec_pq_idx,
    output logic        [  NumCh-1:0] cfg_stuck_clear,

    // TABLE ACCESS
    output logic                                    tbl_req,
    output logic                                    tbl_we,
    output tbl_sel_e                                tbl_sel,
    output logic     [   TblIdxW-1:0]               tbl_index,
    output logic     [  TblDataW-1:0]               tbl_wdata,
    input  logic     [NumTargets-1:0]               tbl_ack,
    input  logic     [NumTargets-1:0][TblDataW-1:0] tbl_rdata,

    // INGEST AND CONDITIONER STATUS
    input logic [NumPorts-1:0]                hit_accepted,
    input logic [NumPorts-1:0]                rej_parity,
    input logic [NumPorts-1:0]                rej_range,
    input logic [NumPorts-1:0]                rej_timestamp,
    input logic [NumPorts-1:0]                rej_duplicate,
    input logic [NumPorts-1:0]                rej_threshold,
    input logic [NumPorts-1:0]                masked,
    input logic [NumPorts-1:0]                stuck_event,
    input logic [NumPorts-1:0][ChPerPort-1:0] mask_state,
    input logic [NumPorts-1:0][ChPerPort-1:0] stuck_state,

    // BINNER STATUS
    input logic       win_opened,
    input logic       win_refused,
    input logic       release_miss,
    input logic       pool_stall,
    input logic       window_open,
    input logic [5:0] backlog,

    // SEQUENCER STATUS
    input logic             step_done,
    input logic [     15:0] step_cycles,
    input logic             shed_step,
    input logic [HitsW-1:0] binned_hits,
    input logic [HitsW-1:0] shed_hits,
    input logic [      7:0] spikes_dropped,
    input logic             seq_busy,

    // CORE STATUS
    input logic [NumCores-1:0][1:0] sec,
    input logic [NumCores-1:0][1:0] ded,
    input logic [NumCores-1:0] parity,
    input logic [NumCores-1:0] scrub_sec,
    input logic [NumCores-1:0] scrub_ded,

    // TRIGGER AND RECORD STATUS
    input logic rec_written,
    input logic rec_dropped,
    input logic trig_issued,
    input logic trig_late,
    input logic trig_dropped,
    input logic degraded
);
  cb_apb_if apb ();
  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_tbl_if #(.NumTargets(NumTargets)) tbl ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();

  // PORT MAPPING
  assign apb.psel            = psel;
  assign apb.penable         = penable;
  assign apb.pwrite          = pwrite;
  assign apb.paddr           = paddr;
  assign apb.pwdata          = pwdata;
  assign apb.pstrb           = pstrb;
  assign apb.pprot           = pprot;
  assign prdata              = apb.prdata;
  assign pready              = apb.pready;
  assign pslverr             = apb.pslverr;

  assign cfg_init_busy       = cfg.init_busy;
  assign cfg_paused          = cfg.paused;
  assign cfg_glob            = cfg.glob;
  assign cfg_pq              = cfg.pq;
  assign ws_pause            = cfg.ws_pause;
  assign ws_commit_pending   = cfg.ws_commit_pending;
  assign ws_pq_full          = cfg.ws_pq_full;
  assign ws_pq_idx           = cfg.ws_pq_idx;
  assign ws_fe               = cfg.ws_fe;
  assign cfg.ws_accept       = ws_accept;
  assign cfg.ws_refuse       = ws_refuse;
  assign cfg.rec_done        = rec_done;
  assign cfg.rec_pq_idx      = rec_pq_idx;
  assign cfg_stuck_clear     = cfg.stuck_clear;

  assign tbl_req             = tbl.req;
  assign tbl_we              = tbl.we;
  assign tbl_sel             = tbl.sel;
  assign tbl_index           = tbl.index;
  assign tbl_wdata           = tbl.wdata;
  assign tbl.ack             = tbl_ack;
  assign tbl.rdata           = tbl_rdata;

  assign stat.hit_accepted   = hit_accepted;
  assign stat.rej_parity     = rej_parity;
  assign stat.rej_range      = rej_range;
  assign stat.rej_timestamp  = rej_timestamp;
  assign stat.rej_duplicate  = rej_duplicate;
  assign stat.rej_threshold  = rej_threshold;
  assign stat.masked         = masked;
  assign stat.stuck_event    = stuck_event;
  assign stat.mask_state     = mask_state;
  assign stat.stuck_state    = stuck_state;
  assign stat.win_opened     = win_opened;
  assign stat.win_refused    = win_refused;
  assign stat.release_miss   = release_miss;
  assign stat.pool_stall     = pool_stall;
  assign stat.window_open    = window_open;
  assign stat.backlog        = backlog;
  assign stat.step_done      = step_done;
  assign stat.step_cycles    = step_cycles;
  assign stat.shed_step      = shed_step;
  assign stat.binned_hits    = binned_hits;
  assign stat.shed_hits      = shed_hits;
  assign stat.spikes_dropped = spikes_dropped;
  assign stat.seq_busy       = seq_busy;
  assign stat.sec            = sec;
  assign stat.ded            = ded;
  assign stat.parity         = parity;
  assign stat.scrub_sec      = scrub_sec;
  assign stat.scrub_ded      = scrub_ded;
  assign stat.rec_written    = rec_written;
  assign stat.rec_dropped    = rec_dropped;
  assign stat.trig_issued    = trig_issued;
  assign stat.trig_late      = trig_late;
  assign stat.trig_dropped   = trig_dropped;
  assign stat.degraded       = degraded;

  cb_regs #(
      .NumPorts  (NumPorts),
      .ChPerPort (ChPerPort),
      .NumCores  (NumCores),
      .CoreLanes (CoreLanes),
      .NumTargets(NumTargets)
  ) u_regs (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb),
      .cfg  (cfg),
      .tbl  (tbl),
      .stat (stat),
      .irq  (irq)
  );

endmodule
