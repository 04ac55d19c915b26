// Assertions that every seal token of a port carries exactly the masked hits of its step.
module cb_seal_masked_chk
  import cb_pkg::*;
#(
    parameter int Port = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic [ GsnW-1:0] cond_open,
    input logic             masked,
    input logic             smp_valid,
    input logic             smp_ready,
    input logic             smp_seal,
    input logic [HitsW-1:0] smp_hits
);

  // A step's flush can overlap the next step's hits, so counts are kept for four steps
  localparam int StepSlots = 4;
  localparam int SumW = 24;

  int unsigned failures;

  initial failures = 0;

  // ==========================================================================
  // MASKED HITS PER STEP
  // ==========================================================================
  // A masked hit belongs to the step that the conditioner has open when it is counted.
  logic                           seal_take;
  logic [     GsnW-1:0]           next_seal;
  logic [StepSlots-1:0][SumW-1:0] masked_step;

  assign seal_take = smp_valid & smp_ready & smp_seal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seal   <= '0;
      masked_step <= '0;
    end else begin
      if (seal_take) begin
        next_seal <= next_seal + 1'b1;
        masked_step[next_seal[1:0]] <= '0;
      end
      if (masked) masked_step[cond_open[1:0]] <= masked_step[cond_open[1:0]] + 1'b1;
    end
  end

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  a_seal_carries_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
      seal_take |-> SumW'(smp_hits) == masked_step[next_seal[1:0]])
  else begin
    failures++;
    $error("port %0d: seal of step %0d carries %0d masked hits, %0d counted", Port, next_seal,
           smp_hits, masked_step[next_seal[1:0]]);
  end

  a_seal_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
      GsnW'(cond_open - next_seal) < GsnW'(StepSlots)
      && !(seal_take && masked && cond_open[1:0] == next_seal[1:0]))
  else begin
    failures++;
    $error("port %0d: step %0d open while the seal of step %0d is due", Port, cond_open, next_seal);
  end

endmodule

bind cb_noise_conditioner cb_seal_masked_chk #(
    .Port(Port)
) u_seal_masked_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .cond_open(cond_open),
    .masked   (masked_q),
    .smp_valid(smp.valid),
    .smp_ready(smp.ready),
    .smp_seal (smp.data.kind == SmpSeal),
    .smp_hits (smp.data.hits)
);
