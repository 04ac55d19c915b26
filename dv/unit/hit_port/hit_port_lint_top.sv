// Flat-port shell of one hit port for lint and elaboration runs.
module hit_port_lint_top
  import cb_pkg::*;
#(
    parameter int Port = 1,
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    localparam int NumCh = NumPorts * ChPerPort,
    localparam int NumTargets = NumPorts + NumCores,
    localparam int NumTags = 1 << TagW
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      hit_valid,
    output logic                                      hit_ready,
    input  hit_word_t                                 hit_data,
    input  logic        [   TimeW-1:0]                now,
    input  logic                                      rt_valid,
    input  logic        [    GsnW-1:0]                rt_gsn,
    input  logic        [    GsnW-1:0]                seal_ptr,
    input  logic        [ NumTags-1:0]                win_valid,
    input  logic        [ NumTags-1:0][     GsnW-1:0] win_base_gsn,
    input  logic        [ NumTags-1:0][    StepW-1:0] win_last_step,
    input  logic                                      init_busy,
    input  logic                                      paused,
    input  glob_cfg_t                                 glob,
    input  win_params_t [ PqDepth-1:0]                pq,
    input  logic        [   NumCh-1:0]                stuck_clear,
    input  logic                                      tbl_req,
    input  logic                                      tbl_we,
    input  tbl_sel_e                                  tbl_sel,
    input  logic        [ TblIdxW-1:0]                tbl_index,
    input  logic        [TblDataW-1:0]                tbl_wdata,
    output logic                                      tbl_ack,
    output logic        [TblDataW-1:0]                tbl_rdata,
    output logic        [NumPorts-1:0]                hit_accepted,
    output logic        [NumPorts-1:0]                rej_parity,
    output logic        [NumPorts-1:0]                rej_range,
    output logic        [NumPorts-1:0]                rej_timestamp,
    output logic        [NumPorts-1:0]                rej_duplicate,
    output logic        [NumPorts-1:0]                rej_threshold,
    output logic        [NumPorts-1:0]                masked,
    output logic        [NumPorts-1:0]                stuck_event,
    output logic        [NumPorts-1:0][ChPerPort-1:0] mask_state,
    output logic        [NumPorts-1:0][ChPerPort-1:0] stuck_state,
    output logic                                      smp_valid,
    input  logic                                      smp_ready,
    output sample_t                                   smp_data
);

  cb_hit_if hit ();
  cb_timer_if timer ();
  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_tbl_if #(.NumTargets(NumTargets)) tbl ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();
  cb_sample_if smp ();

  assign hit.valid = hit_valid;
  assign hit.data = hit_data;
  assign hit_ready = hit.ready;

  assign timer.now = now;
  assign timer.rt_valid = rt_valid;
  assign timer.rt_gsn = rt_gsn;
  assign timer.seal_ptr = seal_ptr;
  assign timer.win_valid = win_valid;
  assign timer.win_base_gsn = win_base_gsn;
  assign timer.win_last_step = win_last_step;

  assign cfg.init_busy = init_busy;
  assign cfg.paused = paused;
  assign cfg.glob = glob;
  assign cfg.pq = pq;
  assign cfg.stuck_clear = stuck_clear;

  assign tbl.req = tbl_req;
  assign tbl.we = tbl_we;
  assign tbl.sel = tbl_sel;
  assign tbl.index = tbl_index;
  assign tbl.wdata = tbl_wdata;
  assign tbl_ack = tbl.ack[Port];
  assign tbl_rdata = tbl.rdata[Port];

  for (genvar p = 0; p < NumTargets; p++) begin : g_other_targets
    if (p != Port) begin : g_tie
      assign tbl.ack[p]   = 1'b0;
      assign tbl.rdata[p] = '0;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_other_ports
    if (p != Port) begin : g_tie
      assign stat.hit_accepted[p] = 1'b0;
      assign stat.rej_parity[p] = 1'b0;
      assign stat.rej_range[p] = 1'b0;
      assign stat.rej_timestamp[p] = 1'b0;
      assign stat.rej_duplicate[p] = 1'b0;
      assign stat.rej_threshold[p] = 1'b0;
      assign stat.masked[p] = 1'b0;
      assign stat.stuck_event[p] = 1'b0;
      assign stat.mask_state[p] = '0;
      assign stat.stuck_state[p] = '0;
    end
  end

  assign hit_accepted = stat.hit_accepted;
  assign rej_parity = stat.rej_parity;
  assign rej_range = stat.rej_range;
  assign rej_timestamp = stat.rej_timestamp;
  assign rej_duplicate = stat.rej_duplicate;
  assign rej_threshold = stat.rej_threshold;
  assign masked = stat.masked;
  assign stuck_event = stat.stuck_event;
  assign mask_state = stat.mask_state;
  assign stuck_state = stat.stuck_state;

  assign smp_valid = smp.valid;
  assign smp.ready = smp_ready;
  assign smp_data = smp.data;

  cb_hit_port #(
      .Port      (Port),
      .NumPorts  (NumPorts),
      .ChPerPort (ChPerPort),
      .NumCores  (NumCores),
      .NumTargets(NumTargets)
  ) u_hit_port (
      .clk  (clk),
      .rst_n(rst_n),
      .hit  (hit),
      .timer(timer),
      .cfg  (cfg),
      .tbl  (tbl),
      .stat (stat),
      .smp  (smp)
  );

endmodule
