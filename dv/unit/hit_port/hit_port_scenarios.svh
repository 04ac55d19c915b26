// Directed and random scenarios of the hit port testbench, included in tb_hit_port.

function automatic int other_port();
  return (Port + 1) % NumPorts;
endfunction

// ============================================================================
// RESET AND INIT
// ============================================================================
task automatic sc_reset_init();
  logic [TblDataW-1:0] rdata;
  bit acked;
  int waited;
  scenario = "reset_and_init";
  errors = 0;
  backpressure = 0;
  set_masking(48, 8, 128, 32);

  // Table read already requested in the last reset cycle, so it is seen in cycle 0
  @(negedge clk);
  rst_n = 1'b0;
  wait_cycles(2);
  tbl.req = 1'b1;
  tbl.we = 1'b0;
  tbl.sel = TblChannel;
  tbl.index = TblIdxW'(Port * ChPerPort + 3);
  wait_cycles(1);
  rst_n = 1'b1;
  send(0, 3, 0, 100);
  waited = 0;
  do begin
    @(negedge clk);
    waited++;
  end while (!tbl.ack[Port] && waited < 8);
  if (!tbl.ack[Port] || cyc != 1) fail("read issued in cycle 0 not acknowledged in cycle 1");
  if (tbl.rdata[Port][ChEnableBit] || tbl.rdata[Port][ChMappedBit]) begin
    fail("channel enabled or mapped after reset");
  end
  tbl.req = 1'b0;

  // Ready stays low through init and rises in the cycle after it
  wait_until(InitCycles + 4);
  if (accept_cycles.size() != 1 || accept_cycles[0] != InitCycles + 1) begin
    fail($sformatf(
         "first hit accepted in cycle %0d", accept_cycles.size() > 0 ? accept_cycles[0] : -1));
  end

  // A channel of another port is not acknowledged and leaves this port's table alone
  load_table();
  tbl_access(1, other_port() * ChPerPort + 2, channel_word(9, 9, 9, 1, 1), rdata, acked);
  if (acked) fail("write to another port's channel acknowledged");
  for (int ch = 0; ch < ChPerPort; ch += 7) check_channel(ch);
  check_channel(2);
  check_channel(ChPerPort - 1);
  check_channel(ChPerPort - 2);
  finish();
endtask

// Two hits on channels ch and ch + 1, accepted in cycles c - 1 and c
task automatic boundary_pair(int c, int tag, int ch, int ts, int amp);
  wait_until(c - 2);
  send(tag, ch, ts, amp);
  wait_cycles(1);
  send(tag, ch + 1, ts, amp);
  while (hit_queue.size() > 0) wait_cycles(1);
  if (accept_cycles[$-1] != c - 1 || accept_cycles[$] != c) begin
    fail($sformatf(
         "boundary hits accepted in cycles %0d and %0d, not %0d and %0d",
         accept_cycles[$-1],
         accept_cycles[$],
         c - 1,
         c
         ));
  end
endtask

// ============================================================================
// REJECTION REASONS
// ============================================================================
task automatic sc_rejections();
  int t0;
  start("rejections");
  open_window(3, 4, 64, 32, t0);
  send(3, 5, 0, 49);  // in the window_start cycle the table entry is not visible yet
  wait_until(step_at(t0, 64, 0));
  if (accept_cycles[$] != t0)
    fail($sformatf("hit accepted in cycle %0d, not %0d", accept_cycles[$], t0));
  send(3, 5, 0, 50);
  hit_queue.push_back(make_hit(3, Port * ChPerPort + 5, 0, 51, 1));  // parity
  hit_queue.push_back(make_hit(3, other_port() * ChPerPort + 5, 0, 50));  // range
  hit_queue.push_back(make_hit(3, other_port() * ChPerPort + 5, 0, 50, 1));  // parity first
  hit_queue.push_back(make_hit(9, Port * ChPerPort + 5, 0, 50));  // tag never opened
  send(3, 5, 4, 50);  // beyond the last step
  send(3, 5, 700, 50);
  send(3, 5, 1, 50);  // step not started
  send(3, 5, 0, 50);  // duplicate
  send(3, 5, 0, 52);
  send(3, 5, 0, 52);  // duplicate of the previous hit
  send(3, 5, 0, 50);  // equal to an older hit only
  send(3, 6, 0, 5);  // eff equal to threshold
  send(3, 6, 0, 6);
  send(3, ChPerPort - 1, 0, 90);  // disabled
  send(3, ChPerPort - 2, 0, 90);  // unmapped

  // Step 1 starts in cycle t0 + 64; its timer seal is visible from cycle t0 + 160
  boundary_pair(t0 + 64, 3, 9, 1, 80);
  wait_until(step_at(t0, 64, 1));
  send(3, 7, 1, 80);
  send(3, 7, 0, 81);  // already sealed by a later hit
  boundary_pair(t0 + 160, 3, 11, 1, 82);

  wait_until(step_at(t0, 64, 2, 40));
  send(3, 8, 1, 70);  // sealed by the timer
  send(3, 8, 2, 70);
  send(3, 8, 3, 70);  // step not started
  finish();
endtask

// ============================================================================
// PILE-UP AND SATURATION
// ============================================================================
task automatic sc_pileup();
  int t0;
  start("pileup");
  open_window(4, 2, 64, 16, t0);
  wait_until(step_at(t0, 64, 0));
  for (int i = 0; i < 40; i++) begin
    send(4, 10, 0, 30 + i);
    if (i % 8 == 0) send(4, 11, 0, 10 + i / 4);
  end
  send(4, 12, 0, 4);
  send(4, 12, 0, 5);
  send(4, 13, 0, 200);
  wait_until(step_at(t0, 64, 1));
  send(4, 10, 1, 2);
  send(4, 10, 1, 255);
  send(4, 10, 1, 254);
  send(4, 10, 1, 254);
  finish();
endtask

// ============================================================================
// BACK-TO-BACK WINDOWS WITH STRAGGLERS
// ============================================================================
task automatic sc_back_to_back();
  int ta;
  int tb;
  int tc;
  int td;
  start("back_to_back");
  open_window(1, 2, 64, 96, ta);
  wait_until(step_at(ta, 64, 0));
  send(1, 4, 0, 40);
  send(1, 5, 0, 41);
  wait_until(step_at(ta, 64, 1));
  send(1, 4, 1, 42);

  // B opens at the end of A, while A's steps are still inside the latency
  wait_until(ta + 128 - 1);
  open_window(2, 1, 64, 96, tb);
  wait_until(tb + 2);
  send(1, 6, 0, 43);  // before the port's open step
  send(1, 6, 1, 44);  // on time for A's last step
  send(2, 4, 0, 45);  // seals A's last step on this port
  send(1, 7, 1, 46);  // now late
  send(2, 5, 0, 47);

  // One-step windows back to back, both stamped with step 0
  wait_until(tb + 64 - 1);
  open_window(3, 1, 64, 96, tc);
  wait_until(tc + 2);
  send(2, 8, 0, 48);  // B straggler on time
  send(3, 8, 0, 48);  // same channel, step and amplitude in a new window
  send(2, 9, 0, 49);  // late
  send(3, 4, 0, 50);

  // Tag 1 again once A is dead: an equal hit is no duplicate in the new window
  wait_until(ta + 128 + 96 + 10);
  open_window(1, 1, 64, 20, td);
  wait_until(td + 2);
  send(1, 4, 0, 40);
  send(1, 4, 0, 40);  // duplicate within the new window
  finish();
endtask

// ============================================================================
// SEVERAL STEPS SEALED AT ONCE
// ============================================================================
task automatic sc_multi_seal();
  int tw;
  int tx;
  int ty;
  start("multi_seal");

  // A hit five steps ahead seals steps 0 to 4 together
  open_window(5, 8, 64, 1000, tw);
  wait_until(step_at(tw, 64, 0));
  send(5, 14, 0, 60);
  send(5, 15, 0, 61);
  wait_until(step_at(tw, 64, 5));
  send(5, 14, 5, 62);
  wait_until(step_at(tw, 64, 7));
  send(5, 16, 7, 63);

  // The timer passes four steps in one cycle: Y's seals wait for X's long latency
  wait_until(tw + 512 - 1);
  open_window(6, 1, 64, 1023, tx);
  wait_until(tx + 2);
  send(6, 17, 0, 64);
  wait_until(tx + 64 - 1);
  open_window(7, 3, 64, 0, ty);
  finish();
endtask

// ============================================================================
// AUTO MASK AND RELEASE
// ============================================================================
task automatic sc_mask_release();
  int t0;
  start("mask_release");
  set_masking(6, 2, 70, 255);
  open_window(8, 100, 64, 8, t0);
  for (int s = 0; s < 100; s++) begin
    wait_until(step_at(t0, 64, s));
    if (s < 8 || s >= 76) send(8, 20, s, 100);
    if (s < 21 || s >= 83) send(8, 21, s, 100);
    if (s % 9 == 0) send(8, 22, s, 90);
    // Every step around the release, so a release that comes too early is seen
    if (s == 5 || s == 6 || (s >= 70 && s <= 76) || s == 83 || s == 84) begin
      wait_until(step_at(t0, 64, s, 40));
      check_channel_state();
    end
  end
  finish();
endtask

// ============================================================================
// MASK RELEASE DURING A BURST
// ============================================================================
task automatic sc_release_burst();
  int t0;
  start("release_during_burst");
  set_masking(4, 1, 8, 255);
  open_window(10, 80, 64, 40, t0);
  for (int s = 0; s < 80; s++) begin
    wait_until(step_at(t0, 64, s));
    if (s < 4) send(10, 30, s, 100);

    // Below-threshold hits keep the history empty until the release at step 66
    if (s >= 60 && s < 67) begin
      for (int i = 0; i < 12; i++) send(10, 30, s, 3 + i % 2);
    end
    if (s >= 67 && s < 76) begin
      for (int i = 0; i < 12; i++) begin
        send(10, 30, s, (i % 3 == 0) ? 3 + i % 2 : 50 + i);
        if (i % 4 == 1) send(10, 31, s, 70 + i);
      end
    end
  end
  finish();
endtask

// ============================================================================
// STUCK CHANNEL AND SOFTWARE CLEAR
// ============================================================================
task automatic sc_stuck();
  int t0;
  start("stuck");
  set_masking(48, 8, 128, 5);
  open_window(11, 20, 64, 8, t0);
  for (int s = 0; s < 20; s++) begin
    wait_until(step_at(t0, 64, s));
    send(11, 40, s, 77);
    send(11, 40, s, 90);  // only the first hit of a step counts
    send(11, 41, s, 60 + s % 2);
    if (s % 4 != 3) send(11, 42, s, 33);
    if (s == 6) begin
      wait_until(step_at(t0, 64, s, 40));
      check_channel_state();
    end
    if (s == 10) begin
      wait_until(step_at(t0, 64, s, 40));
      clear_request[Port*ChPerPort+40] = 1'b1;
      wait_cycles(4);
      check_channel_state();
    end
  end
  finish();
endtask

// ============================================================================
// STUCK CLEAR AROUND A SEAL
// ============================================================================
// Every channel repeats one amplitude and is stuck-masked again two updates after a clear.
// Channel k is cleared once, at step 3 + 3k, with its APB write one cycle before, in or after
// the cycle that seals the step before: a timer seal for cases 0 to 2, a hit seal for 3 to 5.
// The write is taken one cycle ahead of the clear pulse that the testbench drives.
task automatic sc_clear_meets_seal();
  localparam int Period = 64;
  localparam int Latency = 20;
  localparam int Length = 22;
  int t0;
  int hit_seals[$];
  start("stuck_clear_meets_seal");
  set_masking(48, 8, 128, 2);
  open_window(15, Length, Period, Latency, t0);
  for (int s = 0; s < Length; s++) begin
    int test_case;
    int seal_cycle;
    int send_cycle;
    int clear_cycle;
    test_case = (s >= 3 && s % 3 == 0) ? s / 3 - 1 : -1;

    // The first hit of the step seals the step before, or the timer has sealed it already
    if (test_case >= 3) begin
      send_cycle = t0 + s * Period + 2;
      seal_cycle = send_cycle + 1;
      hit_seals.push_back(seal_cycle);
    end else begin
      seal_cycle = t0 + s * Period + Latency;
      send_cycle = seal_cycle + 5;
    end
    clear_cycle = seal_cycle + test_case % 3 - 1;

    if (test_case >= 0 && clear_cycle <= send_cycle) begin
      wait_until(clear_cycle);
      clear_request[Port*ChPerPort+test_case] = 1'b1;
    end
    wait_until(send_cycle);
    for (int ch = 0; ch < 6; ch++) send(15, ch, s, 100 + ch);
    if (test_case >= 0 && clear_cycle > send_cycle) begin
      wait_until(clear_cycle);
      clear_request[Port*ChPerPort+test_case] = 1'b1;
    end
  end
  while (hit_queue.size() > 0) wait_cycles(1);
  foreach (hit_seals[i]) begin
    int found[$];
    found = accept_cycles.find_first with (item == hit_seals[i]);
    if (found.size() == 0) fail($sformatf("no hit accepted in cycle %0d", hit_seals[i]));
  end
  finish();
endtask

// Clears at random cycles while the sample stream stalls and the conditioner lags the seals
task automatic sc_clear_random();
  bit traffic_done;
  start("stuck_clear_random");
  backpressure = 50;
  set_masking(5, 2, 6, 1);
  traffic_done = 0;
  fork
    begin
      random_traffic(16, 7, 50);
      traffic_done = 1;
    end
    while (!traffic_done) begin
      int pick;
      wait_cycles($urandom_range(40, 1));
      pick = $urandom_range(3);
      clear_request[Port*ChPerPort+(pick == 0 ? 3 : pick == 1 ? 9 : $urandom_range(ChPerPort-1))]
          = 1'b1;
    end
  join
  finish();
endtask

// ============================================================================
// DENSE STEP
// ============================================================================
task automatic sc_dense();
  int t0;
  int first;
  start("dense_step");
  open_window(12, 2, 64, 64, t0);
  for (int s = 0; s < 2; s++) begin
    wait_until(step_at(t0, 64, s));
    first = accept_cycles.size();
    for (int ch = 0; ch < ChPerPort; ch++) send(12, ch, s, 100 + s);
    while (hit_queue.size() > 0) wait_cycles(1);
    if (accept_cycles[$] - accept_cycles[first] != ChPerPort - 1) begin
      fail($sformatf(
           "step %0d: %0d hits took %0d cycles",
           s,
           ChPerPort,
           accept_cycles[$] - accept_cycles[first] + 1
           ));
    end
  end
  finish();
endtask

// ============================================================================
// RANDOM TRAFFIC
// ============================================================================
task automatic random_traffic(int num_windows, int first_tag, int rate);
  logic [31:0] last_word;
  last_word = '0;
  for (int w = 0; w < num_windows; w++) begin
    int t0;
    int length;
    int period;
    int latency;
    int tag;
    int t_stop;
    int eos_at;
    length = $urandom_range(6, 1);
    period = $urandom_range(100, 64);
    latency = $urandom_range(150, 0);
    tag = (first_tag + w) % NumTags;
    eos_at = ($urandom_range(99) < 20) ? $urandom_range(length * period - 1, 0) : -1;
    open_window(tag, length, period, latency, t0);
    t_stop = t0 + length * period;
    wait_cycles(1);
    while (cyc < t_stop) begin
      if (eos_at >= 0 && cyc == t0 + eos_at) begin
        request_eos();
        t_stop = t0 + period * ((cyc + 1 - t0) / period + 1);
      end
      if ($urandom_range(99) < rate) begin
        int kind;
        int step_now;
        int ts;
        int channel;
        kind = $urandom_range(99);
        step_now = (cyc - t0) / period;
        ts = step_now;
        if (kind < 10 && step_now > 0) ts = step_now - 1;
        else if (kind < 13) ts = $urandom_range(length, 0);
        channel = Port * ChPerPort + $urandom_range(ChPerPort - 1);
        if (kind >= 95) channel = other_port() * ChPerPort + $urandom_range(ChPerPort - 1);
        if (kind >= 90 && kind < 93) hit_queue.push_back(last_word);
        else begin
          last_word = make_hit(
              tag,
              channel,
              ts,
              (kind % 2 == 0) ? $urandom_range(
                  255
              ) : $urandom_range(
                  20
              ),
              kind >= 93 && kind < 95
          );
          hit_queue.push_back(last_word);
        end
        // Hot channels feed the rate counters and the stuck detector
        if (kind < 4) send(tag, 3, step_now, 120);
        if (kind >= 4 && kind < 6) send(tag, 9, step_now, $urandom_range(255, 100));
      end
      wait_cycles(1);
    end
    wait_cycles($urandom_range(20));
  end
endtask

task automatic sc_random(string name, int bp);
  start(name);
  backpressure = bp;
  set_masking(5, 2, 6, 4);
  random_traffic(24, 0, 40);
  finish();
endtask

// ============================================================================
// RESET IN MID-TRAFFIC
// ============================================================================
task automatic sc_reset_traffic();
  start("reset_in_traffic");
  backpressure = 20;
  set_masking(5, 2, 6, 4);
  random_traffic(3, 0, 60);
  for (int i = 0; i < 20; i++) send(0, i, 0, 10);
  do_reset();
  wait_until(InitCycles + 2);
  load_table();
  random_traffic(4, 5, 60);
  finish();
endtask

// ============================================================================
// FULL-RATE INPUT ACROSS A MULTI-STEP SEAL AND A STALLED SAMPLE STREAM
// ============================================================================
task automatic sc_jump();
  int t0;
  start("jump_at_full_rate");
  open_window(13, 10, 64, 1000, t0);
  wait_until(step_at(t0, 64, 0));
  for (int ch = 0; ch < 40; ch++) send(13, ch, 0, 120);
  wait_until(step_at(t0, 64, 6));
  for (int i = 0; i < 60; i++) send(13, i % ChPerPort, 6, 60 + i % 7);
  finish();
endtask

task automatic sc_stall();
  int t0;
  start("sample_stall");
  backpressure = 90;
  open_window(14, 4, 64, 32, t0);
  for (int s = 0; s < 4; s++) begin
    wait_until(step_at(t0, 64, s));
    for (int ch = 0; ch < ChPerPort; ch++) send(14, ch, s, 100 + s);
  end
  finish();
endtask

// ============================================================================
// LONGEST READY LOW RUN WITHOUT A SAMPLE STALL
// ============================================================================
// Every channel is hit in step a, then in step a + 6, then hits of step a + 6 + jump follow at
// full rate. The wait for the seals ahead of step a + 6 fills the FIFO, so the step a + 6 hits
// leave a full FIFO behind them, which then waits for the flush of a + 6 and jump - 1 seal
// updates of empty steps. The run then lasts ChPerPort + 8 + 3 * max(0, jump - 2) cycles.
task automatic ready_low_run(int tag, int t0, int first, int jump);
  int expected;
  wait_until(step_at(t0, 64, first + 6 + jump));
  low_run_max = 0;
  for (int ch = 0; ch < ChPerPort; ch++) send(tag, ch, first, 100);
  for (int ch = 0; ch < ChPerPort; ch++) send(tag, ch, first + 6, 110);
  for (int i = 0; i < 60; i++) send(tag, i, first + 6 + jump, 120 + i % 5);
  while (hit_queue.size() > 0) wait_cycles(1);
  wait_cycles(ChPerPort + 40);
  expected = ChPerPort + 8 + 3 * (jump > 2 ? jump - 2 : 0);
  if (low_run_max != expected) begin
    fail($sformatf(
         "jump of %0d steps: hit_ready low for up to %0d cycles, bound %0d",
         jump,
         low_run_max,
         expected
         ));
  end
endtask

task automatic sc_ready_low_bound();
  int t0;
  start("ready_low_bound");
  write_channel(ChPerPort - 2, 0, 4, 5, 1, 1);
  write_channel(ChPerPort - 1, 0, 4, 6, 1, 1);
  open_window(16, 21, 64, 1000, t0);
  ready_low_run(16, t0, 0, 2);
  ready_low_run(16, t0, 9, 5);
  finish();
endtask

// ============================================================================
// STUCK CLEARS BEYOND FOUR PENDING SEAL UPDATES
// ============================================================================
// Channels 0 to 4 are stuck-masked after step 1. From step 2 on the sample stream is held, so
// the flush of step 2 cannot finish and the conditioner applies no update after that of step 2
// while the timer seals steps 3 to 7. Clears for the updates of steps 3, 4, 5 and 6 fill the
// queue, the clear of channel 4 for step 7 joins the entry of step 6, and that of channel 1 for
// step 8 moves the same entry on to step 8. Hits of steps 7 and 8 wait in the FIFO and show
// by their masking which update took the clears.
task automatic sc_clear_limit();
  localparam int Period = 64;
  localparam int Latency = 20;
  localparam int Length = 11;
  localparam int Tag = 17;
  localparam int FirstData = 5;
  int t0;
  start("stuck_clear_limit");
  set_masking(48, 8, 128, 2);
  write_channel(FirstData + 1, 0, 4, 7, 1, 1);
  open_window(Tag, Length, Period, Latency, t0);
  for (int s = 0; s < 3; s++) begin
    wait_until(step_at(t0, Period, s));
    for (int ch = 0; ch < FirstData; ch++) send(Tag, ch, s, 100 + ch);
  end
  send(Tag, FirstData, 2, 150);
  send(Tag, FirstData + 1, 2, 151);

  // Hold the stream before the timer seals step 2, and the model once that flush is stuck
  wait_until(step_at(t0, Period, 2, 62));
  backpressure = 100;
  wait_until(step_at(t0, Period, 3, 30));
  if (!smp.valid || smp.ready || smp.data.kind != SmpData || int'(smp.data.gsn) != 2) begin
    fail("the sample stream does not hold a sample of step 2");
  end
  model.cond_hold = 1;

  // Clears after the timer seals of steps 2 to 5
  for (int s = 3; s <= 6; s++) begin
    wait_until(step_at(t0, Period, s, 40));
    clear_request[Port*ChPerPort+s-3] = 1'b1;
  end
  wait_until(step_at(t0, Period, 7, 30));
  send(Tag, 3, 7, 103);
  wait_cycles(5);
  clear_request[Port*ChPerPort+4] = 1'b1;
  wait_until(step_at(t0, Period, 8, 30));
  send(Tag, 3, 8, 103);
  send(Tag, 4, 8, 104);
  send(Tag, 0, 8, 100);
  wait_cycles(5);
  clear_request[Port*ChPerPort+1] = 1'b1;

  wait_until(step_at(t0, Period, 8, 50));
  if (dut.u_conditioner.u_hit_conditioner_chk.limit_merges != 2) begin
    fail($sformatf(
         "%0d clears merged at a full queue, expected 2",
         dut.u_conditioner.u_hit_conditioner_chk.limit_merges
         ));
  end
  backpressure = 0;
  model.cond_hold = 0;
  model.cond_run();

  for (int s = 9; s < Length; s++) begin
    wait_until(step_at(t0, Period, s));
    for (int ch = 0; ch < FirstData; ch++) send(Tag, ch, s, 100 + ch);
  end
  finish();
endtask

// ============================================================================
// MASKING SETTINGS AROUND A SEAL
// ============================================================================
typedef enum int {
  PlanHit,
  PlanBurst,
  PlanSettings,
  PlanHold,
  PlanClear,
  PlanLag,
  PlanCheck
} plan_action_e;

typedef struct {
  int cycle;
  plan_action_e action;
  int step;
  int count;
  mask_settings_t value;
} plan_event_t;

task automatic apply_settings(mask_settings_t value);
  set_masking(value.mask_on, value.mask_off, value.release_steps, value.stuck_steps);
endtask

function automatic plan_event_t plan_at(int cycle, plan_action_e action, int step = 0,
                                         int count = 0);
  plan_event_t item;
  item.cycle = cycle;
  item.action = action;
  item.step = step;
  item.count = count;
  item.value = '{0, 0, 0, 0};
  return item;
endfunction

// Settings between the pulses of one case and during them. Only the one field of the kind
// differs, and the pulse value changes the probe's mask in the update that uses it.
function automatic void pulse_settings(int kind, int index, output mask_settings_t idle,
                                       output mask_settings_t pulse);
  case (kind)
    0: idle = '{(index % 2 == 1) ? 100 : 0, 127, 2, 0};
    1: idle = '{1, 0, 1, 0};
    2: idle = '{1, 127, 1000, 0};
    default: idle = '{0, 127, 1, (index % 2 == 1) ? 255 : 0};
  endcase
  pulse = idle;
  case (kind)
    0: pulse.mask_on = 1;
    1: pulse.mask_off = 127;
    2: pulse.release_steps = 1;
    default: pulse.stuck_steps = 1;
  endcase
endfunction

// One probe channel is hit once in every step. Each case changes one setting to its pulse
// value with a write one cycle before, in or after the cycle that seals step g, and writes
// the idle value back before the seal of g + 1 (short pulse) or of g + 2 (long pulse).
// A timer seal or the probe hit of step g + 1 seals g. Mode 0 keeps the conditioner up with
// its ingest. In mode 1 the sample stream is held from just before the seal of g - lag until
// 40 cycles after that of g. In mode 2 the window's latency is 1000, and the probe hits of
// steps g - lag + 1 to g + 1 come in consecutive cycles, each sealing the step before.
// The stuck kind clears the probe after each pulse.
task automatic settings_cases(string name, int kind, int mode);
  localparam int Period = 64;
  localparam int Probe = 1;
  localparam int Cases = 12;
  int latency;
  int length;
  int t0;
  int base;
  int seal_cycles[$];
  int hit_offset[$];
  bit in_burst[$];
  plan_event_t plan[$];
  mask_settings_t idle;
  mask_settings_t pulse;
  int fewest;
  int most;

  start(name);
  fewest = 1000;
  most = 0;
  latency = (mode == 2) ? 1000 : 40;
  pulse_settings(kind, 0, idle, pulse);
  apply_settings(idle);

  // Plan with cycles counted from the window start
  base = 2;
  for (int i = 0; i < Cases; i++) begin
    int timing;
    bit hit_seal;
    bit long_pulse;
    int lag;
    int g;
    int seal_at;
    int revert_at;
    plan_event_t item;
    timing = i % 3 - 1;
    hit_seal = (mode == 2) || ((i / 3) % 2 == 1);
    long_pulse = (i / 6) % 2 == 1;
    lag = (mode == 0) ? 0 : i % 6 + 1;
    g = base + lag;
    while (hit_offset.size() < g + 4) begin
      hit_offset.push_back(hit_seal ? 2 : 44);
      in_burst.push_back(0);
    end
    seal_at = hit_seal ? (g + 1) * Period + 3 : (g + 1) * Period + latency;
    if (hit_seal) seal_cycles.push_back(seal_at);

    pulse_settings(kind, i, idle, pulse);
    item = plan_at(base * Period + 10, PlanSettings);
    item.value = idle;
    plan.push_back(item);
    item = plan_at(seal_at + timing, PlanSettings);
    item.value = pulse;
    plan.push_back(item);
    revert_at = seal_at + 30 + (long_pulse ? Period : 0);
    item = plan_at(revert_at, PlanSettings);
    item.value = idle;
    plan.push_back(item);
    if (kind == 3) plan.push_back(plan_at(revert_at + 5, PlanClear));

    if (mode == 1) begin
      plan.push_back(plan_at(seal_at - lag * Period - 2, PlanHold, 0, 100));
      plan.push_back(plan_at(seal_at + 40, PlanHold, 0, 0));
    end
    if (mode == 2) begin
      for (int s = g - lag + 1; s <= g + 1; s++) in_burst[s] = 1;
      plan.push_back(plan_at(seal_at - lag - 1, PlanBurst, g - lag + 1, lag + 1));
    end
    plan.push_back(plan_at(seal_at + 1, PlanLag, g, lag));
    plan.push_back(plan_at((g + 3) * Period + 30, PlanCheck));
    base = g + 4;
  end
  hit_offset.push_back(2);
  in_burst.push_back(0);
  length = hit_offset.size();
  for (int s = 0; s < length; s++) begin
    if (!in_burst[s]) plan.push_back(plan_at(s * Period + hit_offset[s], PlanHit, s, 1));
  end
  plan.sort() with (item.cycle * 8 + int'(item.action));

  open_window(20, length, Period, latency, t0);
  foreach (plan[i]) begin
    wait_until(t0 + plan[i].cycle);
    case (plan[i].action)
      PlanHit: send(20, Probe, plan[i].step, 100);
      PlanBurst: for (int s = 0; s < plan[i].count; s++) send(20, Probe, plan[i].step + s, 100);
      PlanSettings: apply_settings(plan[i].value);
      PlanHold: backpressure = plan[i].count;
      PlanClear: clear_request[Port*ChPerPort+Probe] = 1'b1;
      PlanLag: begin
        int pending;
        // Updates sealed but surely not applied, because the token before them has not left
        pending = plan[i].step - model.last_token - 1;
        if (pending < fewest) fewest = pending;
        if (pending > most) most = pending;
        if (mode == 1 && !(smp.valid && !smp.ready &&
                           int'(smp.data.gsn) == plan[i].step - plan[i].count)) begin
          fail($sformatf("sample stream not held in the flush of step %0d",
                         plan[i].step - plan[i].count));
        end
      end
      default: check_channel_state();
    endcase
  end
  $display("%s: %0d to %0d updates pending after the seal of step g", name, fewest, most);
  while (hit_queue.size() > 0) wait_cycles(1);
  foreach (seal_cycles[i]) begin
    int found[$];
    found = accept_cycles.find_first with (item == t0 + seal_cycles[i]);
    if (found.size() == 0) fail($sformatf("no hit accepted in cycle %0d", t0 + seal_cycles[i]));
  end
  if (model.n_timestamp != 0) fail($sformatf("%0d probe hits came late", model.n_timestamp));
  finish();
endtask

// ============================================================================
// SETTINGS CHANGES BEYOND FOUR PENDING SEAL UPDATES
// ============================================================================
// Channels 1 and 2 are hit in every step and channel 3 from step 3 on, channel 2 always with
// one amplitude. The sample stream is held before step 2 is sealed, so the conditioner applies
// no update after that of step 2. In step 9 hits of steps 3 to 8 come four cycles apart, each
// sealing the step before, and settings S1 to S6 follow the seals of steps 2 to 7. The stream
// is released after that, because the ingest FIFO is then nearly full. S1 to S4
// fill the entries of steps 3 to 6, S5 takes the entry of S4 to step 7, and S6 takes it on to
// step 8, so the updates of steps 5 to 7 all use S3. With S4 at step 6 or S5 at step 7,
// channel 1 would be released, channel 2 stuck-masked and channel 3 left unmasked.
task automatic sc_settings_limit();
  localparam int Period = 64;
  localparam int Tag = 21;
  localparam int Length = 12;
  mask_settings_t chain[6];
  int t0;
  int burst;
  start("settings_limit");
  set_masking(0, 127, 1, 0);
  chain[0] = '{4, 4, 1, 0};
  chain[1] = '{4, 4, 2, 0};
  chain[2] = '{4, 6, 3, 0};
  chain[3] = '{0, 127, 3, 7};
  chain[4] = '{0, 127, 1, 8};
  chain[5] = '{1, 9, 5, 9};
  open_window(Tag, Length, Period, 1000, t0);
  for (int s = 0; s < 3; s++) begin
    wait_until(step_at(t0, Period, s));
    send(Tag, 1, s, 100 + s % 2);
    send(Tag, 2, s, 90);
  end
  wait_until(step_at(t0, Period, 2, 20));
  backpressure = 100;

  burst = step_at(t0, Period, 9);
  for (int s = 3; s <= 8; s++) begin
    wait_until(burst + 4 * (s - 3));
    send(Tag, 1, s, 100 + s % 2);
    send(Tag, 2, s, 90);
    send(Tag, 3, s, 70 + s % 2);
    wait_cycles(2);
    apply_settings(chain[s-3]);
  end
  wait_cycles(20);
  for (int s = 3; s <= 8; s++) begin
    int found[$];
    found = accept_cycles.find_first with (item == burst + 4 * (s - 3) + 1);
    if (found.size() == 0) fail($sformatf("hit of step %0d not accepted in its cycle", s));
  end
  if (model.settings_merges != 2) begin
    fail($sformatf("%0d settings changes met four held updates, expected 2",
                   model.settings_merges));
  end
  backpressure = 0;

  for (int s = 9; s < Length; s++) begin
    wait_until(step_at(t0, Period, s));
    send(Tag, 1, s, 100 + s % 2);
    send(Tag, 2, s, 90);
    send(Tag, 3, s, 70 + s % 2);
  end
  finish();
endtask

// ============================================================================
// RANDOM SETTINGS CHANGES UNDER STALLS
// ============================================================================
// A change or clear whose place in the four entries hangs on the one update that may or may
// not have been applied is skipped, because its outcome cannot be predicted.
task automatic sc_settings_random();
  bit traffic_done;
  int skipped;
  int changes;
  start("settings_random");
  backpressure = 50;
  set_masking(3, 1, 2, 2);
  traffic_done = 0;
  skipped = 0;
  changes = 0;
  fork
    begin
      random_traffic(20, 9, 50);
      traffic_done = 1;
    end
    while (!traffic_done) begin
      wait_cycles($urandom_range(12, 1));
      if (model.settings_risky()) begin
        skipped++;
      end else begin
        changes++;
        set_masking($urandom_range(3) == 0 ? 0 : $urandom_range(5, 1),
                    $urandom_range(3) == 0 ? 127 : $urandom_range(3),
                    $urandom_range(3) == 0 ? 0 : $urandom_range(6, 1),
                    $urandom_range(3) == 0 ? 0 : $urandom_range(4, 1));
      end
      if ($urandom_range(7) == 0 && !model.clear_risky()) begin
        clear_request[Port*ChPerPort+($urandom_range(1) == 0 ? 3 : $urandom_range(ChPerPort-1))]
            = 1'b1;
      end
    end
    while (!traffic_done) begin
      backpressure = 100;
      wait_cycles($urandom_range(400, 60));
      backpressure = $urandom_range(60);
      wait_cycles($urandom_range(300, 30));
    end
  join
  $display("settings_random: %0d changes, %0d skipped", changes, skipped);
  finish();
endtask

task automatic run_scenarios();
  string kind_names[4] = '{"mask_on", "mask_off", "release_steps", "stuck_steps"};
  string mode_names[3] = '{"keep_up", "stalled", "late_hits"};
  sc_reset_init();
  sc_rejections();
  sc_pileup();
  sc_back_to_back();
  sc_multi_seal();
  sc_mask_release();
  sc_release_burst();
  sc_stuck();
  sc_clear_meets_seal();
  sc_clear_random();
  sc_clear_limit();
  sc_dense();
  sc_jump();
  sc_stall();
  sc_ready_low_bound();
  sc_random("random", 0);
  sc_random("random_backpressure", 40);
  sc_reset_traffic();
  sc_settings_limit();
  for (int kind = 0; kind < 4; kind++) begin
    for (int mode = 0; mode < 3; mode++) begin
      settings_cases({"settings_", kind_names[kind], "_", mode_names[mode]}, kind, mode);
    end
  end
  sc_settings_random();
endtask
