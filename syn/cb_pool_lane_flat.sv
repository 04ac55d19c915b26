// Pooling lane with flat ports, for layout of one lane on its own.
module cb_pool_lane_flat
  import cb_pkg::*;
  import cb_bin_pkg::*;
#(
    parameter int Lane = 0,
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull
) (
    input logic clk,
    input logic rst_n,

    // SAMPLES
    input  logic    [NumPorts-1:0] in_valid,
    output logic    [NumPorts-1:0] in_ready,
    input  sample_t [NumPorts-1:0] in_data,

    // POOL
    input  logic                       pool_rd_en,
    input  logic        [  PoolAw-1:0] pool_rd_addr,
    output pool_entry_t                pool_rd_data,
    input  logic                       free_valid,
    input  logic        [PoolCntW-1:0] free_count,
    output logic                       pool_stall,

    // FINISHED STEPS
    output logic       done_valid,
    input  logic       done_ready,
    output lane_done_t done_data
);
  cb_pool_rd_if pool ();

  // PORT MAPPING
  assign pool.rd_en   = pool_rd_en;
  assign pool.rd_addr = pool_rd_addr;
  assign pool_rd_data = pool.rd_data;

  cb_pool_lane #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .Lane     (Lane)
  ) u_lane (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_data   (in_data),
      .pool      (pool),
      .free_valid(free_valid),
      .free_count(free_count),
      .pool_stall(pool_stall),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_data (done_data)
  );

endmodule
