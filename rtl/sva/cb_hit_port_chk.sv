// Hit and sample stream assertions of one port, with its ready bound, seal order and conservation.
module cb_hit_port_chk
  import cb_pkg::*;
#(
    parameter int Port = 0,
    parameter int ChPerPort = 64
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
    input logic      seal_start,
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
  // READY LOW OUTSIDE A SAMPLE STALL
  // ==========================================================================
  // Cycles in which the sample stream is held extend the bound one for one, counted from the
  // last seal start before the run, because a held flush delays the next seal by that much.
  localparam int RunW = 32;
  localparam int ReadyLowBase = ChPerPort + 8;
  localparam int SealUpdateCycles = 3;

  logic            smp_stalled;
  logic            low_counted;
  logic [RunW-1:0] stall_since_seal;  // held sample cycles since the last seal start
  logic [RunW-1:0] low_run;
  logic [RunW-1:0] low_seals;
  logic [RunW-1:0] low_stall;
  logic [RunW-1:0] run_now;
  logic [RunW-1:0] seals_now;
  logic [RunW-1:0] stall_now;
  logic [RunW-1:0] ready_low_bound;

  assign smp_stalled = smp_valid && !smp_ready;
  assign low_counted = !init_busy && !hit_ready;
  assign run_now = low_run + 1'b1;
  assign seals_now = ((low_run == '0) ? '0 : low_seals) + RunW'(seal_start);
  assign stall_now = ((low_run == '0) ? stall_since_seal : low_stall) + RunW'(smp_stalled);
  assign ready_low_bound = RunW'(ReadyLowBase) + stall_now +
      ((seals_now > RunW'(2)) ? RunW'(SealUpdateCycles) * (seals_now - RunW'(2)) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_since_seal <= '0;
      low_run          <= '0;
      low_seals        <= '0;
      low_stall        <= '0;
    end else begin
      stall_since_seal <= seal_start ? RunW'(smp_stalled) : stall_since_seal + RunW'(smp_stalled);
      if (low_counted) begin
        low_run   <= run_now;
        low_seals <= seals_now;
        low_stall <= stall_now;
      end else begin
        low_run <= '0;
      end
    end
  end

  a_ready_low_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) low_counted |-> run_now <= ready_low_bound)
  else begin
    failures++;
    $error("port %0d: hit_ready low for %0d cycles, bound %0d (%0d seals, %0d held cycles)", Port,
           run_now, ready_low_bound, seals_now, stall_now);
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
    .Port     (Port),
    .ChPerPort(ChPerPort)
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
    .seal_start   (u_conditioner.seal_start),
    .port_idle    (u_ingest.u_hit_ingest_chk.idle & u_conditioner.u_hit_conditioner_chk.idle)
);
