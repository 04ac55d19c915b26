// Readout accumulation and decision rules.
module cb_readout
  import cb_pkg::*;
#(
    parameter int CoreLanes = CoreLanesFull
) (
    input logic                  clk,
    input logic                  rst_n,
          cb_cfg_if.unit         cfg,
          cb_readout_if.readout  ro,
          cb_stat_if.err         err,
          cb_decision_if.readout dec
);

  localparam int ClassW = $clog2(CoreLanes);
  localparam int FieldW = 12;  // hit counts in the record
  localparam int SumW = HitsW + 1;
  localparam logic [CountW-1:0] CountMax = '1;
  localparam logic [FieldW-1:0] FieldMax = '1;

  // ==========================================================================
  // VERIFICATION HOOKS
  // ==========================================================================
  // Read only by the bound monitor of the top-level testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              mon_ro_valid;
  logic  [CoreLanes-1:0][  MemW-1:0] mon_ro_values;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // WINDOW STATE
  // ==========================================================================
  logic  [CoreLanes-1:0][CountW-1:0] count_q;
  logic                              decided_q;  // first-to-threshold decided before this step
  logic  [     MemW-1:0]             result_q;
  logic  [    StepW-1:0]             decision_step_q;
  logic  [   FieldW-1:0]             shed_hits_q;
  logic  [   FieldW-1:0]             masked_hits_q;
  logic                              degraded_q;
  logic                              poisoned_q;
  logic                              error_pending_q;  // error since the last decision cycle

  // ==========================================================================
  // PARAMETER SET
  // ==========================================================================
  logic                              spike_mode_q;
  rule_e                             rule_q;
  logic  [     MemW-1:0]             class_thr_q;
  logic  [CoreLanes-1:0]             class_mask_q;
  logic  [     MemW-1:0]             logit_thr_q;
  logic  [ TrigLatW-1:0]             latency_q;

  // The sequencer holds the step's parameter-set index from the step's start, at least 17 cycles
  // ahead of the decision cycle, and an entry in use never changes. The fields are therefore
  // taken before the decision cycle and held through it and the cycle after, which keeps the
  // entry select off the decision path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spike_mode_q <= 1'b0;
      rule_q       <= RuleArgmax;
      class_thr_q  <= '0;
      class_mask_q <= '0;
      logit_thr_q  <= '0;
      latency_q    <= '0;
    end else if (!ro.ro_valid) begin
      spike_mode_q <= cfg.pq[ro.pq_idx].ro_spike_mode;
      rule_q       <= cfg.pq[ro.pq_idx].rule;
      class_thr_q  <= cfg.pq[ro.pq_idx].class_thr;
      class_mask_q <= cfg.pq[ro.pq_idx].trig_class_mask[CoreLanes-1:0];
      logit_thr_q  <= cfg.pq[ro.pq_idx].trig_logit_thr;
      latency_q    <= cfg.pq[ro.pq_idx].trig_latency;
    end
  end

  // ==========================================================================
  // CLASS VALUES
  // ==========================================================================
  logic [CoreLanes-1:0][CountW-1:0] count_plus_q;  // count_q plus one, saturated
  logic [CoreLanes-1:0][CountW-1:0] count_next;
  logic [CoreLanes-1:0][CountW-1:0] count_after;
  logic [CoreLanes-1:0][  MemW-1:0] values;

  // Both counts a spike can leave are held in registers, so a spike input only selects
  always_comb begin
    for (int i = 0; i < CoreLanes; i++) begin
      count_next[i]  = ro.ro_spike[i] ? count_plus_q[i] : count_q[i];
      count_after[i] = (count_next[i] == CountMax) ? CountMax : count_next[i] + 1'b1;
      values[i]      = spike_mode_q ? MemW'(count_next[i]) : ro.ro_v[i];
    end
  end

  assign mon_ro_valid  = ro.ro_valid;
  assign mon_ro_values = values;

  // ==========================================================================
  // ROW COMPARES, IN THE DECISION CYCLE
  // ==========================================================================
  logic                 any_over;
  logic [CoreLanes-1:0] winner;
  logic [   ClassW-1:0] winner_index;

  // The compare bits are registered inside, so the winner follows the row by one cycle
  cb_argmax #(
      .NumValues(CoreLanes),
      .Width    (MemW)
  ) u_argmax (
      .clk   (clk),
      .load  (ro.ro_valid),
      .values(values),
      .winner(winner),
      .index (winner_index)
  );

  // The maximum reaches CLASS_THR exactly when any class does, so first-to-threshold and
  // threshold-then-argmax both take the plain argmax. Counts are compared from their registers
  // ahead of the row, and the membranes as they arrive.
  logic [CoreLanes-1:0] count_over;
  logic [CoreLanes-1:0] count_plus_over;
  logic [CoreLanes-1:0] membrane_over;

  always_comb begin
    for (int i = 0; i < CoreLanes; i++) begin
      count_over[i]      = $signed(MemW'(count_q[i])) >= $signed(class_thr_q);
      count_plus_over[i] = $signed(MemW'(count_plus_q[i])) >= $signed(class_thr_q);
      membrane_over[i]   = $signed(ro.ro_v[i]) >= $signed(class_thr_q);
    end
  end

  always_comb begin
    any_over = 1'b0;
    for (int i = 0; i < CoreLanes; i++) begin
      if (!spike_mode_q) any_over = any_over | membrane_over[i];
      else if (ro.ro_spike[i]) any_over = any_over | count_plus_over[i];
      else any_over = any_over | count_over[i];
    end
  end

  // ==========================================================================
  // ROW REGISTERS
  // ==========================================================================
  logic             row_valid_q;
  logic             row_over_q;
  logic [ MemW-1:0] row_value0_q;
  logic [ MemW-1:0] row_value1_q;
  logic             row_poisoned_q;
  logic [WseqW-1:0] row_win_seq_q;
  logic [StepW-1:0] row_step_q;
  logic             row_last_q;
  logic             row_eos_q;
  logic [  PqW-1:0] row_pq_idx_q;
  logic [TimeW-1:0] row_t_end_q;
  logic             row_shed_mode_q;
  logic [HitsW-1:0] row_shed_hits_q;
  logic [HitsW-1:0] row_masked_hits_q;
  logic             step_error;

  assign step_error = |err.ded || |err.parity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid_q       <= 1'b0;
      row_over_q        <= 1'b0;
      row_value0_q      <= '0;
      row_value1_q      <= '0;
      row_poisoned_q    <= 1'b0;
      row_win_seq_q     <= '0;
      row_step_q        <= '0;
      row_last_q        <= 1'b0;
      row_eos_q         <= 1'b0;
      row_pq_idx_q      <= '0;
      row_t_end_q       <= '0;
      row_shed_mode_q   <= 1'b0;
      row_shed_hits_q   <= '0;
      row_masked_hits_q <= '0;
    end else begin
      row_valid_q <= ro.ro_valid;
      if (ro.ro_valid) begin
        row_over_q        <= any_over;
        row_value0_q      <= values[0];
        row_value1_q      <= values[1];
        row_poisoned_q    <= error_pending_q || step_error;
        row_win_seq_q     <= ro.win_seq;
        row_step_q        <= ro.step;
        row_last_q        <= ro.last;
        row_eos_q         <= ro.eos;
        row_pq_idx_q      <= ro.pq_idx;
        row_t_end_q       <= ro.t_end;
        row_shed_mode_q   <= ro.shed_mode;
        row_shed_hits_q   <= ro.shed_hits;
        row_masked_hits_q <= ro.masked_hits;
      end
    end
  end

  // Counts and pending errors stay with the decision cycle, so an error in that cycle belongs
  // to its own step.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q         <= '0;
      count_plus_q    <= {CoreLanes{CountW'(1)}};
      error_pending_q <= 1'b0;
    end else if (ro.ro_valid) begin
      error_pending_q <= 1'b0;
      count_q         <= ro.last ? '0 : count_next;
      count_plus_q    <= ro.last ? {CoreLanes{CountW'(1)}} : count_after;
    end else begin
      error_pending_q <= error_pending_q || step_error;
    end
  end

  // ==========================================================================
  // RULES, IN THE CYCLE AFTER THE DECISION CYCLE
  // ==========================================================================
  logic            decide;
  logic            trigger;
  logic [MemW-1:0] result;
  logic            is_logit;
  logic [MemW-1:0] logit;

  assign logit = sat16((AccW + 2)'($signed(row_value1_q)) - (AccW + 2)'($signed(row_value0_q)));

  always_comb begin
    decide   = 1'b0;
    result   = MemW'(winner_index);
    is_logit = 1'b0;
    trigger  = |(winner & class_mask_q);
    unique case (rule_q)
      RuleArgmax: decide = row_last_q;
      RuleFirst: decide = !decided_q && row_over_q;
      RuleThrArgmax: decide = row_last_q && row_over_q;
      RuleLogit: begin
        decide   = row_last_q;
        result   = logit;
        is_logit = 1'b1;
        trigger  = $signed(logit) >= $signed(logit_thr_q);
      end
      default: decide = 1'b0;
    endcase
  end

  // ==========================================================================
  // RECORD FIELDS
  // ==========================================================================
  logic    [  SumW-1:0] shed_sum;
  logic    [  SumW-1:0] masked_sum;
  logic    [FieldW-1:0] shed_hits;
  logic    [FieldW-1:0] masked_hits;
  record_t              record;

  assign shed_sum = SumW'(shed_hits_q) + SumW'(row_shed_hits_q);
  assign masked_sum = SumW'(masked_hits_q) + SumW'(row_masked_hits_q);
  assign shed_hits = (shed_sum > SumW'(FieldMax)) ? FieldMax : shed_sum[FieldW-1:0];
  assign masked_hits = (masked_sum > SumW'(FieldMax)) ? FieldMax : masked_sum[FieldW-1:0];

  always_comb begin
    record             = '0;
    record.is_logit    = is_logit;
    record.eos         = row_eos_q;
    record.poisoned    = poisoned_q || row_poisoned_q;
    record.degraded    = degraded_q || row_shed_mode_q;
    record.decided     = decided_q || decide;
    record.early       = decided_q;
    record.win_seq     = row_win_seq_q;
    record.masked_hits = masked_hits;
    record.shed_hits   = shed_hits;
    record.step        = decided_q ? decision_step_q : row_step_q;
    if (decided_q) record.result = result_q;
    else if (decide) record.result = result;
  end

  // ==========================================================================
  // STATE UPDATE
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_q       <= 1'b0;
      result_q        <= '0;
      decision_step_q <= '0;
      shed_hits_q     <= '0;
      masked_hits_q   <= '0;
      degraded_q      <= 1'b0;
      poisoned_q      <= 1'b0;
    end else if (row_valid_q) begin
      if (row_last_q) begin
        decided_q     <= 1'b0;
        shed_hits_q   <= '0;
        masked_hits_q <= '0;
        degraded_q    <= 1'b0;
        poisoned_q    <= 1'b0;
      end else begin
        shed_hits_q   <= shed_hits;
        masked_hits_q <= masked_hits;
        degraded_q    <= degraded_q || row_shed_mode_q;
        poisoned_q    <= poisoned_q || row_poisoned_q;
        if (decide) begin
          decided_q       <= 1'b1;
          result_q        <= result;
          decision_step_q <= row_step_q;
        end
      end
    end
  end

  // ==========================================================================
  // OUTPUTS, TWO CYCLES AFTER THE DECISION CYCLE
  // ==========================================================================
  // The decision fields load with every row, because the trigger unit reads them only with
  // dec_valid. This keeps the decision off the enable of their registers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec.dec_valid   <= 1'b0;
      dec.dec_trigger <= 1'b0;
      dec.dec_t_end   <= '0;
      dec.dec_latency <= '0;
      dec.dec_win_seq <= '0;
      dec.rec_valid   <= 1'b0;
      dec.rec         <= '0;
      dec.rec_pq_idx  <= '0;
    end else begin
      dec.dec_valid <= row_valid_q && decide;
      dec.rec_valid <= row_valid_q && row_last_q;
      if (row_valid_q) begin
        dec.dec_trigger <= trigger;
        dec.dec_t_end   <= row_t_end_q;
        dec.dec_latency <= latency_q;
        dec.dec_win_seq <= row_win_seq_q;
      end
      if (row_valid_q && row_last_q) begin
        dec.rec        <= record;
        dec.rec_pq_idx <= row_pq_idx_q;
      end
    end
  end

endmodule
