    // ========================================================================
    // WINDOW START AGAINST ITS PIN CYCLE
    // ========================================================================
    localparam int StartLead = 16;  // cycles from now to the earliest pin of a new case
    localparam int StartFreeDelay = 800;  // keeps four entries allocated past their COMMITs
    localparam int StartQuietCycles = 18;  // D of a step without events

    typedef struct {
      int pin;
      int steps;  // steps the window must run, 0 when the start must be refused
      bit eos;
      string what;
    } start_case_t;

    typedef struct {
      int pin;
      int cycle;
      bit [15:0] addr;
      bit [31:0] data;
      string what;
    } start_meet_t;

    start_case_t start_cases[$];
    start_meet_t start_meets[$];
    int start_eos[$];  // eos pin cycles

    // Earliest pin whose start cycle is the first free one, at least StartLead cycles ahead
    function int start_pin();
      int pin = next_window - 1;
      if (pin < vif.next_cycle + StartLead) pin = vif.next_cycle + StartLead;
      return pin;
    endfunction

    // One start pin. An accepted start gets the shower hits of the steps it must run, from its
    // start cycle on, and a refused one gets none.
    function int start_window(int pin, int steps, string what, bit eos = 0, bit quiet = 0);
      start_case_t entry;
      int tag = timing.window_start(pin);
      entry.pin = pin;
      entry.steps = steps;
      entry.eos = eos;
      entry.what = what;
      start_cases.push_back(entry);
      if (steps == 0) return tag;

      shower.centre = (shower.centre + 37) % num_channels();
      for (int s = 0; s < steps && !quiet; s++) begin
        hit_t hits[$];
        shower.step_hits(s, steps, hits);
        queue_hits(hits, tag, pin + 1 + s * period);
      end
      next_window = pin + 1 + steps * period;
      if (next_window + hit_latency > stim_end) stim_end = next_window + hit_latency;
      return tag;
    endfunction

    function void start_eos_pin(int cycle);
      timing.end_of_sequence(cycle);
      start_eos.push_back(cycle);
    endfunction

    // Write that completes in the pin cycle plus offset
    task start_write(int pin, int offset, bit [15:0] addr, bit [31:0] data, string what);
      start_meet_t meet;
      meet.pin = pin;
      meet.cycle = pin + offset;
      meet.addr = addr;
      meet.data = data;
      meet.what = what;
      start_meets.push_back(meet);
      write_at(pin + offset, addr, data);
    endtask

    function string pin_offset(int offset);
      if (offset == 0) return "S";
      return $sformatf("S%s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
    endfunction

    function int start_accepted_count();
      int count = 0;
      foreach (start_cases[i]) if (start_cases[i].steps > 0) count++;
      return count;
    endfunction

    // WIN_OPENED and WIN_REFUSED some cycles after the last start cycle so far. The counters
    // carry no exact event cycle, so the reads wait well past the three-cycle counter lag.
    task start_verdict(string what);
      bit [31:0] opened;
      bit [31:0] refused;
      int accepted = start_accepted_count();
      wait_until(start_cases[$].pin + 1 + 8);
      apb.get(counter_addr("WIN_OPENED"), opened);
      apb.get(counter_addr("WIN_REFUSED"), refused);
      check(opened == accepted && refused == start_cases.size() - accepted, $sformatf(
            "%s: WIN_OPENED %0d WIN_REFUSED %0d, expected %0d and %0d", what, opened, refused,
            accepted, start_cases.size() - accepted));
    endtask

    // The log must hold the line, read with a trailing space so a cycle matches whole
    function bit start_logged(string prefix);
      foreach (stim_lines[i]) begin
        string line = {stim_lines[i], " "};
        if (line.len() >= prefix.len() && line.substr(0, prefix.len() - 1) == prefix) return 1;
      end
      return 0;
    endfunction

    // ========================================================================
    // CHECKS
    // ========================================================================
    // Every pin, eos and write of the segment sits in its planned cycle of the stimulus log
    function void start_log_checks();
      foreach (start_cases[i]) begin
        check(start_logged($sformatf("WS %0d ", start_cases[i].pin)), $sformatf(
              "%s: no window_start logged in cycle %0d", start_cases[i].what, start_cases[i].pin));
      end
      foreach (start_eos[i]) begin
        check(start_logged($sformatf("EOS %0d ", start_eos[i])), $sformatf(
              "no eos logged in cycle %0d", start_eos[i]));
      end
      foreach (start_meets[i]) begin
        start_meet_t meet = start_meets[i];
        bit seen = start_logged($sformatf("APB %0d W %04h %08h 0 ", meet.cycle, meet.addr,
                                          meet.data));
        check(seen && start_logged($sformatf("WS %0d ", meet.pin)), $sformatf(
              "%s: write of 0x%03h in cycle %0d and pin in cycle %0d not both logged", meet.what,
              meet.addr, meet.cycle, meet.pin));
        $display("MEET %s: write of 0x%03h completes in %s with the pin in S = %0d", meet.what,
                 meet.addr, pin_offset(meet.cycle - meet.pin), meet.pin);
      end
    endfunction

    // Records in window order, each with the decision step of its own last step (argmax) and
    // the eos flag. The last step shows which parameter entry the window ran on, because the
    // entries of these tests differ in LENGTH.
    function void start_record_checks();
      int window = 0;
      foreach (start_cases[i]) begin
        bit [63:0] rec;
        start_case_t entry = start_cases[i];
        if (entry.steps == 0) continue;
        if (window >= obs_rec.size()) begin
          tb_error($sformatf("%s: no record for window %0d", entry.what, window));
          return;
        end
        void'($sscanf(obs_rec[window], "%h", rec));
        check(rec[55:48] == 8'(window) && rec[23:16] == 8'(entry.steps - 1) &&
              rec[62] == entry.eos && rec[56], $sformatf(
              "%s: record %0d has window %0d, decision step %0d, eos %0d, decided %0d, expected window %0d, step %0d, eos %0d",
              entry.what, window, rec[55:48], rec[23:16], rec[62], rec[56], window,
              entry.steps - 1, entry.eos));
        window++;
      end
      check(obs_rec.size() == window, $sformatf(
            "%0d records for %0d accepted starts", obs_rec.size(), window));
    endfunction

    // Checks of a segment, made before a reset clears its logs
    task start_segment_checks(string what);
      wait_records(start_accepted_count());
      start_verdict(what);
      start_log_checks();
      start_record_checks();
    endtask

    function void start_clear();
      start_cases.delete();
      start_meets.delete();
      start_eos.delete();
    endfunction

    // ========================================================================
    // CONSECUTIVE PINS AND EOS
    // ========================================================================
    // LENGTH 3 at P = 96. Pairs of pins in consecutive cycles, eos on each side of the start
    // cycle and of the end of step 0, and eos with a refused start while a window is open.
    task test_start_pairs_and_eos();
      int pin;
      int first_tag;
      bring_up(3);
      shower.kind = ShowerNarrow;

      // Accepted, then refused because the window is open
      pin = start_pin();
      first_tag = start_window(pin, 3, "first of two pins, accepted");
      void'(start_window(pin + 1, 0, "pin in the start cycle of an open window"));
      start_verdict("accepted then refused");

      // Refused for the first window's tag, still live until its seal, then accepted
      pin = start_pin();
      timing.tag = first_tag;
      void'(start_window(pin, 0, "tag of a closed window before its seal"));
      void'(start_window(pin + 1, 3, "pin after a refused start, tag of a refused start"));
      start_verdict("refused for the live tag then accepted");

      // Refused because the PAUSE clear completes in its start cycle, the next pin goes through
      pause_engine();
      pin = start_pin();
      void'(start_window(pin, 0, "PAUSE clear in the start cycle"));
      void'(start_window(pin + 1, 3, "pin after a start refused for PAUSE"));
      start_write(pin, 1, RegCtrl, 0, "PAUSE clear between two pins");
      start_verdict("refused for PAUSE then accepted");

      // eos with the pin, in the start cycle, and acting on each side of the end of step 0
      pin = start_pin();
      void'(start_window(pin, 1, "eos sampled with the start", 1));
      start_eos_pin(pin);
      pin = start_pin();
      void'(start_window(pin, 1, "eos sampled in the start cycle", 1));
      start_eos_pin(pin + 1);
      pin = start_pin();
      void'(start_window(pin, 1, "eos acting in the last cycle of step 0", 1));
      start_eos_pin(pin + period - 1);
      pin = start_pin();
      void'(start_window(pin, 2, "eos sampled in the last cycle of step 0", 1));
      start_eos_pin(pin + period);

      // eos with a refused start acts in the second cycle of the open window
      pin = start_pin();
      void'(start_window(pin, 1, "open window met by eos and a start", 1));
      void'(start_window(pin + 1, 0, "pin with eos in the start cycle of an open window"));
      start_eos_pin(pin + 1);

      // eos sampled in the last cycle of a window acts after it and is ignored
      pin = start_pin();
      void'(start_window(pin, 3, "window with eos after its last cycle"));
      start_eos_pin(pin + 3 * period);
      start_verdict("eos");

      drain();
      read_counters();
      start_log_checks();
      start_record_checks();
    endtask

    // ========================================================================
    // REGISTER WRITES AROUND THE PIN
    // ========================================================================
    // Every parameter entry of the test differs from the one before in LENGTH, so the last
    // step of each record names the entry its window ran on. Every case waits for the records
    // before it, so at most two entries are allocated and no start meets a full queue.
    task test_start_meets_writes();
      int pin;
      int newest = 1;  // LENGTH of the newest entry
      bring_up(1);
      shower.kind = ShowerNarrow;
      void'(start_window(start_pin(), 1, "first window"));

      // COMMIT with the shadows changed and no commit pending
      for (int offset = -1; offset <= 2; offset++) begin
        int fresh = 2 + (offset + 1) % 3;
        string what = {"COMMIT in ", pin_offset(offset)};
        wait_records(start_accepted_count());
        apb.set(RegWinLength, fresh);
        pin = start_pin();
        void'(start_window(pin, offset <= 0 ? fresh : newest, what));
        start_write(pin, offset, RegCommit, 1, what);
        start_verdict(what);
        expect_commit_pending(offset > 0, $sformatf("after the %s", what));
        if (offset <= 0) newest = fresh;
        else begin
          void'(start_window(start_pin(), fresh, {"next start after the ", what}));
          newest = fresh;
        end
      end

      // Shadow write with a commit pending
      for (int offset = -1; offset <= 2; offset++) begin
        int committed = newest % 4 + 1;
        int written = committed % 4 + 1;
        string what = {"shadow write in ", pin_offset(offset)};
        wait_records(start_accepted_count());
        apb.set(RegWinLength, committed);
        commit();
        pin = start_pin();
        void'(start_window(pin, offset <= 0 ? newest : committed, what));
        start_write(pin, offset, RegWinLength, written, what);
        start_verdict(what);
        expect_commit_pending(0, $sformatf("after the %s", what));
        apb.read_expect(RegWinLength, written, .what($sformatf("after the %s", what)));
        if (offset > 0) newest = committed;
      end

      // PAUSE cleared around the pin, with no commit pending
      for (int offset = -1; offset <= 2; offset++) begin
        string what = {"PAUSE clear in ", pin_offset(offset)};
        pause_engine();
        pin = start_pin();
        void'(start_window(pin, offset <= 0 ? newest : 0, what));
        start_write(pin, offset, RegCtrl, 0, what);
        start_verdict(what);
      end

      // PAUSE set in the pin cycle refuses, set in the start cycle does not
      pin = start_pin();
      void'(start_window(pin, 0, "PAUSE set in the pin cycle"));
      start_write(pin, 0, RegCtrl, 1 << CtrlPause, "PAUSE set in the pin cycle");
      start_verdict("PAUSE set in the pin cycle");
      run_engine();
      pin = start_pin();
      void'(start_window(pin, newest, "PAUSE set in the start cycle"));
      start_write(pin, 1, RegCtrl, 1 << CtrlPause, "PAUSE set in the start cycle");
      start_verdict("PAUSE set in the start cycle");
      run_engine();

      drain();
      read_counters();
      start_log_checks();
      start_record_checks();
    endtask

    // ========================================================================
    // FULL PARAMETER QUEUE
    // ========================================================================
    // RELEASE_DELAY 800 keeps entry A (LENGTH 1) allocated while B (2), C (3) and D (1) are
    // taken. A's window is quiet, so its only step runs from R = T_end + 800 for 18 cycles and
    // its record is pushed in E + 3. A start without a commit pending then shares D with four
    // entries allocated. With a COMMIT pending, the start decided in the push cycle is refused
    // and the one decided in the next cycle, in which A is freed, takes the COMMIT as E (4).
    task test_start_meets_queue_free();
      int lengths[3] = '{2, 3, 1};
      int pin;
      int first_t0;
      int push;
      int k;
      release_delay = StartFreeDelay;
      bring_up(1);
      shower.kind = ShowerNarrow;

      pin = start_pin();
      void'(start_window(pin, 1, "quiet window on A", 0, 1));
      first_t0 = pin + 1;
      push = first_t0 + period + release_delay + StartQuietCycles + 3;

      foreach (lengths[i]) begin
        wait_until(start_cases[$].pin + 2);
        apb.set(RegWinLength, lengths[i]);
        commit();
        void'(start_window(start_pin(), lengths[i], $sformatf("window on entry %0d", i + 1)));
      end

      // Shadows changed without a COMMIT, four entries allocated
      wait_until(start_cases[$].pin + 2);
      apb.set(RegWinLength, 4);
      expect_pq_used(4, "with A, B, C and D allocated");
      pin = start_pin();
      void'(start_window(pin, 1, "four entries, no commit pending, shares D"));
      start_verdict("start sharing D in a full queue");

      // A COMMIT pending against the full queue, decided in the push cycle and after it
      commit();
      expect_pq_used(4, "with a COMMIT pending");
      check(vif.next_cycle + 4 < push - 1, $sformatf(
            "cycle %0d too late for the pin before the push in cycle %0d", vif.next_cycle, push));
      void'(start_window(push - 1, 0, "COMMIT pending, start cycle in the push cycle of A"));
      void'(start_window(push, 4, "COMMIT pending, start cycle in the cycle A is freed"));
      start_verdict("start in the cycle an entry is freed");
      expect_pq_used(4, "with B, C, D and E allocated");
      expect_commit_pending(0, "after the start that took the COMMIT");

      drain();
      read_counters();
      start_log_checks();
      start_record_checks();

      // The push cycle of A's record, from the step hook
      k = step_index(0);
      if (k < 0) tb_error("the step of A did not run");
      else begin
        int end_cycle = hooks.step_start[k] + hooks.step_cycles[k];
        $display("QUEUE record of A pushed in cycle %0d and taken in cycle %0d, refused start cycle %0d, accepted start cycle %0d",
                 end_cycle + 3, obs_rec_cycle.size() > 0 ? obs_rec_cycle[0] : -1, push,
                 push + 1);
        check(hooks.step_start[k] == first_t0 + period + release_delay &&
              hooks.step_cycles[k] == StartQuietCycles && end_cycle + 3 == push, $sformatf(
              "step of A: S %0d D %0d, planned S %0d D %0d with the push in cycle %0d",
              hooks.step_start[k], hooks.step_cycles[k], first_t0 + period + release_delay,
              StartQuietCycles, push));
      end
    endtask

    // ========================================================================
    // START AT THE END OF INIT
    // ========================================================================
    // The front end is written and committed during init and the tables stay at their reset
    // values, so every hit of these windows ends MASKED. Two segments end in a reset, and the
    // last one loads the tables and runs showers after its first window.
    task start_init_setup(int len);
      apb.set(RegWinLength, len);
      commit();
      run_engine();
      check(vif.next_cycle < InitCycles - 4, $sformatf(
            "init set-up ended in cycle %0d", vif.next_cycle));
    endtask

    task start_reset();
      do_reset(8);
      stim_end = 0;
      next_window = 0;
      start_clear();
    endtask

    task test_start_at_init_end();
      int pin;
      shower.kind = ShowerWide;

      // Start cycles 127 and 128 in consecutive cycles
      start_init_setup(2);
      void'(start_window(InitCycles - 2, 0, "start cycle in the last init cycle, first of two"));
      void'(start_window(InitCycles - 1, 2, "start cycle right after init, second of two"));
      start_segment_checks("pins in the last two init cycles");
      start_reset();

      // Start cycle 127 alone, then shadow writes around later pins with the queue empty
      start_init_setup(1);
      void'(start_window(InitCycles - 2, 0, "start cycle in the last init cycle"));
      start_verdict("start cycle in the last init cycle");
      expect_commit_pending(1, "after a start refused in init");
      pin = start_pin();
      void'(start_window(pin, 0, "shadow write in the pin cycle, queue empty"));
      start_write(pin, 0, RegWinLength, 2, "shadow write in the pin cycle, queue empty");
      start_verdict("shadow write in the pin cycle, queue empty");
      commit();
      pin = start_pin();
      void'(start_window(pin, 2, "shadow write in the start cycle, queue empty"));
      start_write(pin, 1, RegWinLength, 3, "shadow write in the start cycle, queue empty");
      start_segment_checks("start cycle in the last init cycle");
      start_reset();

      // Start cycle 128 alone, then tables and showers
      start_init_setup(1);
      void'(start_window(InitCycles - 1, 1, "start cycle right after init"));
      wait_init();
      wait_records(1);
      pause_engine();
      load_channels();
      load_weights();
      apb.set(RegWinLength, 3);
      commit();
      run_engine();
      shower.kind = ShowerNarrow;
      repeat (2) void'(start_window(start_pin(), 3, "shower after the init windows"));
      drain();
      read_counters();
      start_log_checks();
      start_record_checks();
    endtask
