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
  // CLASS VALUES
  // ==========================================================================
  logic                              spike_mode;
  rule_e                             rule;
  logic  [     MemW-1:0]             class_thr;
  logic  [CoreLanes-1:0]             class_mask;
  logic  [     MemW-1:0]             logit_thr;
  logic  [ TrigLatW-1:0]             latency;
  logic  [CoreLanes-1:0][CountW-1:0] count_next;
  logic  [CoreLanes-1:0][  MemW-1:0] values;

  assign spike_mode = cfg.pq[ro.pq_idx].ro_spike_mode;
  assign rule       = cfg.pq[ro.pq_idx].rule;
  assign class_thr  = cfg.pq[ro.pq_idx].class_thr;
  assign class_mask = cfg.pq[ro.pq_idx].trig_class_mask[CoreLanes-1:0];
  assign logit_thr  = cfg.pq[ro.pq_idx].trig_logit_thr;
  assign latency    = cfg.pq[ro.pq_idx].trig_latency;

  always_comb begin
    for (int i = 0; i < CoreLanes; i++) begin
      count_next[i] = count_q[i];
      if (ro.ro_spike[i] && count_q[i] != CountMax) count_next[i] = count_q[i] + 1'b1;
      values[i] = spike_mode ? MemW'(count_next[i]) : ro.ro_v[i];
    end
  end

  assign mon_ro_valid  = ro.ro_valid;
  assign mon_ro_values = values;

  // ==========================================================================
  // ARGMAX, THRESHOLD AND LOGIT
  // ==========================================================================
  logic [CoreLanes-1:0] winner;
  logic [   ClassW-1:0] winner_index;
  logic                 any_over;
  logic [     MemW-1:0] logit;

  cb_argmax #(
      .NumValues(CoreLanes),
      .Width    (MemW)
  ) u_argmax (
      .values(values),
      .winner(winner),
      .index (winner_index)
  );

  // The maximum reaches CLASS_THR exactly when any class does, so first-to-threshold and
  // threshold-then-argmax both take the plain argmax.
  always_comb begin
    any_over = 1'b0;
    for (int i = 0; i < CoreLanes; i++) begin
      any_over = any_over | ($signed(values[i]) >= $signed(class_thr));
    end
  end

  assign logit = sat16((AccW + 2)'($signed(values[1])) - (AccW + 2)'($signed(values[0])));

  // ==========================================================================
  // RULES
  // ==========================================================================
  logic            decide;
  logic            trigger;
  logic [MemW-1:0] result;
  logic            is_logit;

  always_comb begin
    decide   = 1'b0;
    result   = MemW'(winner_index);
    is_logit = 1'b0;
    trigger  = |(winner & class_mask);
    unique case (rule)
      RuleArgmax: decide = ro.last;
      RuleFirst: decide = !decided_q && any_over;
      RuleThrArgmax: decide = ro.last && any_over;
      RuleLogit: begin
        decide   = ro.last;
        result   = logit;
        is_logit = 1'b1;
        trigger  = $signed(logit) >= $signed(logit_thr);
      end
      default: decide = 1'b0;
    endcase
  end

  // ==========================================================================
  // RECORD FIELDS
  // ==========================================================================
  logic                 step_error;
  logic                 step_poisoned;
  logic    [  SumW-1:0] shed_sum;
  logic    [  SumW-1:0] masked_sum;
  logic    [FieldW-1:0] shed_hits;
  logic    [FieldW-1:0] masked_hits;
  record_t              record;

  assign step_error = |err.ded || |err.parity;
  assign step_poisoned = error_pending_q || step_error;

  assign shed_sum = SumW'(shed_hits_q) + SumW'(ro.shed_hits);
  assign masked_sum = SumW'(masked_hits_q) + SumW'(ro.masked_hits);
  assign shed_hits = (shed_sum > SumW'(FieldMax)) ? FieldMax : shed_sum[FieldW-1:0];
  assign masked_hits = (masked_sum > SumW'(FieldMax)) ? FieldMax : masked_sum[FieldW-1:0];

  always_comb begin
    record             = '0;
    record.is_logit    = is_logit;
    record.eos         = ro.eos;
    record.poisoned    = poisoned_q || step_poisoned;
    record.degraded    = degraded_q || ro.shed_mode;
    record.decided     = decided_q || decide;
    record.early       = decided_q;
    record.win_seq     = ro.win_seq;
    record.masked_hits = masked_hits;
    record.shed_hits   = shed_hits;
    record.step        = decided_q ? decision_step_q : ro.step;
    if (decided_q) record.result = result_q;
    else if (decide) record.result = result;
  end

  // ==========================================================================
  // STATE UPDATE
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q         <= '0;
      decided_q       <= 1'b0;
      result_q        <= '0;
      decision_step_q <= '0;
      shed_hits_q     <= '0;
      masked_hits_q   <= '0;
      degraded_q      <= 1'b0;
      poisoned_q      <= 1'b0;
      error_pending_q <= 1'b0;
    end else if (ro.ro_valid) begin
      error_pending_q <= 1'b0;
      if (ro.last) begin
        count_q       <= '0;
        decided_q     <= 1'b0;
        shed_hits_q   <= '0;
        masked_hits_q <= '0;
        degraded_q    <= 1'b0;
        poisoned_q    <= 1'b0;
      end else begin
        count_q       <= count_next;
        shed_hits_q   <= shed_hits;
        masked_hits_q <= masked_hits;
        degraded_q    <= degraded_q || ro.shed_mode;
        poisoned_q    <= poisoned_q || step_poisoned;
        if (decide) begin
          decided_q       <= 1'b1;
          result_q        <= result;
          decision_step_q <= ro.step;
        end
      end
    end else begin
      error_pending_q <= error_pending_q || step_error;
    end
  end

  // ==========================================================================
  // OUTPUTS, ONE CYCLE AFTER THE DECISION CYCLE
  // ==========================================================================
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
      dec.dec_valid <= ro.ro_valid && decide;
      dec.rec_valid <= ro.ro_valid && ro.last;
      if (ro.ro_valid && decide) begin
        dec.dec_trigger <= trigger;
        dec.dec_t_end   <= ro.t_end;
        dec.dec_latency <= latency;
        dec.dec_win_seq <= ro.win_seq;
      end
      if (ro.ro_valid && ro.last) begin
        dec.rec        <= record;
        dec.rec_pq_idx <= ro.pq_idx;
      end
    end
  end

endmodule
