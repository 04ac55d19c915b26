// Assertions on the APB port, the parameter queue, table access, init and interrupt status.
module cb_regs_chk
  import cb_pkg::*;
#(
    parameter int NumPorts   = NumPortsFull,
    parameter int NumCores   = NumCoresFull,
    parameter int NumTargets = NumPortsFull + NumCoresFull
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic        pready,
    input logic        pslverr,
    input logic        apb_waiting,

    // PARAMETER QUEUE
    input logic               ws_accept,
    input logic               ws_refuse,
    input logic               ws_pq_full,
    input logic               commit_pending,
    input logic               rec_done,
    input logic [    PqW-1:0] rec_pq_idx,
    input logic [PqDepth-1:0] pq_valid,
    input logic [PqDepth-1:0] pq_idle,
    input logic [    PqW-1:0] pq_newest,

    // COMMIT CHECK
    input win_params_t                          shadow,
    input logic        [   PeriodW-1:0]         shadow_period,
    input win_params_t [   PqDepth-1:0]         pq_params,
    input logic        [   PqDepth-1:0][PeriodW-1:0] pq_period,

    // TABLE ACCESS
    input logic                  paused,
    input logic                  tbl_req,
    input logic [NumTargets-1:0] tbl_ack,
    input logic                  tbl_busy,

    // INIT
    input logic init_busy,

    // INTERRUPT SOURCES, in the cycle of each unit's event line
    input logic [NumCores-1:0][1:0] sec,
    input logic [NumCores-1:0][1:0] ded,
    input logic [NumCores-1:0] parity,
    input logic [NumCores-1:0] scrub_sec,
    input logic [NumCores-1:0] scrub_ded,
    input logic [NumPorts-1:0] stuck_event,
    input logic                win_refused,
    input logic                release_miss,
    input logic                step_done,
    input logic [        15:0] step_cycles,
    input logic [        15:0] step_budget,
    input logic                rec_written,
    input logic                rec_dropped,
    input logic                trig_late,
    input logic                trig_dropped,
    input logic                degraded,

    // INTERRUPT STATUS
    input logic [IrqW-1:0] irq_status,
    input logic [IrqW-1:0] irq_enable,
    input logic            irq
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // APB PROTOCOL
  // ==========================================================================
  a_setup_then_access :
  assert property (psel && !penable |=> psel && penable);

  a_enable_with_select :
  assert property (penable |-> psel);

  a_access_stable :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pstrb
  ) && (!pwrite || $stable(
      pwdata
  )));

  a_setup_to_access_stable :
  assert property (psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ));

  a_access_ends :
  assert property (psel && penable && pready |=> !penable);

  a_ready_in_access :
  assert property (pready |-> psel && penable);

  a_error_with_ready :
  assert property (pslverr |-> pready);

  a_write_no_wait :
  assert property (psel && !penable && pwrite |=> pready || apb_waiting);

  a_read_one_wait :
  assert property (psel && !penable && !pwrite |=> !pready ##1 pready);

  // Checked without the disable, because reset is exactly where it matters
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !pready);

  // ==========================================================================
  // PARAMETER QUEUE
  // ==========================================================================
  a_accept_or_refuse :
  assert property (!(ws_accept && ws_refuse));

  a_no_accept_when_full :
  assert property (ws_accept |-> !ws_pq_full);

  a_start_blocked :
  assert property (ws_pq_full == (commit_pending ? &pq_valid : !(|pq_valid)));

  // The refusal leaves a flip-flop, and must still equal the decode of the present queue
  a_start_blocked_now :
  assert property (ws_pq_full == (commit_pending ? pq_valid[PqW'(pq_newest + 1'b1)] :
                                  !(|pq_valid)));

  // Shadows sit at 0x010 to 0x050
  logic shadow_write;

  assign shadow_write = psel && penable && pready && pwrite && !pslverr && paddr >= 16'h010 &&
      paddr <= 16'h050;

  a_shadow_write_withdraws :
  assert property (shadow_write |=> !commit_pending);

  a_newest_allocated :
  assert property (|pq_valid |-> pq_valid[pq_newest]);

  a_record_has_entry :
  assert property (rec_done |-> pq_valid[rec_pq_idx] && !pq_idle[rec_pq_idx]);

  for (genvar i = 0; i < PqDepth; i++) begin : g_entry
    a_free_not_newest :
    assert property (pq_valid[i] ##1 !pq_valid[i] |-> pq_newest != PqW'(i));

    a_free_not_in_use :
    assert property (pq_valid[i] ##1 !pq_valid[i] |-> pq_idle[i]);

    a_idle_unallocated :
    assert property (!pq_valid[i] |-> pq_idle[i]);
  end

  // ==========================================================================
  // COMMIT CHECK
  // ==========================================================================
  // The costs are summed here from the caps, not taken from the registered sums of the design.
  localparam logic [15:0] AddrCommit = 16'h00C;

  // Only the caps of a set count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PeriodW:0] cost_of(input win_params_t params);
    return (PeriodW + 1)'(StepOverhead) + (PeriodW + 1)'(params.shed_inputs) +
        (PeriodW + 1)'(params.shed_spikes1) + (PeriodW + 1)'(params.shed_spikes2);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic commit_setup;
  logic commit_broken;

  assign commit_setup = psel && !penable && pwrite && paddr == AddrCommit && pstrb == 4'hF &&
      pwdata[0];

  always_comb begin
    commit_broken = cost_of(shadow) >= (PeriodW + 1)'(shadow_period);
    for (int i = 0; i < PqDepth; i++) begin
      if (pq_valid[i] && (cost_of(shadow) >= (PeriodW + 1)'(pq_period[i]) ||
                          cost_of(pq_params[i]) >= (PeriodW + 1)'(shadow_period)))
        commit_broken = 1'b1;
    end
  end

  a_commit_refused :
  assert property (commit_setup && commit_broken |=> pready && pslverr);

  a_commit_accepted :
  assert property (commit_setup && !commit_broken |=> pready && !pslverr);

  // ==========================================================================
  // TABLE ACCESS
  // ==========================================================================
  a_table_only_paused :
  assert property (tbl_req |-> paused);

  a_table_req_held :
  assert property (tbl_req && !(|tbl_ack) |=> tbl_req);

  a_table_req_drops :
  assert property (tbl_req && |tbl_ack |=> !tbl_req);

  a_table_ack_with_req :
  assert property (|tbl_ack |-> tbl_req);

  a_table_one_ack :
  assert property ($onehot0(tbl_ack));

  a_table_inside_access :
  assert property (tbl_busy |-> apb_waiting);

  // ==========================================================================
  // INIT WINDOW
  // ==========================================================================
  logic [$clog2(InitCycles):0] cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) cycles_q <= '0;
    else if (cycles_q <= ($clog2(InitCycles) + 1)'(InitCycles)) cycles_q <= cycles_q + 1'b1;
  end

  a_init_length :
  assert property (init_busy == (cycles_q < ($clog2(InitCycles) + 1)'(InitCycles)));

  // ==========================================================================
  // INTERRUPT STATUS
  // ==========================================================================
  localparam logic [15:0] AddrIrqStatus = 16'h080;

  logic [IrqW-1:0] irq_event;
  logic            irq_clear;

  // The event lines restate irq_set of cb_counters from the unit sources on purpose, so a wrong
  // source in the design is not copied into the check. The budget is the value of the decision
  // cycle, which is the cycle of step_done.
  always_comb begin
    irq_event                 = '0;
    irq_event[IrqDed]         = |ded || |scrub_ded;
    irq_event[IrqParity]      = |parity;
    irq_event[IrqRecDrop]     = rec_dropped;
    irq_event[IrqTrigLate]    = trig_late;
    irq_event[IrqTrigDrop]    = trig_dropped;
    irq_event[IrqWinRefused]  = win_refused;
    irq_event[IrqReleaseMiss] = release_miss;
    irq_event[IrqOverrun]     = step_done && step_cycles > step_budget;
    irq_event[IrqDegraded]    = degraded;
    irq_event[IrqStuck]       = |stuck_event;
    irq_event[IrqRecord]      = rec_written;
    irq_event[IrqSec]         = |sec || |scrub_sec;
  end

  assign irq_clear = psel && penable && pready && pwrite && !pslverr && paddr == AddrIrqStatus;

  for (genvar b = 0; b < IrqW; b++) begin : g_irq
    a_irq_set :
    assert property (irq_event[b] |-> ##2 irq_status[b]);

    a_irq_from_event :
    assert property (!irq_status[b] ##1 irq_status[b] |-> $past(irq_event[b], 2));

    a_irq_held :
    assert property (irq_status[b] && !(irq_clear && pwdata[b]) |=> irq_status[b]);

    // A clear completes in its access cycle, and an event line high in the cycle before still
    // sets the bit behind it
    a_irq_cleared :
    assert property (irq_clear && pwdata[b] |=> irq_status[b] == $past(irq_event[b], 2));
  end

  a_irq_pin :
  assert property (irq == |(irq_status & irq_enable));

endmodule

bind cb_regs cb_regs_chk #(
    .NumPorts  (NumPorts),
    .NumCores  (NumCores),
    .NumTargets(NumTargets)
) u_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (apb.psel),
    .penable       (apb.penable),
    .pwrite        (apb.pwrite),
    .paddr         (apb.paddr),
    .pwdata        (apb.pwdata),
    .pstrb         (apb.pstrb),
    .pprot         (apb.pprot),
    .pready        (apb.pready),
    .pslverr       (apb.pslverr),
    .apb_waiting   (apb_waiting),
    .ws_accept     (cfg.ws_accept),
    .ws_refuse     (cfg.ws_refuse),
    .ws_pq_full    (cfg.ws_pq_full),
    .commit_pending(commit_pending),
    .rec_done      (cfg.rec_done),
    .rec_pq_idx    (cfg.rec_pq_idx),
    .pq_valid      (pq_valid),
    .pq_idle       (pq_idle),
    .pq_newest     (pq_newest),
    .shadow        (shadow_q),
    .shadow_period (fe_q.period),
    .pq_params     (cfg.pq),
    .pq_period     (pq_period),
    .paused        (paused),
    .tbl_req       (tbl.req),
    .tbl_ack       (tbl.ack),
    .tbl_busy      (tbl_busy),
    .init_busy     (init_busy),
    .sec           (stat.sec),
    .ded           (stat.ded),
    .parity        (stat.parity),
    .scrub_sec     (stat.scrub_sec),
    .scrub_ded     (stat.scrub_ded),
    .stuck_event   (stat.stuck_event),
    .win_refused   (stat.win_refused),
    .release_miss  (stat.release_miss),
    .step_done     (stat.step_done),
    .step_cycles   (stat.step_cycles),
    .step_budget   (glob_q.step_budget),
    .rec_written   (stat.rec_written),
    .rec_dropped   (stat.rec_dropped),
    .trig_late     (stat.trig_late),
    .trig_dropped  (stat.trig_dropped),
    .degraded      (stat.degraded),
    .irq_status    (irq_status),
    .irq_enable    (irq_enable_q),
    .irq           (irq)
);
