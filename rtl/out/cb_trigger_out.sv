// Trigger alignment, record FIFO and AXI4-Stream manager.
module cb_trigger_out
  import cb_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           cb_cfg_if.trig      cfg,
           cb_timer_if.port    timer,
           cb_decision_if.trig dec,
           cb_axis_if.mgr      axis,
           cb_stat_if.trig     stat,
    output logic               trigger
);

  // ==========================================================================
  // TRIGGER ALIGNMENT
  // ==========================================================================
  logic outcome_valid;
  logic outcome_issued;
  logic outcome_late;
  logic outcome_dropped;
  logic trigger_late;

  cb_trigger_queue u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (timer.now),
      .dec_valid      (dec.dec_valid),
      .dec_trigger    (dec.dec_trigger),
      .dec_t_end      (dec.dec_t_end),
      .dec_latency    (dec.dec_latency),
      .outcome_valid  (outcome_valid),
      .outcome_issued (outcome_issued),
      .outcome_late   (outcome_late),
      .outcome_dropped(outcome_dropped),
      .trigger        (trigger),
      .trigger_late   (trigger_late)
  );

  // ==========================================================================
  // RECORD ASSEMBLY
  // ==========================================================================
  // Records are at least one step apart, so one holding register and a delay line carry a
  // record from the readout to its push two cycles later, in the trigger arrival cycle.
  localparam int PushDelay = TrigPath - 1;

  record_t                 held_record_q;
  logic    [      PqW-1:0] held_pq_idx_q;
  logic    [PushDelay-1:0] delay_q;
  logic                    window_issued_q;
  logic                    window_late_q;
  logic                    push;
  record_t                 push_record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_record_q <= '0;
      held_pq_idx_q <= '0;
      delay_q       <= '0;
    end else begin
      delay_q <= {delay_q[PushDelay-2:0], dec.rec_valid};
      if (dec.rec_valid) begin
        held_record_q <= dec.rec;
        held_pq_idx_q <= dec.rec_pq_idx;
      end
    end
  end

  assign push = delay_q[PushDelay-1];

  // A decision in the last step arrives in the push cycle itself, so its outcome is forwarded.
  always_comb begin
    push_record             = held_record_q;
    push_record.trig_issued = window_issued_q || (outcome_valid && outcome_issued);
    push_record.trig_late   = window_late_q || (outcome_valid && outcome_late);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_issued_q <= 1'b0;
      window_late_q   <= 1'b0;
    end else if (push) begin
      window_issued_q <= 1'b0;
      window_late_q   <= 1'b0;
    end else if (outcome_valid) begin
      window_issued_q <= outcome_issued;
      window_late_q   <= outcome_late;
    end
  end

  // ==========================================================================
  // RECORD FIFO
  // ==========================================================================
  logic written;
  logic dropped;

  cb_record_fifo u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_record(push_record),
      .written    (written),
      .dropped    (dropped),
      .axis       (axis)
  );

  // ==========================================================================
  // STATUS
  // ==========================================================================
  assign cfg.rec_done      = push;
  assign cfg.rec_pq_idx    = held_pq_idx_q;
  assign stat.rec_written  = written;
  assign stat.rec_dropped  = dropped;
  assign stat.degraded     = written && held_record_q.degraded;
  assign stat.trig_issued  = trigger;
  assign stat.trig_late    = trigger && trigger_late;
  assign stat.trig_dropped = outcome_valid && outcome_dropped;

endmodule
