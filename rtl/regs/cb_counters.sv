// Saturating event counters and interrupt status, fed from the status interface.
module cb_counters
  import cb_pkg::*;
#(
    parameter int NumPorts = NumPortsFull,
    parameter int NumCores = NumCoresFull,
    localparam int NumCounters = 29
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
           cb_stat_if.regs                         stat,
    input  logic           [           15:0]       step_budget,
    input  logic                                   irq_clear_en,  // IRQ_STATUS write
    input  logic           [       IrqW-1:0]       irq_clear,
    output logic           [NumCounters-1:0][31:0] counters,
    output logic           [       IrqW-1:0]       irq_status
);

  // ==========================================================================
  // COUNTER INDEX, address 0x100 + 4 * index
  // ==========================================================================
  localparam int CntAccepted = 0;
  localparam int CntRejParity = 1;
  localparam int CntRejRange = 2;
  localparam int CntRejTimestamp = 3;
  localparam int CntRejDuplicate = 4;
  localparam int CntRejThreshold = 5;
  localparam int CntMasked = 6;
  localparam int CntBinned = 7;
  localparam int CntShed = 8;
  localparam int CntWinOpened = 9;
  localparam int CntWinRefused = 10;
  localparam int CntReleaseMiss = 11;
  localparam int CntSteps = 12;
  localparam int CntShedSteps = 13;
  localparam int CntSpikesDropped = 14;
  localparam int CntStepOverrun = 15;
  localparam int CntStepMax = 16;
  localparam int CntRecords = 17;
  localparam int CntRecordsDropped = 18;
  localparam int CntTriggers = 19;
  localparam int CntTrigLate = 20;
  localparam int CntTrigDropped = 21;
  localparam int CntSecCorrected = 22;
  localparam int CntDed = 23;
  localparam int CntParityErrors = 24;
  localparam int CntScrubCorrected = 25;
  localparam int CntScrubDed = 26;
  localparam int CntPoolStall = 27;
  localparam int CntStuckEvents = 28;

  localparam int IncW = 16;

  // ==========================================================================
  // INPUT STAGE
  // ==========================================================================
  // Every pulse is registered once before it is counted, because the sources sit in every
  // corner of the block.
  logic [NumPorts-1:0] accepted_q;
  logic [NumPorts-1:0] rej_parity_q;
  logic [NumPorts-1:0] rej_range_q;
  logic [NumPorts-1:0] rej_timestamp_q;
  logic [NumPorts-1:0] rej_duplicate_q;
  logic [NumPorts-1:0] rej_threshold_q;
  logic [NumPorts-1:0] masked_q;
  logic [NumPorts-1:0] stuck_event_q;
  logic                win_opened_q;
  logic                win_refused_q;
  logic                release_miss_q;
  logic                pool_stall_q;
  logic                step_done_q;
  logic [        15:0] step_cycles_q;
  logic                overrun_q;  // compared with the budget of the decision cycle
  logic                shed_step_q;
  logic [   HitsW-1:0] binned_hits_q;
  logic [   HitsW-1:0] shed_hits_q;
  logic [         7:0] spikes_dropped_q;
  logic [NumCores-1:0][1:0] sec_q;  // per half row
  logic [NumCores-1:0][1:0] ded_q;
  logic [NumCores-1:0] parity_q;
  logic [NumCores-1:0] scrub_sec_q;
  logic [NumCores-1:0] scrub_ded_q;
  logic                rec_written_q;
  logic                rec_dropped_q;
  logic                trig_issued_q;
  logic                trig_late_q;
  logic                trig_dropped_q;
  logic                degraded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q       <= '0;
      rej_parity_q     <= '0;
      rej_range_q      <= '0;
      rej_timestamp_q  <= '0;
      rej_duplicate_q  <= '0;
      rej_threshold_q  <= '0;
      masked_q         <= '0;
      stuck_event_q    <= '0;
      win_opened_q     <= 1'b0;
      win_refused_q    <= 1'b0;
      release_miss_q   <= 1'b0;
      pool_stall_q     <= 1'b0;
      step_done_q      <= 1'b0;
      step_cycles_q    <= '0;
      overrun_q        <= 1'b0;
      shed_step_q      <= 1'b0;
      binned_hits_q    <= '0;
      shed_hits_q      <= '0;
      spikes_dropped_q <= '0;
      sec_q            <= '0;
      ded_q            <= '0;
      parity_q         <= '0;
      scrub_sec_q      <= '0;
      scrub_ded_q      <= '0;
      rec_written_q    <= 1'b0;
      rec_dropped_q    <= 1'b0;
      trig_issued_q    <= 1'b0;
      trig_late_q      <= 1'b0;
      trig_dropped_q   <= 1'b0;
      degraded_q       <= 1'b0;
    end else begin
      accepted_q       <= stat.hit_accepted;
      rej_parity_q     <= stat.rej_parity;
      rej_range_q      <= stat.rej_range;
      rej_timestamp_q  <= stat.rej_timestamp;
      rej_duplicate_q  <= stat.rej_duplicate;
      rej_threshold_q  <= stat.rej_threshold;
      masked_q         <= stat.masked;
      stuck_event_q    <= stat.stuck_event;
      win_opened_q     <= stat.win_opened;
      win_refused_q    <= stat.win_refused;
      release_miss_q   <= stat.release_miss;
      pool_stall_q     <= stat.pool_stall;
      step_done_q      <= stat.step_done;
      step_cycles_q    <= stat.step_cycles;
      overrun_q        <= stat.step_done & (stat.step_cycles > step_budget);
      shed_step_q      <= stat.shed_step;
      binned_hits_q    <= stat.binned_hits;
      shed_hits_q      <= stat.shed_hits;
      spikes_dropped_q <= stat.spikes_dropped;
      sec_q            <= stat.sec;
      ded_q            <= stat.ded;
      parity_q         <= stat.parity;
      scrub_sec_q      <= stat.scrub_sec;
      scrub_ded_q      <= stat.scrub_ded;
      rec_written_q    <= stat.rec_written;
      rec_dropped_q    <= stat.rec_dropped;
      trig_issued_q    <= stat.trig_issued;
      trig_late_q      <= stat.trig_late;
      trig_dropped_q   <= stat.trig_dropped;
      degraded_q       <= stat.degraded;
    end
  end

  // ==========================================================================
  // INCREMENTS
  // ==========================================================================
  function automatic logic [IncW-1:0] port_ones(input logic [NumPorts-1:0] bits);
    port_ones = '0;
    for (int i = 0; i < NumPorts; i++) port_ones = port_ones + IncW'(bits[i]);
  endfunction

  function automatic logic [IncW-1:0] core_ones(input logic [NumCores-1:0] bits);
    core_ones = '0;
    for (int i = 0; i < NumCores; i++) core_ones = core_ones + IncW'(bits[i]);
  endfunction

  function automatic logic [IncW-1:0] half_ones(input logic [NumCores-1:0][1:0] bits);
    half_ones = '0;
    for (int i = 0; i < NumCores; i++) begin
      half_ones = half_ones + IncW'(bits[i][0]) + IncW'(bits[i][1]);
    end
  endfunction

  // STEP_MAX keeps a maximum, so its increment slot stays unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumCounters-1:0][IncW-1:0] increment;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    increment                    = '0;
    increment[CntAccepted]       = port_ones(accepted_q);
    increment[CntRejParity]      = port_ones(rej_parity_q);
    increment[CntRejRange]       = port_ones(rej_range_q);
    increment[CntRejTimestamp]   = port_ones(rej_timestamp_q);
    increment[CntRejDuplicate]   = port_ones(rej_duplicate_q);
    increment[CntRejThreshold]   = port_ones(rej_threshold_q);
    increment[CntMasked]         = port_ones(masked_q);
    increment[CntBinned]         = step_done_q ? binned_hits_q : '0;
    increment[CntShed]           = step_done_q ? shed_hits_q : '0;
    increment[CntWinOpened]      = IncW'(win_opened_q);
    increment[CntWinRefused]     = IncW'(win_refused_q);
    increment[CntReleaseMiss]    = IncW'(release_miss_q);
    increment[CntSteps]          = IncW'(step_done_q);
    increment[CntShedSteps]      = IncW'(step_done_q & shed_step_q);
    increment[CntSpikesDropped]  = step_done_q ? IncW'(spikes_dropped_q) : '0;
    increment[CntStepOverrun]    = IncW'(overrun_q);
    increment[CntRecords]        = IncW'(rec_written_q);
    increment[CntRecordsDropped] = IncW'(rec_dropped_q);
    increment[CntTriggers]       = IncW'(trig_issued_q);
    increment[CntTrigLate]       = IncW'(trig_late_q);
    increment[CntTrigDropped]    = IncW'(trig_dropped_q);
    increment[CntSecCorrected]   = half_ones(sec_q);
    increment[CntDed]            = half_ones(ded_q);
    increment[CntParityErrors]   = core_ones(parity_q);
    increment[CntScrubCorrected] = core_ones(scrub_sec_q);
    increment[CntScrubDed]       = core_ones(scrub_ded_q);
    increment[CntPoolStall]      = IncW'(pool_stall_q);
    increment[CntStuckEvents]    = port_ones(stuck_event_q);
  end

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  logic [31:0] count_q[NumCounters];

  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    if (i == CntStepMax) begin : g_max
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          count_q[i] <= '0;
        end else if (step_done_q && 32'(step_cycles_q) > count_q[i]) begin
          count_q[i] <= 32'(step_cycles_q);
        end
      end
    end else begin : g_sum
      logic [32:0] sum;

      assign sum = {1'b0, count_q[i]} + 33'(increment[i]);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          count_q[i] <= '0;
        end else begin
          count_q[i] <= sum[32] ? '1 : sum[31:0];
        end
      end
    end
  end

  for (genvar i = 0; i < NumCounters; i++) begin : g_out
    assign counters[i] = count_q[i];
  end

  // ==========================================================================
  // INTERRUPT STATUS
  // ==========================================================================
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] status_q;

  always_comb begin
    irq_set                 = '0;
    irq_set[IrqDed]         = |ded_q | |scrub_ded_q;
    irq_set[IrqParity]      = |parity_q;
    irq_set[IrqRecDrop]     = rec_dropped_q;
    irq_set[IrqTrigLate]    = trig_late_q;
    irq_set[IrqTrigDrop]    = trig_dropped_q;
    irq_set[IrqWinRefused]  = win_refused_q;
    irq_set[IrqReleaseMiss] = release_miss_q;
    irq_set[IrqOverrun]     = overrun_q;
    irq_set[IrqDegraded]    = degraded_q;
    irq_set[IrqStuck]       = |stuck_event_q;
    irq_set[IrqRecord]      = rec_written_q;
    irq_set[IrqSec]         = |sec_q | |scrub_sec_q;
  end

  // A new event wins over a clear written in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~(irq_clear_en ? irq_clear : '0)) | irq_set;
    end
  end

  assign irq_status = status_q;

endmodule
