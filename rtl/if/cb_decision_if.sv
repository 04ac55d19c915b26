// Decisions and finished-window records from the readout to the trigger and record unit.
interface cb_decision_if;
  import cb_pkg::*;

  // Decision that may trigger, one per window at most
  logic dec_valid;
  logic dec_trigger;  // class in TRIG_CLASS_MASK or logit at or above TRIG_LOGIT_THR
  logic [TimeW-1:0] dec_t_end;  // real-time end of the decision step
  logic [TrigLatW-1:0] dec_latency;
  logic [WseqW-1:0] dec_win_seq;

  // Finished window; the trigger fields are filled in by the trigger unit
  logic rec_valid;
  record_t rec;
  logic [PqW-1:0] rec_pq_idx;

  modport readout(
      output dec_valid,
      output dec_trigger,
      output dec_t_end,
      output dec_latency,
      output dec_win_seq,
      output rec_valid,
      output rec,
      output rec_pq_idx
  );
  modport trig(
      input dec_valid,
      input dec_trigger,
      input dec_t_end,
      input dec_latency,
      input dec_win_seq,
      input rec_valid,
      input rec,
      input rec_pq_idx
  );
endinterface
