// Lint and elaboration wrapper of the time binner.
module binner_lint_top
  import cb_pkg::*;
#(
    parameter int NumPorts  = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores  = NumCoresFull
) (
    input logic clk,
    input logic rst_n,
    input logic window_start,
    input logic [TagW-1:0] window_tag,
    input logic eos
);

  cb_timer_if timer ();
  cb_cfg_if #(.NumCh(NumPorts * ChPerPort)) cfg ();
  cb_sample_if smp[NumPorts] ();
  cb_desc_if desc ();
  cb_pool_rd_if pool[NumPorts] ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();

  cb_time_binner #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) u_binner (
      .clk         (clk),
      .rst_n       (rst_n),
      .window_start(window_start),
      .window_tag  (window_tag),
      .eos         (eos),
      .timer       (timer),
      .cfg         (cfg),
      .smp         (smp),
      .desc        (desc),
      .pool        (pool),
      .stat        (stat)
  );

endmodule
