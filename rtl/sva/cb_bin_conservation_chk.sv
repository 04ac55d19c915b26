// Assertions on hit conservation from the binner's sample streams to its step descriptors.
module cb_bin_conservation_chk
  import cb_pkg::*;
#(
    parameter int NumPorts = NumPortsFull
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic    [NumPorts-1:0] smp_valid,
    input logic    [NumPorts-1:0] smp_ready,
    input sample_t [NumPorts-1:0] smp_data,
    input logic                   desc_valid,
    input logic                   desc_ready,
    input logic    [   HitsW-1:0] desc_total_hits,
    input logic    [   HitsW-1:0] desc_masked_hits
);

  localparam int SumW = 40;

  int unsigned failures;

  initial failures = 0;

  // ==========================================================================
  // HITS IN AND OUT
  // ==========================================================================
  // Every sample's hit count goes in, data or seal, and every popped descriptor's total and
  // masked hits come out. The binner is at rest when the descriptor of every port's last seal
  // has been popped and no data sample has been taken since.
  logic [    SumW-1:0]           hits_in;
  logic [    SumW-1:0]           hits_out;
  logic [    SumW-1:0]           in_now;
  logic [    GsnW-1:0]           popped;
  logic [NumPorts-1:0][GsnW-1:0] sealed;
  logic [NumPorts-1:0]           dirty;  // data taken after the port's last seal
  logic                          at_rest;
  logic                          pop;

  assign pop = desc_valid & desc_ready;

  always_comb begin
    in_now  = '0;
    at_rest = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      if (smp_valid[p] && smp_ready[p]) in_now = in_now + SumW'(smp_data[p].hits);
      at_rest &= !dirty[p] && sealed[p] == popped;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hits_in  <= '0;
      hits_out <= '0;
      popped   <= '0;
      sealed   <= '0;
      dirty    <= '0;
    end else begin
      hits_in <= hits_in + in_now;
      if (pop) begin
        hits_out <= hits_out + SumW'(desc_total_hits) + SumW'(desc_masked_hits);
        popped   <= popped + 1'b1;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (smp_valid[p] && smp_ready[p]) begin
          dirty[p] <= smp_data[p].kind == SmpData;
          if (smp_data[p].kind == SmpSeal) sealed[p] <= sealed[p] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  a_bin_never_over_resolved :
  assert property (@(posedge clk) disable iff (!rst_n) hits_out <= hits_in)
  else begin
    failures++;
    $error("binner: %0d hits in descriptors, %0d taken in samples", hits_out, hits_in);
  end

  a_bin_conserved_at_rest :
  assert property (@(posedge clk) disable iff (!rst_n) at_rest |-> hits_out == hits_in)
  else begin
    failures++;
    $error("binner at rest: %0d hits taken in samples, %0d in descriptors", hits_in, hits_out);
  end

endmodule

bind cb_bin_front cb_bin_conservation_chk #(
    .NumPorts(NumPorts)
) u_bin_conservation_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .smp_valid       (smp_valid),
    .smp_ready       (smp_ready),
    .smp_data        (smp_data),
    .desc_valid      (desc.valid),
    .desc_ready      (desc.ready),
    .desc_total_hits (desc.head.total_hits),
    .desc_masked_hits(desc.head.masked_hits)
);
