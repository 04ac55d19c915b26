// Unit testbench of the readout, decision, trigger and record output.
// Lint follows neither class members read through handles nor fields packed by slices, and the
// model classes live inside the testbench module on purpose.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
module cb_out_tb
  import cb_pkg::*;
#(
    parameter int CoreLanes = CoreLanesFull,
    parameter int NumCores  = NumCoresFull
);

  localparam int CountMax = 511;
  localparam int FieldMax = 4095;
  localparam int QueueDepth = TrigQueueDepth;
  localparam int MinPeriod = 72;  // shortest STEP_PERIOD
  localparam int FifoDepth = 8;
  localparam int Watchdog = 200000;

  // ==========================================================================
  // REFERENCE MODEL TYPES
  // ==========================================================================
  class params_c;
    int rule;  // 0 argmax, 1 first-to-threshold, 2 threshold-then-argmax, 3 binary logit
    bit spike_mode;
    int class_thr;  // signed 16
    bit [15:0] class_mask;
    int logit_thr;  // signed 16
    int latency;
  endclass

  class step_c;
    int     start;  // start cycle S
    int     dc;  // decision cycle
    int     win_seq;
    int     step;
    bit     last;
    bit     eos;
    int     pq_idx;
    longint t_end;
    bit     shed;
    int     shed_hits;
    int     masked_hits;
    int     v                       [CoreLanes];
    bit     spike                   [CoreLanes];
  endclass

  class dec_c;
    bit     trigger;
    longint t_end;
    int     latency;
    int     win_seq;
  endclass

  class rec_c;
    bit [63:0] bits;
    int        pq_idx;
  endclass

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic clk;
  logic rst_n;
  logic trigger;

  // The clock stops after the summary, so the run ends with the summary line.
  bit   running;

  initial begin
    clk = 1'b0;
    running = 1'b1;
    while (running) #5 clk = !clk;
  end

  cb_cfg_if cfg ();
  cb_readout_if #(.CoreLanes(CoreLanes)) ro ();
  cb_stat_if #(.NumCores(NumCores)) stat ();
  cb_decision_if dec ();
  cb_timer_if timer ();
  cb_axis_if axis ();

  cb_readout #(
      .CoreLanes(CoreLanes)
  ) u_readout (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ro   (ro),
      .err  (stat),
      .dec  (dec)
  );

  cb_trigger_out u_trigger_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .timer  (timer),
      .dec    (dec),
      .axis   (axis),
      .stat   (stat),
      .trigger(trigger)
  );

  // ==========================================================================
  // TESTBENCH STATE
  // ==========================================================================
  int cyc;
  int errors;
  int tests_passed;
  int tests_failed;
  int next_start;  // start cycle S of the next step
  longint last_t_end;  // real-time end of the last step built
  bit legal_timing;  // keep step ends at least MinPeriod apart
  longint now_offset;  // timer value minus cycle number
  int win_seq;
  params_c pq[PqDepth];
  step_c steps[$];
  bit [1:0] err_at[int];  // {parity, ded}
  bit [1:0] ded_halves;  // half rows of the next DED pulse, in turn 01, 10, 11
  int tready_mode;  // 0 high, 1 random, 2 low
  int tready_pct;
  bit tready_force[int];

  // expectations by cycle
  dec_c exp_dec[int];
  rec_c exp_rec[int];
  rec_c exp_push[int];
  bit exp_pin[int];  // value is the late flag
  bit exp_trig_drop[int];

  // model state
  int m_count[CoreLanes];
  bit m_decided;
  int m_result;
  int m_step;
  int m_shed;
  int m_masked;
  bit m_degraded;
  bit m_poisoned;
  bit m_err_pending;
  bit m_win_issued;
  bit m_win_late;
  longint m_pending[$];
  longint m_last_issue;
  bit [63:0] m_fifo[$];
  bit [63:0] m_records[int];  // by window sequence, for directed checks
  longint m_pins[int];  // pin cycle by window sequence
  int m_rec_dropped;
  int m_trig_dropped;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  function automatic void fail(string msg);
    errors++;
    if (errors < 40) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  function automatic int sat16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic int signed16(logic [15:0] bits);
    return int'($signed(bits));
  endfunction

  function automatic bit [63:0] pack_record(int result, int step, int shed, int masked, int seq,
                                            bit decided, bit early, bit issued, bit late,
                                            bit degraded, bit poisoned, bit eos, bit logit);
    bit [63:0] r;
    r = '0;
    r[15:0] = result[15:0];
    r[23:16] = step[7:0];
    r[35:24] = shed[11:0];
    r[47:36] = masked[11:0];
    r[55:48] = seq[7:0];
    r[56] = decided;
    r[57] = early;
    r[58] = issued;
    r[59] = late;
    r[60] = degraded;
    r[61] = poisoned;
    r[62] = eos;
    r[63] = logit;
    return r;
  endfunction

  function automatic win_params_t to_params(params_c p);
    win_params_t w;
    w                 = '0;
    w.rule            = rule_e'(p.rule[1:0]);
    w.ro_spike_mode   = p.spike_mode;
    w.class_thr       = p.class_thr[15:0];
    w.trig_class_mask = p.class_mask;
    w.trig_logit_thr  = p.logit_thr[15:0];
    w.trig_latency    = p.latency[TrigLatW-1:0];
    return w;
  endfunction

  function automatic params_c make_params(int rule, bit spike_mode, int class_thr,
                                          bit [15:0] class_mask, int logit_thr, int latency);
    params_c p = new();
    p.rule       = rule;
    p.spike_mode = spike_mode;
    p.class_thr  = class_thr;
    p.class_mask = class_mask;
    p.logit_thr  = logit_thr;
    p.latency    = latency;
    return p;
  endfunction

  task automatic set_pq(int idx, params_c p);
    pq[idx] = p;
    cfg.pq[idx] = to_params(p);
  endtask

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================
  function automatic void clear_window();
    foreach (m_count[i]) m_count[i] = 0;
    m_decided    = 0;
    m_shed       = 0;
    m_masked     = 0;
    m_degraded   = 0;
    m_poisoned   = 0;
    m_win_issued = 0;
    m_win_late   = 0;
  endfunction

  function automatic void model_reset();
    clear_window();
    m_result      = 0;
    m_step        = 0;
    m_err_pending = 0;
    m_pending.delete();
    m_last_issue = -1000000;
    m_fifo.delete();
    exp_dec.delete();
    exp_rec.delete();
    exp_push.delete();
    exp_pin.delete();
    exp_trig_drop.delete();
  endfunction

  // Trigger queue: issue cycle and drop decision at arrival.
  function automatic void model_trigger(int seq, longint e, longint t_end, int latency);
    longint arrival = e + 3;
    longint due = t_end + longint'(latency);
    longint issue;
    bit     late;
    while (m_pending.size() > 0 && m_pending[0] < arrival) void'(m_pending.pop_front());
    if (m_pending.size() == QueueDepth) begin
      exp_trig_drop[int'(arrival)] = 1'b1;
      m_trig_dropped++;
      return;
    end
    issue = arrival;
    if (m_last_issue + 1 > issue) issue = m_last_issue + 1;
    if (latency != 0 && due > issue) issue = due;
    late = latency != 0 && issue > due;
    m_pending.push_back(issue);
    m_last_issue = issue;
    exp_pin[int'(issue)] = late;
    m_pins[seq] = issue;
    m_win_issued = 1'b1;
    m_win_late = late;
  endfunction

  // One readout row in its decision cycle; returns the class values the rule uses.
  function automatic void model_step(step_c s, bit err_now, output int values[CoreLanes]);
    params_c p = pq[s.pq_idx];
    int      counts                  [CoreLanes];
    int      best;
    bit      over;
    int      logit;
    bit      decide;
    bit      trig;
    int      result;
    bit      is_logit;
    bit      step_poison;
    int      shed;
    int      masked;
    int      e = s.dc + 1;
    int      output_cycle = s.dc + 2;

    for (int i = 0; i < CoreLanes; i++) begin
      counts[i] = m_count[i] + int'(s.spike[i]);
      if (counts[i] > CountMax) counts[i] = CountMax;
      values[i] = p.spike_mode ? counts[i] : s.v[i];
    end

    best = 0;
    over = 0;
    for (int i = 0; i < CoreLanes; i++) begin
      if (values[i] > values[best]) best = i;
      if (values[i] >= p.class_thr) over = 1;
    end
    logit = sat16(values[1] - values[0]);

    decide = 0;
    result = best;
    trig = p.class_mask[best];
    is_logit = 0;
    case (p.rule)
      0: decide = s.last;
      1: decide = !m_decided && over;
      2: decide = s.last && over;
      default: begin
        decide = s.last;
        result = logit;
        is_logit = 1;
        trig = logit >= p.logit_thr;
      end
    endcase

    if (decide) begin
      dec_c d = new();
      d.trigger = trig;
      d.t_end = s.t_end;
      d.latency = p.latency;
      d.win_seq = s.win_seq;
      exp_dec[output_cycle] = d;
      if (trig) model_trigger(s.win_seq, longint'(e), s.t_end, p.latency);
    end

    step_poison = m_err_pending || err_now;
    m_err_pending = 0;
    shed = m_shed + s.shed_hits;
    if (shed > FieldMax) shed = FieldMax;
    masked = m_masked + s.masked_hits;
    if (masked > FieldMax) masked = FieldMax;

    if (s.last) begin
      rec_c r = new();
      rec_c full = new();
      bit   decided = m_decided || decide;
      int   rec_result = m_decided ? m_result : (decide ? result : 0);
      int   rec_step = m_decided ? m_step : s.step;
      r.bits = pack_record(
          rec_result,
          rec_step,
          shed,
          masked,
          s.win_seq,
          decided,
          m_decided,
          0,
          0,
          m_degraded || s.shed,
          m_poisoned || step_poison,
          s.eos,
          is_logit
      );
      r.pq_idx = s.pq_idx;
      exp_rec[output_cycle] = r;
      full.bits = r.bits;
      full.bits[58] = m_win_issued;
      full.bits[59] = m_win_late;
      full.pq_idx = s.pq_idx;
      exp_push[e+3] = full;
      m_records[s.win_seq] = full.bits;
      clear_window();
    end else begin
      foreach (m_count[i]) m_count[i] = counts[i];
      if (decide) begin
        m_decided = 1;
        m_result = result;
        m_step = s.step;
      end
      m_shed = shed;
      m_masked = masked;
      m_degraded = m_degraded || s.shed;
      m_poisoned = m_poisoned || step_poison;
    end
  endfunction

  // ==========================================================================
  // STIMULUS BUILDING
  // ==========================================================================
  // A step of the given length D; the real-time end lies backlog cycles before its start. Step
  // ends in real time are a step period apart, so a step that would end too early starts later.
  function automatic step_c new_step(int pq_idx, int step, bit last, int d, int backlog, int gap);
    step_c  s = new();
    longint t_end = longint'(next_start) - longint'(backlog);
    if (legal_timing && t_end < last_t_end + longint'(MinPeriod)) begin
      t_end = last_t_end + longint'(MinPeriod);
      next_start = int'(t_end) + backlog;
    end
    s.start = next_start;
    s.dc = next_start + d - 1;
    s.win_seq = win_seq;
    s.step = step;
    s.last = last;
    s.eos = 0;
    s.pq_idx = pq_idx;
    s.t_end = t_end;
    if (s.t_end < 0) s.t_end = 0;
    last_t_end = s.t_end;
    s.shed = 0;
    s.shed_hits = 0;
    s.masked_hits = 0;
    for (int i = 0; i < CoreLanes; i++) begin
      s.v[i] = signed16(16'($urandom));
      s.spike[i] = 0;
    end
    next_start = next_start + d + gap;
    return s;
  endfunction

  function automatic void end_window();
    win_seq = (win_seq + 1) % 256;
  endfunction

  // A window of random rows; spread sets the value range, a small one gives ties.
  function automatic void random_window(int pq_idx, int length, int spread, int backlog_max);
    bit eos = ($urandom_range(0, 3) == 0);
    int last = length - 1;
    if (eos) last = $urandom_range(0, length - 1);
    for (int t = 0; t <= last; t++) begin
      step_c s = new_step(
          pq_idx,
          t,
          t == last,
          $urandom_range(
              18, 60
          ),
          $urandom_range(
              0, backlog_max
          ),
          $urandom_range(
              0, 20)
      );
      s.eos = eos && t == last;
      for (int i = 0; i < CoreLanes; i++) begin
        s.v[i] = int'($urandom_range(0, 2 * spread)) - spread;
        s.spike[i] = $urandom_range(0, 2) == 0;
      end
      if ($urandom_range(0, 5) == 0) begin
        s.v[$urandom_range(0, CoreLanes-1)] = 32767;
        s.v[$urandom_range(0, CoreLanes-1)] = -32768;
      end
      if ($urandom_range(0, 7) == 0) begin
        s.shed = 1;
        s.shed_hits = $urandom_range(0, 3000);
      end
      s.masked_hits = $urandom_range(0, 1500);
      steps.push_back(s);
    end
    end_window();
  endfunction

  function automatic void random_errors(int count, int from, int to);
    for (int k = 0; k < count; k++) err_at[$urandom_range(from, to)] = 2'($urandom_range(1, 3));
  endfunction

  // ==========================================================================
  // CYCLE LOOP
  // ==========================================================================
  function automatic bit tready_for(int c);
    if (tready_force.exists(c)) begin
      bit forced = tready_force[c];
      tready_force.delete(c);
      return forced;
    end
    case (tready_mode)
      0: return 1'b1;
      1: return $urandom_range(0, 99) < tready_pct;
      default: return 1'b0;
    endcase
  endfunction

  task automatic check_outputs(bit ready);
    // decision
    if (exp_dec.exists(cyc)) begin
      dec_c d = exp_dec[cyc];
      if (!dec.dec_valid) fail("dec_valid missing");
      else if (dec.dec_trigger !== d.trigger || dec.dec_t_end !== 32'(d.t_end + now_offset) ||
               dec.dec_latency !== TrigLatW'(d.latency) || dec.dec_win_seq !== 8'(d.win_seq))
        fail($sformatf(
             "decision fields: trigger %0b t_end %0d latency %0d seq %0d",
             dec.dec_trigger,
             dec.dec_t_end,
             dec.dec_latency,
             dec.dec_win_seq
             ));
      exp_dec.delete(cyc);
    end else if (dec.dec_valid !== 1'b0) fail("unexpected dec_valid");

    // record from the readout
    if (exp_rec.exists(cyc)) begin
      if (!dec.rec_valid) fail("rec_valid missing");
      else if (64'(dec.rec) !== exp_rec[cyc].bits || dec.rec_pq_idx !== PqW'(exp_rec[cyc].pq_idx))
        fail($sformatf("readout record %h, expected %h", 64'(dec.rec), exp_rec[cyc].bits));
      exp_rec.delete(cyc);
    end else if (dec.rec_valid !== 1'b0) fail("unexpected rec_valid");

    // trigger pin
    if (exp_pin.exists(cyc)) begin
      if (trigger !== 1'b1 || stat.trig_issued !== 1'b1) fail("trigger missing");
      if (stat.trig_late !== exp_pin[cyc]) fail("trig_late status");
      exp_pin.delete(cyc);
    end else if (trigger !== 1'b0 || stat.trig_issued !== 1'b0 || stat.trig_late !== 1'b0)
      fail("unexpected trigger");
    if (stat.trig_dropped !== exp_trig_drop.exists(cyc)) fail("trig_dropped status");
    exp_trig_drop.delete(cyc);

    // stream
    if (axis.tvalid !== (m_fifo.size() > 0)) fail($sformatf("tvalid %b", axis.tvalid));
    if (m_fifo.size() > 0) begin
      if (axis.tdata !== m_fifo[0]) fail($sformatf("tdata %h, expected %h", axis.tdata, m_fifo[0]));
      if (axis.tlast !== 1'b1) fail("tlast low");
    end

    // record push into the FIFO; a pop in the same cycle does not make room
    if (exp_push.exists(cyc)) begin
      bit drop = m_fifo.size() == FifoDepth;
      if (cfg.rec_done !== 1'b1 || cfg.rec_pq_idx !== PqW'(exp_push[cyc].pq_idx))
        fail("rec_done missing");
      if (stat.rec_written !== !drop || stat.rec_dropped !== drop)
        fail($sformatf(
             "record written %b dropped %b, expected drop %b",
             stat.rec_written,
             stat.rec_dropped,
             drop
             ));
      if (stat.degraded !== (!drop && exp_push[cyc].bits[60])) fail("degraded status");
      if (m_fifo.size() > 0 && ready) void'(m_fifo.pop_front());
      if (drop) m_rec_dropped++;
      else m_fifo.push_back(exp_push[cyc].bits);
      exp_push.delete(cyc);
    end else begin
      if (cfg.rec_done !== 1'b0 || stat.rec_written !== 1'b0 || stat.rec_dropped !== 1'b0 ||
          stat.degraded !== 1'b0)
        fail("unexpected record status");
      if (m_fifo.size() > 0 && ready) void'(m_fifo.pop_front());
    end
  endtask

  task automatic drive_inputs(bit ready);
    bit [1:0] err_now;
    timer.now   = 32'(longint'(cyc) + now_offset);
    axis.tready = ready;
    err_now     = err_at.exists(cyc) ? err_at[cyc] : 2'b00;
    err_at.delete(cyc);
    stat.ded    = '0;
    stat.parity = '0;
    if (err_now[0]) begin
      ded_halves = (ded_halves == 2'b11) ? 2'b01 : ded_halves + 2'b01;
      stat.ded[$urandom_range(0, NumCores-1)] = ded_halves;
    end
    if (err_now[1]) stat.parity[$urandom_range(0, NumCores-1)] = 1'b1;

    if (steps.size() > 0 && steps[0].dc == cyc) begin
      step_c s = steps.pop_front();
      int values[CoreLanes];
      model_step(s, err_now != 2'b00, values);
      ro.ro_valid    = 1'b1;
      ro.win_seq     = 8'(s.win_seq);
      ro.step        = 8'(s.step);
      ro.last        = s.last;
      ro.eos         = s.eos;
      ro.pq_idx      = PqW'(s.pq_idx);
      ro.t_end       = 32'(s.t_end + now_offset);
      ro.shed_mode   = s.shed;
      ro.shed_hits   = 16'(s.shed_hits);
      ro.masked_hits = 16'(s.masked_hits);
      for (int i = 0; i < CoreLanes; i++) begin
        ro.ro_v[i]     = 16'(s.v[i]);
        ro.ro_spike[i] = s.spike[i];
      end
      #1;
      if (u_readout.mon_ro_valid !== 1'b1) fail("mon_ro_valid missing");
      for (int i = 0; i < CoreLanes; i++) begin
        if (signed16(u_readout.mon_ro_values[i]) !== values[i])
          fail($sformatf(
               "mon_ro_values[%0d] %0d, expected %0d",
               i,
               signed16(
                   u_readout.mon_ro_values[i]
               ),
               values[i]
               ));
      end
    end else begin
      if (steps.size() > 0 && steps[0].dc < cyc) fail("step schedule overlaps");
      if (err_now != 2'b00) m_err_pending = 1;
      // Inputs other than ro_valid carry noise between rows. The sequencer holds the
      // parameter-set index from the step's start on, and so does the testbench.
      ro.ro_valid = 1'b0;
      ro.win_seq  = 8'($urandom);
      ro.step     = 8'($urandom);
      ro.last     = 1'($urandom);
      ro.eos      = 1'($urandom);
      if (steps.size() > 0 && steps[0].start <= cyc) ro.pq_idx = PqW'(steps[0].pq_idx);
      else ro.pq_idx = PqW'($urandom);
      ro.t_end       = $urandom;
      ro.shed_mode   = 1'($urandom);
      ro.shed_hits   = 16'($urandom);
      ro.masked_hits = 16'($urandom);
      for (int i = 0; i < CoreLanes; i++) begin
        ro.ro_v[i]     = 16'($urandom);
        ro.ro_spike[i] = 1'($urandom);
      end
      #1;
      if (u_readout.mon_ro_valid !== 1'b0) fail("unexpected mon_ro_valid");
    end
  endtask

  task automatic run_cycle();
    bit ready = tready_for(cyc);
    check_outputs(ready);
    drive_inputs(ready);
    @(negedge clk);
    cyc++;
  endtask

  function automatic bit pending_work();
    if (steps.size() > 0 || m_fifo.size() > 0) return 1;
    if (exp_dec.num() > 0 || exp_rec.num() > 0 || exp_push.num() > 0) return 1;
    if (exp_pin.num() > 0 || exp_trig_drop.num() > 0) return 1;
    return 0;
  endfunction

  // Runs until every expected event has been seen; the stream is opened once no record is left
  // to push, so a held tready cannot stall the run.
  task automatic run_until_idle();
    int start = cyc;
    while (pending_work()) begin
      if (steps.size() == 0 && exp_push.num() == 0 && tready_force.num() == 0) tready_mode = 0;
      run_cycle();
      if (cyc - start > Watchdog) begin
        fail("watchdog");
        return;
      end
    end
    repeat (4) run_cycle();
    if (err_at.num() > 0) fail("error pulses left unused");
  endtask

  task automatic begin_test();
    errors = 0;
    next_start = cyc + 40;
    tready_mode = 0;
    tready_pct = 100;
    tready_force.delete();
    m_records.delete();
    m_pins.delete();
    m_rec_dropped  = 0;
    m_trig_dropped = 0;
  endtask

  task automatic end_test(string name);
    run_until_idle();
    if (errors == 0) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
  endtask

  // Directed expectations on the model itself.
  function automatic void expect_record(int seq, int result, int step, bit decided, bit early);
    bit [63:0] r;
    if (!m_records.exists(seq)) begin
      fail($sformatf("no record for window %0d", seq));
      return;
    end
    r = m_records[seq];
    if (r[15:0] !== result[15:0] || r[23:16] !== step[7:0] || r[56] !== decided || r[57] !== early)
      fail($sformatf(
           "window %0d record %h: result %0d step %0d decided %b early %b expected",
           seq,
           r,
           result,
           step,
           decided,
           early
           ));
  endfunction

  function automatic void expect_flags(int seq, bit issued, bit late, bit degraded, bit poisoned,
                                       bit eos);
    bit [63:0] r = m_records[seq];
    if (r[58] !== issued || r[59] !== late || r[60] !== degraded || r[61] !== poisoned ||
        r[62] !== eos)
      fail(
          $sformatf(
          "window %0d flags %b, expected %b", seq, r[62:58], {eos, poisoned, degraded, late, issued}
          ));
  endfunction

  function automatic void expect_pin(int seq, longint cycle);
    if (!m_pins.exists(seq) || m_pins[seq] != cycle)
      fail($sformatf("window %0d trigger expected in cycle %0d", seq, cycle));
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================
  // One-step window with explicit class values.
  function automatic step_c row_window(int pq_idx, int v[CoreLanes], int d, int backlog);
    step_c s = new_step(pq_idx, 0, 1, d, backlog, 10);
    foreach (v[i]) s.v[i] = v[i];
    steps.push_back(s);
    end_window();
    return s;
  endfunction

  task automatic test_argmax_membrane();
    int    v     [CoreLanes];
    int    first;
    step_c s;
    begin_test();
    set_pq(0, make_params(0, 0, 4096, 16'hffff, 0, 0));
    first = win_seq;

    // tie between index 1 and the last index
    foreach (v[i]) v[i] = -100 + i;
    v[1] = 1000;
    v[CoreLanes-1] = 1000;
    void'(row_window(0, v, 20, 0));

    // all equal
    foreach (v[i]) v[i] = -7;
    void'(row_window(0, v, 20, 0));

    // all negative, maximum at the last index
    foreach (v[i]) v[i] = -32768 + i;
    void'(row_window(0, v, 20, 0));

    // three steps, only the last one counts
    for (int t = 0; t < 3; t++) begin
      s = new_step(0, t, t == 2, 25, 0, 5);
      foreach (s.v[i]) s.v[i] = (t == 2) ? -i : 30000 * (i == 0 ? 1 : 0);
      s.v[2] = (t == 2) ? 5 : -5;
      steps.push_back(s);
    end
    end_window();

    for (int k = 0; k < 12; k++) random_window(0, $urandom_range(1, 5), 3, 200);
    for (int k = 0; k < 6; k++) random_window(0, $urandom_range(1, 5), 32767, 200);
    run_until_idle();

    expect_record(first, 1, 0, 1, 0);
    expect_record(first + 1, 0, 0, 1, 0);
    expect_record(first + 2, CoreLanes - 1, 0, 1, 0);
    expect_record(first + 3, 2, 2, 1, 0);
    end_test("argmax_membrane");
  endtask

  task automatic test_argmax_spike();
    int    first;
    step_c s;
    begin_test();
    set_pq(1, make_params(0, 1, 4096, 16'hffff, 0, 0));
    first = win_seq;

    // class 2 and class 3 both reach three spikes, the lower index wins
    for (int t = 0; t < 6; t++) begin
      s = new_step(1, t, t == 5, 20, 0, 0);
      s.spike[2] = t < 3;
      s.spike[3] = t >= 3;
      steps.push_back(s);
    end
    end_window();

    // counts start from zero in the next window
    s = new_step(1, 0, 0, 20, 0, 0);
    s.spike[3] = 1;
    steps.push_back(s);
    s = new_step(1, 1, 1, 20, 0, 0);
    steps.push_back(s);
    end_window();

    for (int k = 0; k < 10; k++) random_window(1, $urandom_range(1, 12), 3, 100);
    run_until_idle();
    expect_record(first, 2, 5, 1, 0);
    expect_record(first + 1, 3, 1, 1, 0);
    end_test("argmax_spike");
  endtask

  task automatic test_first_to_threshold();
    int    first;
    int    early_dc;
    step_c s;
    begin_test();
    set_pq(2, make_params(1, 0, 500, 16'h0002, 0, 0));
    set_pq(3, make_params(1, 1, 2, 16'hffff, 0, 0));
    first = win_seq;

    // early decision in step 1, later steps do not change it
    for (int t = 0; t < 5; t++) begin
      s = new_step(2, t, t == 4, 24, 0, 0);
      foreach (s.v[i]) s.v[i] = 0;
      if (t == 1) begin
        early_dc = s.dc;
        s.v[3]   = 600;
        s.v[1]   = 700;
      end
      if (t >= 2) s.v[0] = 30000;
      steps.push_back(s);
    end
    end_window();

    // threshold reached exactly, in the last step
    for (int t = 0; t < 3; t++) begin
      s = new_step(2, t, t == 2, 24, 0, 0);
      foreach (s.v[i]) s.v[i] = 499;
      if (t == 2) s.v[3] = 500;
      steps.push_back(s);
    end
    end_window();

    // never reached
    for (int t = 0; t < 4; t++) begin
      s = new_step(2, t, t == 3, 24, 0, 0);
      foreach (s.v[i]) s.v[i] = 499 - i;
      steps.push_back(s);
    end
    end_window();

    // tie above the threshold
    for (int t = 0; t < 2; t++) begin
      s = new_step(2, t, t == 1, 24, 0, 0);
      foreach (s.v[i]) s.v[i] = 0;
      s.v[2] = 800;
      s.v[CoreLanes-1] = 800;
      steps.push_back(s);
    end
    end_window();

    // spike counts reach two in step 2
    for (int t = 0; t < 4; t++) begin
      s = new_step(3, t, t == 3, 24, 0, 0);
      s.spike[1] = t == 0 || t == 2;
      s.spike[2] = t == 1 || t == 2;
      steps.push_back(s);
    end
    end_window();

    for (int k = 0; k < 10; k++) random_window(2, $urandom_range(1, 8), 600, 100);
    for (int k = 0; k < 10; k++) random_window(3, $urandom_range(1, 8), 3, 100);
    run_until_idle();

    expect_record(first, 1, 1, 1, 1);
    expect_pin(first, longint'(early_dc) + 4);
    expect_record(first + 1, 3, 2, 1, 0);
    expect_record(first + 2, 0, 3, 0, 0);
    expect_record(first + 3, 2, 0, 1, 1);
    expect_record(first + 4, 1, 2, 1, 1);
    expect_flags(first, 1, 0, 0, 0, 0);
    expect_flags(first + 1, 0, 0, 0, 0, 0);
    end_test("first_to_threshold");
  endtask

  task automatic test_threshold_argmax();
    int v[CoreLanes];
    int first;
    begin_test();
    set_pq(0, make_params(2, 0, 1000, 16'hffff, 0, 0));
    set_pq(1, make_params(2, 0, -100, 16'hffff, 0, 0));
    set_pq(2, make_params(2, 1, 3, 16'hffff, 0, 0));
    first = win_seq;

    foreach (v[i]) v[i] = 999;
    void'(row_window(0, v, 20, 0));
    v[2] = 1000;
    void'(row_window(0, v, 20, 0));
    foreach (v[i]) v[i] = -200;
    v[1] = -100;
    void'(row_window(1, v, 20, 0));
    v[1] = -101;
    void'(row_window(1, v, 20, 0));

    for (int k = 0; k < 8; k++) random_window(0, $urandom_range(1, 4), 1100, 100);
    for (int k = 0; k < 8; k++) random_window(2, $urandom_range(1, 10), 3, 100);
    run_until_idle();

    expect_record(first, 0, 0, 0, 0);
    expect_record(first + 1, 2, 0, 1, 0);
    expect_record(first + 2, 1, 0, 1, 0);
    expect_record(first + 3, 0, 0, 0, 0);
    end_test("threshold_argmax");
  endtask

  task automatic test_binary_logit();
    int v[CoreLanes];
    int first;
    begin_test();
    set_pq(0, make_params(3, 0, 0, 16'h0000, 0, 0));
    set_pq(1, make_params(3, 1, 0, 16'h0000, -1, 0));
    first = win_seq;

    foreach (v[i]) v[i] = 0;
    v[1] = 32767;
    v[0] = -32768;
    void'(row_window(0, v, 20, 0));
    v[1] = -32768;
    v[0] = 32767;
    void'(row_window(0, v, 20, 0));
    v[1] = 100;
    v[0] = 300;
    void'(row_window(0, v, 20, 0));
    v[1] = 300;
    v[0] = 300;
    void'(row_window(0, v, 20, 0));

    for (int k = 0; k < 8; k++) random_window(0, $urandom_range(1, 4), 32767, 100);
    for (int k = 0; k < 8; k++) random_window(1, $urandom_range(1, 10), 3, 100);
    run_until_idle();

    expect_record(first, 32767, 0, 1, 0);
    expect_record(first + 1, -32768, 0, 1, 0);
    expect_record(first + 2, -200, 0, 1, 0);
    expect_record(first + 3, 0, 0, 1, 0);
    expect_flags(first, 1, 0, 0, 0, 0);
    expect_flags(first + 1, 0, 0, 0, 0, 0);
    expect_flags(first + 3, 1, 0, 0, 0, 0);
    end_test("binary_logit");
  endtask

  task automatic test_window_flags();
    int    first;
    int    random_from;
    step_c s;
    int    dc_last;
    begin_test();
    set_pq(0, make_params(0, 0, 0, 16'hffff, 0, 0));
    first = win_seq;

    // eos in step 1 of a window, degraded by a shed step, shed hits saturate
    for (int t = 0; t < 2; t++) begin
      s = new_step(0, t, t == 1, 30, 0, 0);
      s.eos = t == 1;
      s.shed = t == 0;
      s.shed_hits = 3000;
      s.masked_hits = 65535;
      steps.push_back(s);
    end
    end_window();

    // an error in the middle of a window poisons it
    for (int t = 0; t < 3; t++) begin
      s = new_step(0, t, t == 2, 30, 0, 0);
      if (t == 1) err_at[s.dc-10] = 2'b01;
      steps.push_back(s);
    end
    end_window();

    // an error in a window's last decision cycle belongs to that window
    s = new_step(0, 0, 1, 30, 0, 0);
    err_at[s.dc] = 2'b10;
    steps.push_back(s);
    end_window();
    s = new_step(0, 0, 1, 30, 0, 0);
    steps.push_back(s);
    end_window();

    // an error between windows belongs to the next one
    s = new_step(0, 0, 1, 30, 0, 10);
    dc_last = s.dc;
    steps.push_back(s);
    end_window();
    err_at[dc_last+5] = 2'b11;
    s = new_step(0, 0, 1, 30, 0, 0);
    steps.push_back(s);
    end_window();

    random_from = next_start;
    for (int k = 0; k < 12; k++) random_window(0, $urandom_range(1, 6), 100, 100);
    random_errors(20, random_from, next_start - 100);
    run_until_idle();

    expect_flags(first, 1, 0, 1, 0, 1);
    if (m_records[first][35:24] !== 12'd4095 || m_records[first][47:36] !== 12'd4095)
      fail("saturated hit counts");
    expect_flags(first + 1, 1, 0, 0, 1, 0);
    expect_flags(first + 2, 1, 0, 0, 1, 0);
    expect_flags(first + 3, 1, 0, 0, 0, 0);
    expect_flags(first + 4, 1, 0, 0, 0, 0);
    expect_flags(first + 5, 1, 0, 0, 1, 0);
    end_test("window_flags");
  endtask

  task automatic test_trigger_latency();
    int    v     [CoreLanes];
    int    first;
    step_c s     [        8];
    begin_test();
    set_pq(0, make_params(0, 0, 0, 16'hffff, 0, 0));
    set_pq(1, make_params(0, 0, 0, 16'hffff, 0, 1));
    set_pq(2, make_params(0, 0, 0, 16'hffff, 0, 50));
    set_pq(3, make_params(0, 0, 0, 16'hffff, 0, 1023));
    first = win_seq;
    foreach (v[i]) v[i] = i;

    s[0] = row_window(0, v, 20, 0);  // pin at E + 3
    s[1] = row_window(1, v, 20, 0);  // due long past, late
    s[2] = row_window(2, v, 20, 0);  // due after arrival
    s[3] = row_window(2, v, 20, 40);  // due before arrival, late
    s[4] = row_window(3, v, 20, 0);  // due far ahead

    // back-to-back: equal due cycles push the second one a cycle later
    next_start = next_start + 2000;
    s[5] = row_window(3, v, 18, 0);
    s[6] = row_window(3, v, 18, 0);
    s[6].t_end = s[5].t_end;
    s[7] = row_window(0, v, 18, 0);
    run_until_idle();

    expect_pin(first, longint'(s[0].dc) + 4);
    expect_pin(first + 1, longint'(s[1].dc) + 4);
    expect_pin(first + 2, s[2].t_end + 50);
    expect_pin(first + 3, longint'(s[3].dc) + 4);
    expect_pin(first + 4, s[4].t_end + 1023);
    expect_pin(first + 5, s[5].t_end + 1023);
    expect_pin(first + 6, s[5].t_end + 1024);
    expect_pin(first + 7, s[5].t_end + 1025);
    expect_flags(first, 1, 0, 0, 0, 0);
    expect_flags(first + 1, 1, 1, 0, 0, 0);
    expect_flags(first + 2, 1, 0, 0, 0, 0);
    expect_flags(first + 3, 1, 1, 0, 0, 0);
    expect_flags(first + 5, 1, 0, 0, 0, 0);
    expect_flags(first + 6, 1, 1, 0, 0, 0);
    expect_flags(first + 7, 1, 0, 0, 0, 0);
    end_test("trigger_latency");
  endtask

  // A step that starts as the one before ends, in real time a shortest period after it.
  function automatic step_c back_to_back_step(int pq_idx, int step, bit last);
    step_c s = new_step(pq_idx, step, last, 18, next_start - int'(last_t_end) - MinPeriod, 0);
    foreach (s.v[i]) s.v[i] = 0;
    steps.push_back(s);
    return s;
  endfunction

  // Every window uses another parameter set than the one before, and the values of each first
  // step give another outcome under the previous set.
  task automatic test_param_change();
    int    first;
    step_c s;
    step_c w1_last;
    int    earliest_end;
    begin_test();
    set_pq(0, make_params(1, 0, 400, 16'h0008, 0, 30));
    set_pq(1, make_params(2, 1, 2, 16'h0002, 0, 700));
    set_pq(2, make_params(3, 0, 0, 16'h0000, 100, 5));
    set_pq(3, make_params(0, 0, 32767, 16'h0000, 0, 1023));
    first = win_seq;
    // a backlog of seven steps, worked off by 54 cycles a step
    earliest_end = next_start - MinPeriod - 378;
    if (last_t_end < longint'(earliest_end)) last_t_end = longint'(earliest_end);
    next_start = int'(last_t_end) + MinPeriod + 378;

    // first-to-threshold, early in step 0
    s = back_to_back_step(0, 0, 0);
    s.v[3] = 450;
    s = back_to_back_step(0, 1, 1);
    s.v[2] = 1000;
    end_window();

    // spike counts against threshold 2, membranes that would decide under set 0
    s = back_to_back_step(1, 0, 0);
    s.v[3] = 450;
    s.spike[1] = 1;
    w1_last = back_to_back_step(1, 1, 1);
    w1_last.v[3] = 450;
    w1_last.spike[1] = 1;
    w1_last.spike[2] = 1;
    end_window();

    // binary logit of 200 against 100
    s = back_to_back_step(2, 0, 1);
    s.v[1] = 300;
    s.v[0] = 100;
    s.spike[0] = 1;
    s.spike[1] = 1;
    end_window();

    // argmax without a trigger class
    s = back_to_back_step(3, 0, 1);
    s.v[2] = 50;
    s.v[1] = 40;
    end_window();

    // just below the threshold of set 0
    s = back_to_back_step(0, 0, 1);
    s.v[3] = 399;
    end_window();

    // one spike per class stays below the threshold of set 1
    s = back_to_back_step(1, 0, 1);
    s.v[3] = 450;
    s.spike[0] = 1;
    s.spike[3] = 1;
    end_window();
    run_until_idle();

    expect_record(first, 3, 0, 1, 1);
    expect_record(first + 1, 1, 1, 1, 0);
    expect_record(first + 2, 200, 0, 1, 0);
    expect_record(first + 3, 2, 0, 1, 0);
    expect_record(first + 4, 0, 0, 0, 0);
    expect_record(first + 5, 0, 0, 0, 0);
    expect_pin(first + 1, w1_last.t_end + 700);
    expect_flags(first, 1, 1, 0, 0, 0);
    expect_flags(first + 1, 1, 0, 0, 0, 0);
    expect_flags(first + 2, 1, 1, 0, 0, 0);
    expect_flags(first + 3, 0, 0, 0, 0, 0);
    end_test("param_change");
  endtask

  // The drop path is reached only by decisions closer together than the specification allows,
  // so these tests turn off the bound that the checker holds the queue to.
  task automatic limits_off();
    legal_timing = 0;
    $assertoff(0, cb_out_tb.u_trigger_out.u_out_chk.a_queue_no_overflow);
  endtask

  task automatic limits_on();
    legal_timing = 1;
    $asserton(0, cb_out_tb.u_trigger_out.u_out_chk.a_queue_no_overflow);
  endtask

  task automatic test_trigger_queue_full();
    int    v [CoreLanes];
    step_c s;
    begin_test();
    limits_off();
    set_pq(3, make_params(0, 0, 0, 16'hffff, 0, 1023));
    foreach (v[i]) v[i] = i;
    for (int k = 0; k < 70; k++) begin
      s = row_window(3, v, 18, 0);
      s.t_end = longint'(s.dc);
    end
    // once the queue has drained, decisions issue again
    next_start = next_start + 2000;
    for (int k = 0; k < 4; k++) void'(row_window(3, v, 18, 0));
    run_until_idle();
    if (m_trig_dropped == 0) fail("no trigger dropped");
    end_test("trigger_queue_full");
    limits_on();
  endtask

  // A full queue, the oldest trigger issuing in the cycle before (offset 1) or in the arrival
  // cycle (offset 0) of the next decision.
  task automatic queue_boundary(int offset);
    int     v    [   CoreLanes];
    step_c  s    [QueueDepth+1];
    longint base;
    foreach (v[i]) v[i] = i;
    for (int k = 0; k <= QueueDepth; k++) s[k] = row_window(3, v, 18, 0);
    base = longint'(s[QueueDepth].dc) + 4 - longint'(offset);
    for (int k = 0; k <= QueueDepth; k++) s[k].t_end = base + longint'(k) - 1023;
    run_until_idle();
    if (offset == 0) begin
      if (m_trig_dropped != 1) fail("decision meeting a full queue not dropped");
      expect_flags(s[QueueDepth].win_seq, 0, 0, 0, 0, 0);
    end else begin
      if (m_trig_dropped != 0) fail("decision dropped although an entry left");
      expect_pin(s[QueueDepth].win_seq, base + longint'(QueueDepth));
    end
  endtask

  task automatic test_trigger_queue_boundary();
    begin_test();
    limits_off();
    set_pq(3, make_params(0, 0, 0, 16'hffff, 0, 1023));
    queue_boundary(1);
    begin_test_round();
    queue_boundary(0);
    end_test("trigger_queue_boundary");
    limits_on();
  endtask

  // The most triggers the limits allow: one-step windows a shortest period apart, each decided
  // 18 cycles after its end, all due 1023 cycles after their step or waiting behind one that is.
  task automatic queue_worst_case(bit chain);
    int     v           [   CoreLanes];
    step_c  s           [QueueDepth+1];
    longint first_issue;
    foreach (v[i]) v[i] = i;
    for (int k = 0; k <= QueueDepth; k++) begin
      s[k] = row_window((chain && k > 0) ? 1 : 3, v, 18, 0);
    end
    first_issue = s[0].t_end + 1023;
    if (longint'(s[QueueDepth-1].dc) + 4 >= first_issue)
      fail("the last queued decision does not arrive while the first is pending");
    if (longint'(s[QueueDepth].dc) + 4 <= first_issue)
      fail("one decision more than the queue arrives while the first is pending");
    run_until_idle();
    if (m_trig_dropped != 0) fail("decision dropped within the limits");
    for (int k = 0; k <= QueueDepth; k++) begin
      expect_pin(s[k].win_seq, chain ? first_issue + longint'(k) : s[k].t_end + 1023);
    end
  endtask

  task automatic test_trigger_queue_worst_case();
    begin_test();
    set_pq(3, make_params(0, 0, 0, 16'hffff, 0, 1023));
    set_pq(1, make_params(0, 0, 0, 16'hffff, 0, 0));
    queue_worst_case(0);
    begin_test_round();
    queue_worst_case(1);
    end_test("trigger_queue_worst_case");
  endtask

  task automatic test_record_fifo_full();
    int    v[CoreLanes];
    step_c s;
    begin_test();
    set_pq(0, make_params(0, 0, 0, 16'hffff, 0, 0));
    foreach (v[i]) v[i] = i;
    tready_mode = 2;

    // the ninth record meets a full FIFO while a record leaves, the tenth fills it again
    for (int k = 0; k < 12; k++) begin
      s = row_window(0, v, 20, 0);
      if (k == 8) tready_force[s.dc+4] = 1'b1;
    end
    run_until_idle();
    if (m_rec_dropped != 3) fail($sformatf("%0d records dropped, expected 3", m_rec_dropped));
    end_test("record_fifo_full");
  endtask

  task automatic test_random();
    begin_test();
    for (int round = 0; round < 4; round++) begin
      int latencies[4] = '{0, 1, 50, 1023};
      int random_from = next_start;
      for (int k = 0; k < PqDepth; k++) begin
        set_pq(k, make_params(
               $urandom_range(
                   0, 3
               ),
               1'($urandom),
               int'($urandom_range(
                   0, 1200
               )) - 200,
               16'($urandom),
               int'($urandom_range(
                   0, 400
               )) - 200,
               latencies[$urandom_range(
                   0, 3)]
               ));
      end
      tready_mode = 1;
      tready_pct  = 30 + 20 * round;
      for (int k = 0; k < 25; k++) begin
        random_window($urandom_range(0, PqDepth - 1), $urandom_range(1, 8), ($urandom_range(0, 1
                      ) == 1) ? 4 : 1500, 1500);
      end
      random_errors(15, random_from, next_start - 100);
      run_until_idle();
      begin_test_round();
    end
    end_test("random");
  endtask

  task automatic begin_test_round();
    next_start = cyc + 40;
  endtask  // The timer wraps while triggers are pending.
  task automatic test_time_wrap();
    begin_test();
    now_offset = (longint'(1) << 32) - longint'(next_start) - 1500;
    set_pq(0, make_params(0, 0, 0, 16'hffff, 0, 0));
    set_pq(1, make_params(1, 0, 0, 16'hffff, 0, 1));
    set_pq(2, make_params(2, 1, 1, 16'hffff, 0, 50));
    set_pq(3, make_params(0, 0, 0, 16'hffff, 0, 1023));
    tready_mode = 1;
    tready_pct  = 50;
    for (int k = 0; k < 40; k++) begin
      random_window($urandom_range(0, PqDepth - 1), $urandom_range(1, 3), 1000, 300);
    end
    run_until_idle();
    if (m_pins.num() < 20) fail("too few triggers around the wrap");
    end_test("time_wrap");
    now_offset = 0;
  endtask

  task automatic test_reset_in_traffic();
    int v[CoreLanes];
    int first;
    begin_test();
    set_pq(0, make_params(1, 1, 2, 16'hffff, 0, 1023));
    set_pq(1, make_params(0, 0, 0, 16'hffff, 0, 50));
    foreach (v[i]) v[i] = i;

    // a window half done, triggers pending and records waiting
    tready_mode = 2;
    for (int k = 0; k < 3; k++) void'(row_window(1, v, 20, 0));
    for (int t = 0; t < 4; t++) begin
      step_c s = new_step(0, t, t == 3, 20, 0, 0);
      s.spike[1] = 1;
      steps.push_back(s);
    end
    end_window();
    while (steps.size() > 1) run_cycle();

    rst_n = 1'b0;
    ro.ro_valid = 1'b0;
    steps.delete();
    err_at.delete();
    model_reset();
    repeat (2) begin
      @(negedge clk);
      cyc++;
      if (axis.tvalid !== 1'b0 || trigger !== 1'b0 || dec.dec_valid !== 1'b0 ||
          dec.rec_valid !== 1'b0)
        fail("outputs active in reset");
    end
    rst_n = 1'b1;
    @(negedge clk);
    cyc++;

    // the next window starts from zero counts
    begin_test_round();
    tready_mode = 0;
    first = win_seq;
    for (int t = 0; t < 2; t++) begin
      step_c s = new_step(0, t, t == 1, 20, 0, 0);
      s.spike[3] = 1;
      s.spike[1] = t == 1;
      steps.push_back(s);
    end
    end_window();
    run_until_idle();
    expect_record(first, 3, 1, 1, 0);
    end_test("reset_in_traffic");
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    int seed;
    rst_n = 1'b0;
    seed  = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("cb_out_tb CoreLanes=%0d seed=%0d", CoreLanes, seed);

    cfg.init_busy = 1'b0;
    cfg.paused = 1'b0;
    cfg.glob = '0;
    cfg.stuck_clear = '0;
    for (int k = 0; k < PqDepth; k++) set_pq(k, make_params(0, 0, 0, 16'hffff, 0, 0));
    axis.tready = 1'b0;
    timer.now = '0;
    stat.ded = '0;
    stat.parity = '0;
    ded_halves = 2'b00;
    ro.ro_valid = 1'b0;
    win_seq = 0;
    now_offset = 0;
    last_t_end = -longint'(MinPeriod);
    legal_timing = 1;
    tests_passed = 0;
    tests_failed = 0;
    model_reset();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    cyc = 0;

    test_argmax_membrane();
    test_argmax_spike();
    test_first_to_threshold();
    test_threshold_argmax();
    test_binary_logit();
    test_window_flags();
    test_trigger_latency();
    test_param_change();
    test_trigger_queue_full();
    test_trigger_queue_boundary();
    test_trigger_queue_worst_case();
    test_record_fifo_full();
    test_random();
    test_time_wrap();
    test_reset_in_traffic();

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    running = 1'b0;
  end

endmodule
