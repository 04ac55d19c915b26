// One front-end port: hit ingest followed by the noise conditioner.
module cb_hit_port
  import cb_pkg::*;
#(
    parameter int Port = 0,
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    parameter int NumTargets = NumPortsFull + NumCoresFull
) (
    input logic           clk,
    input logic           rst_n,
    cb_hit_if.dst         hit,
    cb_timer_if.port      timer,
    cb_cfg_if.unit        cfg,
    cb_tbl_if.target      tbl,
    cb_stat_if.hit        stat,
    cb_sample_if.src      smp
);
  // ==========================================================================
  // ELABORATION CHECKS
  // ==========================================================================
  if (Port >= NumPorts) begin : g_bad_port
    $error("cb_hit_port: Port %0d outside %0d ports", Port, NumPorts);
  end
  if (NumTargets != NumPorts + NumCores) begin : g_bad_targets
    $error("cb_hit_port: table targets must be the ports followed by the cores");
  end

  // ==========================================================================
  // INGEST AND CONDITIONER
  // ==========================================================================
  cb_ingest_if #(.ChPerPort(ChPerPort)) ing ();

  // Ingest and conditioner each drive their own status interface, merged into the port's
  // slots below, so that no net has two driving instances when the hierarchy is kept.
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat_ingest ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat_cond ();

  assign stat.hit_accepted[Port]  = stat_ingest.hit_accepted[Port];
  assign stat.rej_parity[Port]    = stat_ingest.rej_parity[Port];
  assign stat.rej_range[Port]     = stat_ingest.rej_range[Port];
  assign stat.rej_timestamp[Port] = stat_ingest.rej_timestamp[Port];
  assign stat.rej_duplicate[Port] = stat_ingest.rej_duplicate[Port];
  assign stat.rej_threshold[Port] = stat_cond.rej_threshold[Port];
  assign stat.masked[Port]        = stat_cond.masked[Port];
  assign stat.stuck_event[Port]   = stat_cond.stuck_event[Port];
  assign stat.mask_state[Port]    = stat_cond.mask_state[Port];
  assign stat.stuck_state[Port]   = stat_cond.stuck_state[Port];

  cb_hit_ingest #(
      .Port     (Port),
      .ChPerPort(ChPerPort)
  ) u_ingest (
      .clk  (clk),
      .rst_n(rst_n),
      .hit  (hit),
      .timer(timer),
      .cfg  (cfg),
      .stat (stat_ingest),
      .ing  (ing)
  );

  cb_noise_conditioner #(
      .Port     (Port),
      .ChPerPort(ChPerPort)
  ) u_conditioner (
      .clk  (clk),
      .rst_n(rst_n),
      .ing  (ing),
      .cfg  (cfg),
      .tbl  (tbl),
      .stat (stat_cond),
      .smp  (smp)
  );

endmodule
