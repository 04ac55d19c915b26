    // ========================================================================
    // INTERRUPT SET CYCLES
    // ========================================================================
    localparam int IrqLength = 4;
    localparam int IrqClearDelay = 8;  // W1C after the set cycle
    localparam int IrqQuietAmp = 30;  // survives the threshold, fires no layer 1 neuron
    localparam int IrqStuckSteps = 3;
    localparam int IrqStuckReps = 4;
    localparam int IrqGridReads = 30;
    localparam int IrqMissDelay = 100;
    localparam int IrqMissReads = 150;
    localparam int IrqDedRow = 20;  // input 20, two flipped bits in core 0
    localparam int IrqSecRow = 90;  // input 90, one flipped bit in core 2
    localparam int IrqScrubDedRowSmall = 3;
    localparam int IrqScrubSecRowSmall = 18;
    localparam int IrqScrubQuiet = 24;  // irq checked clear after the W1C up to here
    localparam int IrqBudget = 20;
    localparam int IrqDenseLength = 12;
    localparam int IrqDenseSteps = 10;
    localparam bit [31:0] IrqMaskCfgDefault = 48 | 8 << 8 | 32 << 16;

    logic irq_at[int];  // irq pin by cycle
    int irq_gsn;  // GSN of the next window's first step
    cb_scoreboard model_board;  // expected lines, read once in pass 2

    task watch_irq();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n) irq_at[vif.next_cycle] = vif.irq;
      end
    endtask

    // ========================================================================
    // INTERRUPT HELPERS
    // ========================================================================
    task irq_open(int steps, output int t0, output int tag, output int gsn);
      tag = open_window(t0, steps);
      gsn = irq_gsn;
      irq_gsn += steps;
    endtask

    function void irq_hit(int tag, int channel, int step, int amp, int cycle);
      dig[channel/ch_per_port].push(cycle, hit_word(tag, channel, step, amp));
    endfunction

    // Start of step 0 of a window on an idle sequencer, R = T_end + RELEASE_DELAY
    function int idle_start(int t0, int step);
      return t0 + (step + 1) * period + release_delay;
    endfunction

    // Record push and trigger of a quiet window of the given length
    function int quiet_push(int t0, int steps);
      return idle_start(t0, steps - 1) + 18 + 3;
    endfunction

    task read_at(int cycle, bit [15:0] addr, output bit [31:0] data);
      bit err;
      check(vif.next_cycle <= cycle - 1, $sformatf(
            "read of 0x%03h for cycle %0d scheduled too late", addr, cycle));
      wait_until(cycle - 1);
      apb.immediate = 1;
      apb.read(addr, data, err);
      check(!err && vif.cycle_now == cycle + 1, $sformatf(
            "read of 0x%03h for cycle %0d completed in cycle %0d", addr, cycle, vif.cycle_now));
    endtask

    task expect_status(int cycle, int index, bit value, string what);
      bit [31:0] data;
      read_at(cycle, RegIrqStatus, data);
      check(data[index] == value, $sformatf(
            "%s: IRQ_STATUS bit %0d read %0d with first access in cycle %0d, expected %0d", what,
            index, data[index], cycle, value));
    endtask

    function void expect_irq(int first, int last, bit value, string what);
      for (int cycle = first; cycle <= last; cycle++) begin
        if (!irq_at.exists(cycle) || irq_at[cycle] !== value) begin
          tb_error($sformatf("%s: irq %s in cycle %0d, expected %0d from %0d to %0d", what,
                             irq_at.exists(cycle) ? $sformatf("%b", irq_at[cycle]) : "unsampled",
                             cycle, value, first, last));
          return;
        end
      end
    endfunction

    function int irq_rise(int first, int last);
      for (int cycle = first; cycle <= last; cycle++) begin
        if (irq_at.exists(cycle) && irq_at[cycle] === 1'b1) return cycle;
      end
      return -1;
    endfunction

    function bit trigger_in(int cycle);
      foreach (obs_trig[i]) if (obs_trig[i] == cycle) return 1;
      return 0;
    endfunction

    function int trigger_after(int cycle);
      foreach (obs_trig[i]) if (obs_trig[i] > cycle) return obs_trig[i];
      return -1;
    endfunction

    // Every status bit cleared, then only the given one enabled. irq follows from the cycle
    // after the enable write.
    task irq_only(int index, output int from);
      apb.set(RegIrqEnable, 0);
      apb.set(RegIrqStatus, 32'hFFF);
      apb.set(RegIrqEnable, 1 << index);
      from = vif.cycle_now + 1;
    endtask

    // Reads three cycles before and in the set cycle, a W1C and a read after it, then the pin
    task irq_expect_set(int index, int from, int set_cycle, int quiet_until, string what);
      int clear_cycle = set_cycle + IrqClearDelay;
      if (set_cycle - 4 >= vif.next_cycle) expect_status(set_cycle - 3, index, 0, what);
      expect_status(set_cycle, index, 1, what);
      write_at(clear_cycle, RegIrqStatus, 1 << index);
      expect_status(clear_cycle + 2, index, 0, what);
      wait_until(quiet_until + 1);
      expect_irq(from, set_cycle - 1, 0, what);
      expect_irq(set_cycle, clear_cycle, 1, what);
      expect_irq(clear_cycle + 1, quiet_until, 0, what);
    endtask

    // S and D of the model's step. STEP lines are kept on a netlist run as well, because the
    // reference cycles of these tests come from them.
    function bit model_step(int gsn, output int start, output int cycles);
      string key = $sformatf("STEP %0d", gsn);
      if (model_board == null) begin
        model_board = new();
        model_board.ports_only = 0;
        if (!model_board.load(expect_path)) tb_error($sformatf("cannot open %s", expect_path));
      end
      if (!model_board.exp_lines.exists(key)) return 0;
      return $sscanf(model_board.exp_lines[key], "%d %d", start, cycles) == 2;
    endfunction

    // The reference step times come from the window starts and the step formulas. In pass 2
    // they must also agree with the model.
    function void model_agrees(int gsn, int start, int cycles, string what);
      int model_start;
      int model_cycles;
      if (pass != 2) return;
      if (!model_step(gsn, model_start, model_cycles)) begin
        tb_error($sformatf("%s: the model has no step %0d", what, gsn));
        return;
      end
      check(model_start == start && model_cycles == cycles, $sformatf(
            "%s: step %0d taken as S %0d D %0d, the model has S %0d D %0d", what, gsn, start,
            cycles, model_start, model_cycles));
    endfunction

    // ========================================================================
    // INTERRUPT SOURCES
    // ========================================================================
    task irq_refused();
      int from;
      int t0;
      int tag;
      int gsn;
      int refused[5] = '{20, 50, 60, 80, 100};
      string what = "WIN_REFUSED";
      irq_only(IrqWinRefused, from);
      irq_open(length, t0, tag, gsn);
      foreach (refused[i]) void'(timing.start_in(t0 + refused[i]));

      // Set two cycles after the refused start, plain clear
      expect_status(t0 + 19, IrqWinRefused, 0, what);
      expect_status(t0 + 22, IrqWinRefused, 1, what);
      write_at(t0 + 30, RegIrqStatus, 1 << IrqWinRefused);
      expect_status(t0 + 32, IrqWinRefused, 0, what);

      // Clear one cycle before a set cycle, the event wins
      write_at(t0 + 61, RegIrqStatus, 1 << IrqWinRefused);
      expect_status(t0 + 63, IrqWinRefused, 1, what);

      // Clear in the set cycle, the event is cleared
      write_at(t0 + 82, RegIrqStatus, 1 << IrqWinRefused);
      expect_status(t0 + 84, IrqWinRefused, 0, what);

      // Enable written while the bit is set
      write_at(t0 + 90, RegIrqEnable, 0);
      expect_status(t0 + 104, IrqWinRefused, 1, what);
      write_at(t0 + 110, RegIrqEnable, 1 << IrqWinRefused);
      write_at(t0 + 120, RegIrqEnable, 0);
      write_at(t0 + 130, RegIrqStatus, 1 << IrqWinRefused);
      expect_status(t0 + 132, IrqWinRefused, 0, what);

      wait_until(t0 + 141);
      expect_irq(from, t0 + 21, 0, what);
      expect_irq(t0 + 22, t0 + 30, 1, what);
      expect_irq(t0 + 31, t0 + 51, 0, what);
      expect_irq(t0 + 52, t0 + 82, 1, {what, ", clear one cycle before the set cycle"});
      expect_irq(t0 + 83, t0 + 110, 0, {what, ", clear in the set cycle"});
      expect_irq(t0 + 111, t0 + 120, 1, {what, ", enable written"});
      expect_irq(t0 + 121, t0 + 140, 0, {what, ", enable cleared"});
      wait_until(quiet_push(t0, length) + 8);
    endtask

    task irq_overrun();
      int from;
      int t0;
      int tag;
      int gsn;
      int start;
      irq_only(IrqOverrun, from);
      apb.set(RegStepBudget, IrqBudget);
      irq_open(length, t0, tag, gsn);
      for (int k = 0; k < 4; k++) irq_hit(tag, 2 * k, 0, IrqQuietAmp, t0 + 10 + k);
      start = idle_start(t0, 0);
      model_agrees(gsn, start, 22, "OVERRUN");
      irq_expect_set(IrqOverrun, from, start + 22 + 1, quiet_push(t0, length), "OVERRUN");
      apb.set(RegStepBudget, 96);
    endtask

    task irq_record();
      int from;
      int t0;
      int tag;
      int gsn;
      int push;
      irq_only(IrqRecord, from);
      irq_open(length, t0, tag, gsn);
      push = quiet_push(t0, length);
      model_agrees(gsn + length - 1, push - 21, 18, "RECORD");
      irq_expect_set(IrqRecord, from, push + 2, push + 20, "RECORD");
      check(trigger_in(push), $sformatf("RECORD: no trigger with the push in cycle %0d", push));
    endtask

    // Nine windows behind a stalled stream, the ninth record is dropped
    task irq_record_drop();
      int from;
      int t0;
      int tag;
      int gsn;
      int push;
      irq_only(IrqRecDrop, from);
      sink.hold_until = 1 << 30;
      for (int w = 0; w < 9; w++) irq_open(length, t0, tag, gsn);
      push = quiet_push(t0, length);
      irq_expect_set(IrqRecDrop, from, push + 2, push + 20, "REC_DROP");
      sink.hold_until = 0;
      wait_cycles(40);
    endtask

    task irq_trigger_late();
      int from;
      int t0;
      int tag;
      int gsn;
      int issue;
      set_trig_latency(5);
      commit();
      irq_only(IrqTrigLate, from);
      irq_open(length, t0, tag, gsn);
      wait_until(t0 + 1);
      set_trig_latency(0);
      commit();
      issue = quiet_push(t0, length);
      irq_expect_set(IrqTrigLate, from, issue + 2, issue + 20, "TRIG_LATE");
      check(trigger_in(issue), $sformatf("TRIG_LATE: no trigger in cycle %0d", issue));
    endtask

    // One event on the bus in S + 3, the row of input 20 with two flipped bits in core 0 or
    // the row of input 90 with one in core 2
    task irq_weight_error(int index);
      int from;
      int t0;
      int tag;
      int gsn;
      int start;
      int row = (index == IrqDed) ? IrqDedRow : IrqSecRow;
      string what = (index == IrqDed) ? "DED" : "SEC";
      irq_only(index, from);
      if (index == IrqDed) begin
        void'(flip_weight_bit(0, 3, row));
        void'(flip_weight_bit(0, 17, row));
      end else begin
        void'(flip_weight_bit(2, 100, row));
      end
      irq_open(length, t0, tag, gsn);
      irq_hit(tag, row, 0, IrqQuietAmp, t0 + 10);
      start = idle_start(t0, 0);
      model_agrees(gsn, start, 19, what);
      irq_expect_set(index, from, start + 3 + 5, quiet_push(t0, length), what);
    endtask

    // Core 7 holds layer 1 alone, so the flip is read by the layer 1 compare S + n_in + 6
    task irq_parity();
      int from;
      int t0;
      int tag;
      int gsn;
      int start;
      irq_only(IrqParity, from);
      void'(flip_membrane_bit(7, 0, 0));
      irq_open(length, t0, tag, gsn);
      irq_hit(tag, 10, 0, IrqQuietAmp, t0 + 10);
      start = idle_start(t0, 0);
      model_agrees(gsn, start, 19, "PARITY");
      irq_expect_set(IrqParity, from, start + 1 + 6 + 3, quiet_push(t0, length), "PARITY");
    endtask

    // The STUCK_STATUS change u has no cycle of its own in the step tables, so it is found from
    // reads. Three repetitions read STUCK_STATUS every three cycles with the grid shifted by one
    // cycle each time, which together pin down the first read that sees the bit (u + 1). The
    // fourth reads IRQ_STATUS around u + 4. Every repetition must raise irq in u + 4.
    task irq_stuck();
      int first_channel = (ch_per_port == ChPerPortFull) ? 40 : 4;
      int rise[IrqStuckReps];
      int reps_t0[IrqStuckReps];
      int reps_from[IrqStuckReps];
      int seen_first = 1 << 30;
      int unseen_last = -1;
      int set_offset = -1;
      apb.set(RegMaskCfg, 48 | 8 << 8 | IrqStuckSteps << 16);
      for (int rep = 0; rep < IrqStuckReps; rep++) begin
        int t0;
        int tag;
        int gsn;
        int channel = first_channel + rep;
        int seal;
        int clear_cycle;
        bit [31:0] data;
        irq_only(IrqStuck, reps_from[rep]);
        irq_open(length, t0, tag, gsn);
        reps_t0[rep] = t0;
        for (int s = 0; s < IrqStuckSteps; s++) irq_hit(tag, channel, s, 50, t0 + s * period + 10);
        seal = t0 + IrqStuckSteps * period + hit_latency;

        if (rep < 3) begin
          for (int k = 0; k < IrqGridReads; k++) begin
            int cycle = seal - 3 + rep + 3 * k;
            read_at(cycle, RegStuckStatus + 16'(4 * (channel / 32)), data);
            if (data[channel%32] && cycle - t0 < seen_first) seen_first = cycle - t0;
            if (!data[channel%32] && cycle - t0 > unseen_last) unseen_last = cycle - t0;
          end
        end else if (set_offset >= 0) begin
          expect_status(t0 + set_offset - 3, IrqStuck, 0, "STUCK");
          expect_status(t0 + set_offset, IrqStuck, 1, "STUCK");
        end
        clear_cycle = seal + 3 * IrqGridReads + 10;
        write_at(clear_cycle, RegIrqStatus, 1 << IrqStuck);
        expect_status(clear_cycle + 2, IrqStuck, 0, "STUCK");
        wait_until(quiet_push(t0, length) + 8);
        rise[rep] = irq_rise(reps_from[rep], clear_cycle);
        if (rise[rep] >= 0) expect_irq(rise[rep], clear_cycle, 1, "STUCK before the clear");
        expect_irq(clear_cycle + 1, quiet_push(t0, length), 0, "STUCK after the clear");

        if (rep == 2) begin
          check(seen_first < (1 << 30) && unseen_last == seen_first - 1, $sformatf(
                "STUCK: STUCK_STATUS reads seen from T0 + %0d, unseen up to T0 + %0d", seen_first,
                unseen_last));
          if (seen_first < (1 << 30)) set_offset = seen_first - 1 + 4;
          $display("STUCK STUCK_STATUS change u = T0 + %0d, set cycle T0 + %0d", seen_first - 1,
                   set_offset);
        end
      end

      foreach (rise[rep]) begin
        string what = $sformatf("STUCK repetition %0d", rep);
        check(rise[rep] >= 0, $sformatf("%s: irq never rose", what));
        if (set_offset < 0 || rise[rep] < 0) continue;
        check(rise[rep] == reps_t0[rep] + set_offset, $sformatf(
              "%s: irq rose in T0 + %0d, expected T0 + %0d", what, rise[rep] - reps_t0[rep],
              set_offset));
      end
      apb.set(RegMaskCfg, IrqMaskCfgDefault);
    endtask

    // Ten dense steps of a 12-step window build a backlog, so step 3 runs in shed mode. The
    // window's last E is taken from its trigger, which arrives with the record push.
    task irq_degraded();
      int from;
      int t0;
      int tag;
      int gsn;
      int push;
      int records = obs_rec.size();
      bit [63:0] rec;
      string what = "DEGRADED";
      set_front_end(IrqDenseLength, period, hit_latency, release_delay);
      commit();
      irq_only(IrqDegraded, from);
      irq_open(IrqDenseLength, t0, tag, gsn);
      for (int s = 0; s < IrqDenseSteps; s++) begin
        for (int ch = 0; ch < num_channels(); ch++) begin
          irq_hit(tag, ch, s, 200 + s % 2, t0 + s * period + 1 + ch % ch_per_port);
        end
      end

      wait_until(idle_start(t0, IrqDenseLength - 1));
      while (vif.trigger !== 1'b1 && vif.next_cycle < t0 + 20000) @(negedge vif.clk);
      push = vif.next_cycle;
      check(vif.trigger === 1'b1, "DEGRADED: no trigger for the dense window");
      if (pass == 2) begin
        int last = gsn + IrqDenseLength - 1;
        int model_start;
        int model_cycles;
        bit found = model_step(last, model_start, model_cycles);
        check(found && model_start + model_cycles + 3 == push, $sformatf(
              "%s: trigger in cycle %0d, not in E + 3 of the model's step %0d", what, push, last));
      end
      expect_status(push + 2, IrqDegraded, 1, what);
      write_at(push + 2 + IrqClearDelay, RegIrqStatus, 1 << IrqDegraded);
      expect_status(push + 4 + IrqClearDelay, IrqDegraded, 0, what);
      wait_until(push + 31);
      expect_irq(from, push + 1, 0, what);
      expect_irq(push + 2, push + 2 + IrqClearDelay, 1, what);
      expect_irq(push + 3 + IrqClearDelay, push + 30, 0, what);

      wait_records(records + 1);
      if (obs_rec.size() > records) begin
        void'($sscanf(obs_rec[records], "%h", rec));
        check(rec[60], "DEGRADED: the dense window's record is not degraded");
      end
      set_front_end(IrqLength, period, hit_latency, release_delay);
      commit();
    endtask

    // One walk with the synapse memory idle, the engine running with no window and SCRUB_EN
    // clear since reset, so the walk reads row k of every core in c + 2 + 3 * k while no row
    // before it was written back. A double error in row r sets DED in c + 7 + 3 * r and a single
    // one SEC in c + 8 + 3 * r. At full size the rows flipped by the weight errors are still
    // flipped (two bits in core 0, one in core 2). At small size they are flipped here, in the
    // last rows of core 1 for SEC so that DED is checked first. Each counter is read once its
    // set cycle is past and before the walk can come round to its row again.
    task irq_scrub();
      bit full = ch_per_port == ChPerPortFull;
      int ded_row = full ? IrqDedRow : IrqScrubDedRowSmall;
      int sec_core = full ? 2 : 1;
      int sec_row = full ? IrqSecRow : IrqScrubSecRowSmall;
      int from;
      int enable_cycle;
      int set_cycle;
      bit [31:0] count;
      if (!full) begin
        void'(scrub_flip(0, ded_row, 3));
        void'(scrub_flip(0, ded_row, 17));
        void'(scrub_flip(sec_core, sec_row, 100));
      end
      irq_only(IrqDed, from);
      enable_cycle = vif.next_cycle + 4;
      write_at(enable_cycle, RegCtrl, 1 << CtrlScrubEn);

      set_cycle = enable_cycle + 7 + 3 * ded_row;
      irq_expect_set(IrqDed, from, set_cycle, set_cycle + IrqScrubQuiet, "scrub DED");
      apb.get(counter_addr("SCRUB_DED"), count);
      check(count == 1, $sformatf("scrub DED: SCRUB_DED %0d after the set cycle c + %0d", count,
                                  set_cycle - enable_cycle));

      irq_only(IrqSec, from);
      set_cycle = enable_cycle + 8 + 3 * sec_row;
      check(vif.next_cycle <= set_cycle - 4, $sformatf(
            "scrub SEC: set cycle c + %0d too early for the reads", set_cycle - enable_cycle));
      irq_expect_set(IrqSec, from, set_cycle, set_cycle + IrqScrubQuiet, "scrub SEC");
      apb.get(counter_addr("SCRUB_CORRECTED"), count);
      check(count == 1, $sformatf("scrub SEC: SCRUB_CORRECTED %0d after the set cycle c + %0d",
                                  count, set_cycle - enable_cycle));
      apb.set(RegCtrl, 0);
    endtask

    // RELEASE_DELAY below its minimum makes step 0 late. With the sequencer idle it starts in
    // R', so S = I - 3 - D from the trigger pin, with D = 20 for two inputs. The model leaves
    // this step out (SKIP), so S and D are held against the sequencer's own step report instead.
    task irq_release_miss();
      int from;
      int t0;
      int tag;
      int gsn;
      int release_cycle;
      int issue;
      int start;
      int set_cycle;
      int report;
      int read_cycle[$];
      bit read_bit[$];
      bit [31:0] data;
      string what = "RELEASE_MISS";
      irq_only(IrqReleaseMiss, from);
      set_front_end(1, period, hit_latency, IrqMissDelay);
      commit();
      irq_open(1, t0, tag, gsn);
      irq_hit(tag, 12, 0, IrqQuietAmp, t0 + 10);
      irq_hit(tag, 14, 0, IrqQuietAmp, t0 + 11);
      release_cycle = t0 + period + IrqMissDelay;
      for (int k = 0; k < IrqMissReads; k++) begin
        read_at(release_cycle + 1 + 3 * k, RegIrqStatus, data);
        read_cycle.push_back(release_cycle + 1 + 3 * k);
        read_bit.push_back(data[IrqReleaseMiss]);
      end
      issue = trigger_after(t0);
      check(issue > 0, "RELEASE_MISS: no trigger");
      if (issue < 0) return;
      start = issue - 3 - 20;
      set_cycle = start + 1;
      $display("RELEASE_MISS R %0d, S %0d from the trigger in %0d", release_cycle, start, issue);
      report = step_index(gsn);
      check(report >= 0, $sformatf("%s: the sequencer reported no step %0d", what, gsn));
      if (report >= 0) begin
        check(hooks.step_start[report] == start && hooks.step_cycles[report] == 20, $sformatf(
              "%s: step %0d taken as S %0d D 20, the sequencer reports S %0d D %0d", what, gsn,
              start, hooks.step_start[report], hooks.step_cycles[report]));
      end
      check(start > release_cycle, $sformatf(
            "RELEASE_MISS: step started in %0d, released in %0d", start, release_cycle));
      foreach (read_cycle[i]) begin
        check(read_bit[i] == (read_cycle[i] >= set_cycle), $sformatf(
              "%s: IRQ_STATUS bit %0d read %0d with first access in cycle %0d, set cycle %0d",
              what, IrqReleaseMiss, read_bit[i], read_cycle[i], set_cycle));
      end
      write_at(vif.next_cycle + 2, RegIrqStatus, 1 << IrqReleaseMiss);
      begin
        int clear_cycle = vif.cycle_now;
        wait_until(clear_cycle + 10);
        expect_irq(from, set_cycle - 1, 0, what);
        expect_irq(set_cycle, clear_cycle, 1, what);
        expect_irq(clear_cycle + 1, clear_cycle + 9, 0, what);
      end
    endtask

    // ========================================================================
    // INTERRUPT TESTS
    // ========================================================================
    // Each source in turn with only its bit enabled. The weight and membrane errors and the shed
    // step need the full-size flip probes and backlog, so they run at full size only. The
    // scrubber runs at both sizes. TRIG_DROP cannot be provoked within the specification's
    // limits.
    task test_irq_set_cycles();
      bit full = ch_per_port == ChPerPortFull;
      fork
        watch_irq();
      join_none
      bring_up(IrqLength);
      apb.set(RegL1Cfg, layer_cfg('h80));
      commit();
      pattern = PatQuiet;
      irq_refused();
      irq_overrun();
      irq_record();
      irq_record_drop();
      irq_trigger_late();
      if (full) begin
        irq_weight_error(IrqDed);
        irq_weight_error(IrqSec);
        irq_parity();
      end
      irq_stuck();
      if (full) irq_degraded();
      irq_scrub();
      irq_release_miss();
      expect_nonzero = '{"WIN_REFUSED", "STEP_OVERRUN", "RECORDS_DROPPED", "TRIG_LATE",
                         "STUCK_EVENTS", "RELEASE_MISS", "SCRUB_CORRECTED", "SCRUB_DED"};
    endtask

    // Four one-step windows with D = 22, so the decision cycle is S + 21. STEP_BUDGET is written
    // in the decision cycle (no effect on the step) or the cycle before it (applies).
    task test_step_budget_decision_cycle();
      int budget[4] = '{IrqBudget, 96, IrqBudget, 96};
      int offset[4] = '{21, 21, 20, 20};
      bit overrun[4] = '{0, 1, 1, 0};
      int t0[4];
      int gsn[4];
      int from;
      int quiet_from;
      int overruns = 0;
      fork
        watch_irq();
      join_none
      bring_up(1);
      pattern = PatQuiet;
      irq_only(IrqOverrun, from);
      for (int w = 0; w < 4; w++) begin
        int tag;
        irq_open(1, t0[w], tag, gsn[w]);
        for (int k = 0; k < 4; k++) irq_hit(tag, 2 * k, 0, IrqQuietAmp, t0[w] + 10 + k);
        next_window = t0[w] + 2 * period;
      end

      quiet_from = from;
      for (int w = 0; w < 4; w++) begin
        int start = idle_start(t0[w], 0);
        int end_cycle = start + 22;
        string what = $sformatf("STEP_BUDGET %0d written in S + %0d", budget[w], offset[w]);
        bit [31:0] count;
        model_agrees(gsn[w], start, 22, what);
        write_at(start + offset[w], RegStepBudget, budget[w]);
        expect_status(end_cycle + 1, IrqOverrun, overrun[w], what);
        read_at(end_cycle + 4, counter_addr("STEP_OVERRUN"), count);
        overruns += overrun[w];
        check(count == overruns, $sformatf("%s: STEP_OVERRUN %0d, expected %0d", what, count,
                                           overruns));
        if (overrun[w]) begin
          write_at(end_cycle + 10, RegIrqStatus, 1 << IrqOverrun);
          wait_until(end_cycle + 12);
          expect_irq(quiet_from, end_cycle, 0, what);
          expect_irq(end_cycle + 1, end_cycle + 10, 1, what);
          quiet_from = end_cycle + 11;
        end else begin
          wait_until(end_cycle + 12);
          expect_irq(quiet_from, end_cycle + 11, 0, what);
        end
      end
      expect_nonzero = '{"STEP_OVERRUN"};
    endtask

    // ========================================================================
    // SCRUBBER WALK BOUND
    // ========================================================================
    localparam int ScrubFirstRead = 2;  // first row read after the SCRUB_EN write
    localparam int ScrubRowCycles = 3;
    localparam int ScrubWriteBack = 1;  // extra cycle of a row that is written back
    localparam int ScrubSecDelay = 6;  // SEC after the read of a written-back row
    localparam int ScrubDedDelay = 5;
    localparam int ScrubReadSpacing = 3;  // back-to-back reads with one wait state
    localparam int ScrubSecBit = 5;
    localparam int ScrubDedBits[2] = '{3, 20};
    localparam int ScrubStopDelay = 4;  // SCRUB_EN cleared after the last check read

    typedef enum int {
      ScrubReadStatus,
      ScrubReadCounters
    } scrub_read_e;

    // Read cycle of row k of a walk from row 0 with the synapse memory idle and j write-backs
    // among the rows before it
    function int scrub_read(int enable_cycle, int k, int j);
      return enable_cycle + ScrubFirstRead + ScrubRowCycles * k + ScrubWriteBack * j;
    endfunction

    function bit scrub_flip(int core, int row, int bit_index);
      string key = $sformatf("g_core[%0d].u_core.u_syn.", core);
      cb_mem_handle halves[$];
      cb_mem_handle checks[$];
      if (ch_per_port == ChPerPortFull) return flip_weight_bit(core, bit_index, row);
      foreach (mem_probes[k]) begin
        bit in_syn = 0;
        for (int i = 0; i + key.len() <= k.len(); i++) begin
          if (k.substr(i, i + key.len() - 1) == key) in_syn = 1;
        end
        if (!in_syn || mem_probes[k].depth() < syn_rows(core)) continue;
        if (mem_probes[k].width() == 64) halves.push_back(mem_probes[k]);
        else if (mem_probes[k].width() == 16) checks.push_back(mem_probes[k]);
      end
      if (halves.size() != 2 || checks.size() != 1) begin
        tb_error($sformatf("synapse macros of core %0d not found (%0d data, %0d check)", core,
                           halves.size(), checks.size()));
        return 0;
      end

      stim($sformatf("FLIP %0d %0d %0d %0d", vif.cycle_now, core, bit_index, row));
      if (bit_index < 64) halves[0].flip(row, bit_index);
      else if (bit_index < 72) checks[0].flip(row, bit_index - 64);
      else if (bit_index < 136) halves[1].flip(row, bit_index - 72);
      else checks[0].flip(row, bit_index - 136 + 8);
      return 1;
    endfunction

    task scrub_restore_row(int core, int row);
      bit err;
      bit [31:0] words[4];
      for (int w = 0; w < 4; w++) begin
        for (int b = 0; b < 4; b++) words[w][8*b+:8] = 8'(weight(core, row, 4 * w + b));
      end
      apb.table_write(TblWeight, core * 512 + row, words, 4, err);
      check(!err, $sformatf("weight row %0d of core %0d refused on restore", row, core));
    endtask

    // One flipped bit in the last row of sec_core and two in the last row of ded_core, found by
    // a walk that starts at row 0 after reset with the synapse memory idle and every other row
    // clean. Event 0 is SEC and event 1 is DED. Either IRQ_STATUS or the two counters are read
    // every three cycles, and once for each event in its set cycle or in the cycle before it.
    // Every read must show exactly the events whose set cycle is at or before its first access.
    task scrub_case(int sec_core, int ded_core, scrub_read_e mode, bit in_set_cycle);
      int core[2] = '{sec_core, ded_core};
      int row[2];
      int irq_bit[2] = '{IrqSec, IrqDed};
      bit [15:0] count_addr[2];
      string name[2] = '{"SEC", "DED"};
      string what;
      bit [31:0] base[2];
      bit [31:0] data;
      int enable_cycle;
      int set_cycle[2];
      int seen[2] = '{-1, -1};  // first read that shows the event
      int unseen[2] = '{-1, -1};  // last read that does not
      int wrong[2] = '{0, 0};
      int exact_cycle[$];
      int exact_event[$];
      int cycle;
      int limit;
      int polls = 0;
      int from;
      int first_set;
      int stop_cycle;
      int again;
      string read_text;

      count_addr[0] = counter_addr("SCRUB_CORRECTED");
      count_addr[1] = counter_addr("SCRUB_DED");
      foreach (core[k]) row[k] = syn_rows(core[k]) - 1;
      if (mode == ScrubReadStatus) read_text = "IRQ_STATUS";
      else read_text = "counters";
      if (in_set_cycle) read_text = {read_text, " in the set cycle"};
      else read_text = {read_text, " in the cycle before it"};
      what = $sformatf("scrub walk, SEC in core %0d row %0d, DED in core %0d row %0d, %s", core[0],
                       row[0], core[1], row[1], read_text);

      // Flips with the scrubber off and the engine paused
      apb.set(RegCtrl, 1 << CtrlPause);
      foreach (base[k]) apb.get(count_addr[k], base[k]);
      void'(scrub_flip(core[0], row[0], ScrubSecBit));
      foreach (ScrubDedBits[i]) void'(scrub_flip(core[1], row[1], ScrubDedBits[i]));
      apb.set(RegIrqEnable, 0);
      apb.set(RegIrqStatus, 32'hFFF);
      apb.set(RegIrqEnable, 1 << IrqSec | 1 << IrqDed);
      from = vif.cycle_now + 1;

      // Set cycles from the enable, no write-back ahead of either row
      enable_cycle = vif.next_cycle + 4;
      write_at(enable_cycle, RegCtrl, 1 << CtrlPause | 1 << CtrlScrubEn);
      set_cycle[0] = scrub_read(enable_cycle, row[0], 0) + ScrubSecDelay;
      set_cycle[1] = scrub_read(enable_cycle, row[1], 0) + ScrubDedDelay;
      check(set_cycle[0] - set_cycle[1] >= ScrubReadSpacing ||
            set_cycle[1] - set_cycle[0] >= ScrubReadSpacing, $sformatf(
            "%s: set cycles c + %0d and c + %0d too close for two reads", what,
            set_cycle[0] - enable_cycle, set_cycle[1] - enable_cycle));
      if (set_cycle[0] <= set_cycle[1]) begin
        exact_cycle = '{set_cycle[0], set_cycle[1]};
        exact_event = '{0, 1};
      end else begin
        exact_cycle = '{set_cycle[1], set_cycle[0]};
        exact_event = '{1, 0};
      end
      foreach (exact_cycle[i]) if (!in_set_cycle) exact_cycle[i]--;
      first_set = exact_cycle[0] + !in_set_cycle;
      limit = exact_cycle[1] + ScrubReadSpacing;

      // Polls from the first row read, each check read in its own cycle
      cycle = enable_cycle + ScrubFirstRead;
      while (cycle <= limit && !apb.aborted) begin
        int event_index = -1;
        int read_cycle = cycle;
        bit [15:0] addr = RegIrqStatus;
        if (exact_cycle.size() > 0 && exact_cycle[0] < cycle + ScrubReadSpacing) begin
          read_cycle = exact_cycle.pop_front();
          event_index = exact_event.pop_front();
        end
        if (mode == ScrubReadCounters) begin
          if (event_index < 0) event_index = polls % 2;
          addr = count_addr[event_index];
        end
        read_at(read_cycle, addr, data);
        polls++;
        foreach (seen[k]) begin
          bit shown;
          bit expected = read_cycle >= set_cycle[k];
          if (mode == ScrubReadStatus) shown = data[irq_bit[k]];
          else if (k == event_index) begin
            check(data == base[k] + 32'(expected), $sformatf(
                  "%s: %s counter %0d with first access in c + %0d, expected %0d (set c + %0d)",
                  what, name[k], data, read_cycle - enable_cycle, base[k] + 32'(expected),
                  set_cycle[k] - enable_cycle));
            shown = data > base[k];
          end else continue;
          if (shown && seen[k] < 0) seen[k] = read_cycle;
          if (!shown) unseen[k] = read_cycle;
          if (shown != expected) begin
            wrong[k]++;
            if (mode == ScrubReadStatus) begin
              tb_error($sformatf(
                  "%s: IRQ_STATUS %s read %0d with first access in c + %0d, set cycle c + %0d",
                  what, name[k], shown, read_cycle - enable_cycle, set_cycle[k] - enable_cycle));
            end
          end
        end
        cycle = read_cycle + ScrubReadSpacing;
      end

      // Walk stopped before the DED row comes round again
      stop_cycle = vif.next_cycle + ScrubStopDelay;
      again = scrub_read(enable_cycle, row[1] + syn_rows(core[1]), 0);
      check(stop_cycle < again, $sformatf("%s: stop in c + %0d, DED row read again in c + %0d",
                                          what, stop_cycle - enable_cycle, again - enable_cycle));
      write_at(stop_cycle, RegCtrl, 1 << CtrlPause);
      foreach (seen[k]) begin
        $display("SCRUB %s: %s core %0d shown c + %0d, unshown c + %0d, set c + %0d, %0d wrong",
                 what, name[k], core[k], seen[k] - enable_cycle, unseen[k] - enable_cycle,
                 set_cycle[k] - enable_cycle, wrong[k]);
      end

      // One event of each kind, the write-back removes the single error
      wait_cycles(8);
      foreach (count_addr[k]) begin
        apb.get(count_addr[k], data);
        check(data == base[k] + 1, $sformatf("%s: %s counter moved from %0d to %0d, expected +1",
                                             what, name[k], base[k], data));
      end
      apb.get(RegIrqStatus, data);
      check(data[IrqSec] && data[IrqDed], $sformatf("%s: IRQ_STATUS 0x%03h after the walk", what,
                                                    data[11:0]));

      // irq rises in the earlier set cycle
      wait_cycles(2);
      expect_irq(from, first_set - 1, 0, what);
      expect_irq(first_set, vif.cycle_now - 1, 1, what);

      scrub_restore_row(core[0], row[0]);
      scrub_restore_row(core[1], row[1]);
    endtask

    // One flipped bit in every row of the core, so every row is written back and the last one
    // is read in the bound c + 4 * N - 2. SEC is set by row 0 and SCRUB_CORRECTED reaches N with
    // the last row. IRQ_STATUS and the counter are each read in their set cycle or in the cycle
    // before it.
    task scrub_every_row(int core, bit in_set_cycle);
      int rows = syn_rows(core);
      int enable_cycle;
      int first_set;
      int last_read;
      int last_set;
      int from;
      int stop_cycle;
      int lead = in_set_cycle ? 0 : 1;
      bit [15:0] count_addr = counter_addr("SCRUB_CORRECTED");
      bit [31:0] base;
      bit [31:0] base_ded;
      bit [31:0] data;
      string what = $sformatf("scrub walk, SEC in every row of core %0d, reads in the ", core);

      if (in_set_cycle) what = {what, "set cycle"};
      else what = {what, "cycle before it"};
      apb.set(RegCtrl, 1 << CtrlPause);
      apb.get(count_addr, base);
      apb.get(counter_addr("SCRUB_DED"), base_ded);
      for (int r = 0; r < rows; r++) void'(scrub_flip(core, r, (ScrubSecBit + 7 * r) % 144));
      apb.set(RegIrqEnable, 0);
      apb.set(RegIrqStatus, 32'hFFF);
      apb.set(RegIrqEnable, 1 << IrqSec | 1 << IrqDed);
      from = vif.cycle_now + 1;

      enable_cycle = vif.next_cycle + 4;
      write_at(enable_cycle, RegCtrl, 1 << CtrlPause | 1 << CtrlScrubEn);
      first_set = scrub_read(enable_cycle, 0, 0) + ScrubSecDelay;
      last_read = scrub_read(enable_cycle, rows - 1, rows - 1);
      last_set = last_read + ScrubSecDelay;
      check(last_read == enable_cycle + 4 * rows - 2, $sformatf(
            "%s: last row read in c + %0d, the bound is c + %0d", what, last_read - enable_cycle,
            4 * rows - 2));

      // Status with row 0, counter with the last row
      read_at(first_set - lead, RegIrqStatus, data);
      check(data[IrqSec] == in_set_cycle && !data[IrqDed], $sformatf(
            "%s: IRQ_STATUS 0x%03h with first access in c + %0d, SEC set c + %0d", what,
            data[11:0], first_set - lead - enable_cycle, first_set - enable_cycle));
      read_at(last_set - ScrubReadSpacing - lead, count_addr, data);
      check(data == base + rows - 1, $sformatf(
            "%s: SCRUB_CORRECTED %0d with first access in c + %0d, expected %0d", what,
            data - base, last_set - ScrubReadSpacing - lead - enable_cycle, rows - 1));
      read_at(last_set - lead, count_addr, data);
      check(data == base + rows - 1 + 32'(in_set_cycle), $sformatf(
            "%s: SCRUB_CORRECTED %0d with first access in c + %0d, last set c + %0d, expected %0d",
            what, data - base, last_set - lead - enable_cycle, last_set - enable_cycle,
            rows - 1 + int'(in_set_cycle)));

      // Second pass over the repaired rows finds nothing
      stop_cycle = last_set + ScrubStopDelay + ScrubRowCycles * rows;
      write_at(stop_cycle, RegCtrl, 1 << CtrlPause);
      wait_cycles(8);
      apb.get(count_addr, data);
      check(data == base + rows, $sformatf("%s: SCRUB_CORRECTED moved by %0d, expected %0d", what,
                                           data - base, rows));
      apb.get(counter_addr("SCRUB_DED"), data);
      check(data == base_ded, $sformatf("%s: SCRUB_DED moved from %0d to %0d", what, base_ded,
                                        data));
      wait_cycles(2);
      expect_irq(from, first_set - 1, 0, what);
      expect_irq(first_set, vif.cycle_now - 1, 1, what);
      $display("SCRUB %s: last row read in c + %0d, last SEC in c + %0d", what,
               last_read - enable_cycle, last_set - enable_cycle);
      for (int r = 0; r < rows; r++) scrub_restore_row(core, r);
    endtask

    // Both sizes. At full size the rows are 448 in cores 0 to 3, 320 in core 4 and 256 in the
    // others. At small size they are 28 in core 0 and 20 in core 1. The walk over a core with
    // every row written back runs first, then each pair of last rows four times, IRQ_STATUS and
    // the counters each read in the set cycles and in the cycles before them. A reset comes
    // before each walk so that it starts at row 0.
    task test_scrub_walk_bound();
      int ro_core = num_cores / 2;
      int sec_core[2] = '{0, num_cores - 1};
      int ded_core[2] = '{ro_core, (num_cores > 2) ? 2 : 0};
      fork
        watch_irq();
      join_none
      wait_init();
      load_weights();
      for (int m = 0; m < 2; m++) begin
        if (m > 0) begin
          do_reset(8);
          wait_init();
        end
        scrub_every_row(0, m);
        if (apb.aborted) return;
      end
      for (int c = 0; c < 2; c++) begin
        for (int m = 0; m < 4; m++) begin
          do_reset(8);
          wait_init();
          scrub_case(sec_core[c], ded_core[c], m / 2 == 0 ? ScrubReadStatus : ScrubReadCounters,
                     m % 2);
          if (apb.aborted) return;
        end
      end
      expect_nonzero = '{"SCRUB_CORRECTED", "SCRUB_DED"};
    endtask
