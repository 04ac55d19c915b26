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

  logic ingest_idle;
  logic conditioner_idle;

  cb_hit_ingest #(
      .Port     (Port),
      .ChPerPort(ChPerPort)
  ) u_ingest (
      .clk  (clk),
      .rst_n(rst_n),
      .hit  (hit),
      .timer(timer),
      .cfg  (cfg),
      .stat (stat),
      .ing  (ing),
      .idle (ingest_idle)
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
      .stat (stat),
      .smp  (smp),
      .idle (conditioner_idle)
  );

endmodule
