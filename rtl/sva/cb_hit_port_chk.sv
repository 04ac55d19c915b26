// Assertions on the hit and sample streams of one port, seal order and hit conservation.
module cb_hit_port_chk
  import cb_pkg::*;
#(
    parameter int Port = 0
) (
    input logic      clk,
    input logic      rst_n,
    input logic      init_busy,
    input logic      hit_valid,
    input logic      hit_ready,
    input hit_word_t hit_data,
    input logic      smp_valid,
    input logic      smp_ready,
    input sample_t   smp_data,
    input logic      accepted,
    input logic      rej_parity,
    input logic      rej_range,
    input logic      rej_timestamp,
    input logic      rej_duplicate,
    input logic      rej_threshold,
    input logic      masked,
    input logic      port_idle
);

  localparam int SumW = 40;

  int unsigned failures;  // read by the unit testbench

  initial failures = 0;

  // ==========================================================================
  // HIT STREAM
  // ==========================================================================
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !hit_ready)
  else begin
    failures++;
    $error("port %0d: hit_ready high during reset", Port);
  end

  a_ready_low_in_init :
  assert property (@(posedge clk) init_busy |-> !hit_ready)
  else begin
    failures++;
    $error("port %0d: hit_ready high during init", Port);
  end

  a_hit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid && !hit_ready |=> hit_valid && $stable(
      hit_data
  ))
  else begin
    failures++;
    $error("port %0d: hit withdrawn or changed before ready", Port);
  end

  // ==========================================================================
  // SAMPLE STREAM
  // ==========================================================================
  a_sample_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_valid && !smp_ready |=> smp_valid && $stable(
      smp_data
  ))
  else begin
    failures++;
    $error("port %0d: sample withdrawn or changed before ready", Port);
  end

  // ==========================================================================
  // SEAL ORDER
  // ==========================================================================
  // Samples carry the step that the next seal closes, and seals arrive once per GSN.
  logic [GsnW-1:0] next_seal;

  always_ff @(posedge clk) begin
    if (!rst_n) next_seal <= '0;
    else if (smp_valid && smp_ready && smp_data.kind == SmpSeal) next_seal <= next_seal + 1'b1;
  end

  a_seal_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) smp_valid |-> smp_data.gsn == next_seal)
  else begin
    failures++;
    $error("port %0d: sample of step %0d while step %0d is unsealed", Port, smp_data.gsn,
           next_seal);
  end

  a_sample_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_valid && smp_data.kind == SmpData |-> smp_data.hits != '0)
  else begin
    failures++;
    $error("port %0d: data sample without hits", Port);
  end

  // ==========================================================================
  // CONSERVATION
  // ==========================================================================
  // Every accepted hit ends as one rejection, one masked hit or one hit of a sample. The
  // sums are compared once the port has been empty for a cycle, when no pulse is in flight.
  logic [ SumW-1:0] accepted_count;
  logic [ SumW-1:0] resolved_count;
  logic [      3:0] resolved_now;
  logic [HitsW-1:0] sampled_now;
  logic             idle_before;

  assign resolved_now = 4'(rej_parity) + 4'(rej_range) + 4'(rej_timestamp) + 4'(rej_duplicate) +
      4'(rej_threshold) + 4'(masked);
  assign sampled_now = (smp_valid && smp_ready && smp_data.kind == SmpData) ? smp_data.hits : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_count <= '0;
      resolved_count <= '0;
      idle_before    <= 1'b0;
    end else begin
      accepted_count <= accepted_count + SumW'(accepted);
      resolved_count <= resolved_count + SumW'(resolved_now) + SumW'(sampled_now);
      idle_before    <= port_idle;
    end
  end

  a_never_over_resolved :
  assert property (@(posedge clk) disable iff (!rst_n) resolved_count <= accepted_count)
  else begin
    failures++;
    $error("port %0d: more hits resolved than accepted", Port);
  end

  a_conserved_at_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_idle && idle_before |-> resolved_count == accepted_count)
  else begin
    failures++;
    $error("port %0d: %0d hits accepted, %0d resolved", Port, accepted_count, resolved_count);
  end

endmodule

bind cb_hit_port cb_hit_port_chk #(
    .Port(Port)
) u_hit_port_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_busy    (cfg.init_busy),
    .hit_valid    (hit.valid),
    .hit_ready    (hit.ready),
    .hit_data     (hit.data),
    .smp_valid    (smp.valid),
    .smp_ready    (smp.ready),
    .smp_data     (smp.data),
    .accepted     (stat.hit_accepted[Port]),
    .rej_parity   (stat.rej_parity[Port]),
    .rej_range    (stat.rej_range[Port]),
    .rej_timestamp(stat.rej_timestamp[Port]),
    .rej_duplicate(stat.rej_duplicate[Port]),
    .rej_threshold(stat.rej_threshold[Port]),
    .masked       (stat.masked[Port]),
    .port_idle    (u_ingest.u_hit_ingest_chk.idle & u_conditioner.u_hit_conditioner_chk.idle)
);
