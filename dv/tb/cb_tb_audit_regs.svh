    // ========================================================================
    // RECORD PUSH AT A FULL FIFO AND THE PAUSE AFTER IT
    // ========================================================================
    localparam int BatchWindows = 9;  // one more than the record FIFO holds
    localparam int BatchHold = 60;  // TREADY low after the last push while a probe runs
    localparam int BatchPauseAfter = 4;  // PAUSE set after the last start cycle
    localparam int BatchNeuron = 256 + 3;  // layer 2 neuron 3, unused with scalar thresholds

    typedef enum int {
      ProbeClear,  // W1C of every bit completing in p + 1
      ProbeCommandInPush,  // TBL_CMD set up in p
      ProbeCommandAfterPush,  // TBL_CMD set up in p + 1
      ProbeStatusInPush,  // STATUS with its first access in p
      ProbeStatusAfterPush  // STATUS with its first access in p + 1
    } batch_probe_e;

    int batch_opened;  // windows opened since the last reset, one step each
    bit [31:0] batch_neuron_word;  // neuron row as last written

    // TREADY high exactly from first to last. The sink updates TREADY at falling edges, so its
    // setting is changed at the rising edge in between.
    task stream_ready_between(int first, int last);
      wait_until(first - 1);
      @(posedge vif.clk);
      sink.hold_until = first;
      wait_until(last);
      @(posedge vif.clk);
      sink.hold_until = 1 << 30;
    endtask

    // A write set up in the given cycle, with its PSLVERR and wait states
    task write_setup_in(int setup, bit [15:0] addr, bit [31:0] data, output bit err,
                        output int waits);
      bit [31:0] rdata;
      check(vif.next_cycle <= setup, $sformatf(
            "write to 0x%03h set up in cycle %0d scheduled too late", addr, setup));
      wait_until(setup);
      apb.immediate = 1;
      apb.xfer(1, addr, data, 4'hF, rdata, err);
      waits = vif.cycle_now - setup - 1;
    endtask

    task batch_counters(output bit [31:0] records, output bit [31:0] dropped,
                        output bit [31:0] triggers);
      apb.get(counter_addr("RECORDS"), records);
      apb.get(counter_addr("RECORDS_DROPPED"), dropped);
      apb.get(counter_addr("TRIGGERS"), triggers);
    endtask

    // Nine quiet one-step windows back to back with TREADY low, so the ninth record is pushed
    // in p = E + 3 into a full FIFO. With pop_before the stream takes one record in p - 1 and
    // the push finds room. Otherwise the push is dropped, with a transfer in p itself for
    // ProbeClear. Every step must start at its release on an idle sequencer and take 18 cycles.
    task record_batch(bit pop_before, batch_probe_e probe);
      int t0[BatchWindows];
      int push[BatchWindows];
      int first_gsn = batch_opened;
      int first_record = obs_rec.size();
      int p;
      int delivered;
      int waits;
      bit drop = !pop_before;
      bit err;
      bit [31:0] opening[3];
      bit [31:0] closing[3];
      bit [31:0] data;
      string what = $sformatf("batch %0d, %s, %s", first_gsn / BatchWindows,
                              pop_before ? "pop in p - 1" : "FIFO full in p", probe.name());

      batch_counters(opening[0], opening[1], opening[2]);
      apb.set(RegIrqStatus, 32'hFFF);
      if (probe == ProbeClear) apb.set(RegIrqEnable, 1 << IrqRecDrop);
      if (probe == ProbeCommandInPush || probe == ProbeCommandAfterPush) begin
        apb.set(RegTblIndex, 32'(TblNeuron) << 16 | BatchNeuron);
        apb.set(RegTblData0, 32'(100 + first_gsn) | 32'(first_gsn % 256) << 16);
        apb.staging_known = 0;
      end
      sink.hold_until = 1 << 30;
      run_engine();

      next_window = vif.next_cycle + 40;
      for (int w = 0; w < BatchWindows; w++) begin
        void'(open_window(t0[w], 1));
        push[w] = quiet_push(t0[w], 1);
      end
      batch_opened += BatchWindows;
      p = push[BatchWindows-1];

      if (pop_before) begin
        fork
          stream_ready_between(p - 1, p - 1);
        join_none
      end else if (probe == ProbeClear) begin
        sink.hold_until = p;
      end
      if (probe != ProbeClear) write_at(t0[BatchWindows-1] + BatchPauseAfter, RegCtrl,
                                        1 << CtrlPause);

      // The probe
      case (probe)
        ProbeClear: begin
          write_at(p + 1, RegIrqStatus, 32'hFFF);
          read_at(p + 3, RegIrqStatus, data);
          check(data[IrqRecord] == pop_before && data[IrqRecDrop] == drop, $sformatf(
                "%s: IRQ_STATUS RECORD %0d REC_DROP %0d after a W1C in p + 1, expected %0d and %0d",
                what, data[IrqRecord], data[IrqRecDrop], pop_before, drop));
        end
        ProbeCommandInPush, ProbeCommandAfterPush: begin
          int setup = probe == ProbeCommandInPush ? p : p + 1;
          bit accepted = probe == ProbeCommandAfterPush;
          write_setup_in(setup, RegTblCmd, TblCmdWrite, err, waits);
          check(err == !accepted && waits == (accepted ? 3 : 0), $sformatf(
                "%s: neuron write set up in p + %0d ended with PSLVERR %0d after %0d wait states, expected %0d and %0d",
                what, setup - p, err, waits, !accepted, accepted ? 3 : 0));
          if (accepted) batch_neuron_word = 32'(100 + first_gsn) | 32'(first_gsn % 256) << 16;
          check(vif.m_axis_tvalid, $sformatf(
                "%s: TVALID low after the table command, the records must still wait", what));
        end
        default: begin
          bit after_push = probe == ProbeStatusAfterPush;
          read_at(after_push ? p + 1 : p, RegStatus, data);
          check(data[StatPaused] == after_push && !data[StatWindowOpen], $sformatf(
                "%s: STATUS PAUSED %0d WINDOW_OPEN %0d with first access in p + %0d, expected %0d and 0",
                what, data[StatPaused], data[StatWindowOpen], after_push, after_push));
        end
      endcase

      // Release the stream and take the records
      wait_until(p + BatchHold);
      sink.hold_until = 0;
      wait_records(first_record + BatchWindows - drop, 4000);
      wait_cycles(40);
      batch_counters(closing[0], closing[1], closing[2]);

      // Steps, triggers, records and counters
      for (int w = 0; w < BatchWindows; w++) begin
        int index = step_index(first_gsn + w);
        check(index >= 0 && hooks.step_start[index] == idle_start(t0[w], 0) &&
              hooks.step_cycles[index] == 18, $sformatf(
              "%s: window %0d must run its step from %0d for 18 cycles, seen %0d and %0d", what,
              w, idle_start(t0[w], 0), index < 0 ? -1 : hooks.step_start[index],
              index < 0 ? -1 : hooks.step_cycles[index]));
        check(trigger_in(push[w]), $sformatf("%s: no trigger in cycle %0d of window %0d", what,
                                             push[w], w));
      end
      delivered = obs_rec.size() - first_record;
      check(delivered == BatchWindows - drop, $sformatf("%s: %0d records delivered, expected %0d",
                                                        what, delivered, BatchWindows - drop));
      for (int k = 0; k < delivered && k < BatchWindows; k++) begin
        bit [63:0] rec;
        void'($sscanf(obs_rec[first_record+k], "%h", rec));
        check(int'(rec[55:48]) == (first_gsn + k) % 256 && rec[58], $sformatf(
              "%s: record %0d has window %0d and trigger bit %0d, expected window %0d with a trigger",
              what, k, rec[55:48], rec[58], (first_gsn + k) % 256));
      end
      if (delivered > 0 && probe == ProbeClear) begin
        int taken = obs_rec_cycle[first_record];
        check(taken == (pop_before ? p - 1 : p), $sformatf(
              "%s: first record transferred in cycle %0d, planned in %0d", what, taken,
              pop_before ? p - 1 : p));
      end
      if (delivered > 1 && pop_before) begin
        check(obs_rec_cycle[first_record+1] >= p + BatchHold, $sformatf(
              "%s: second record transferred in cycle %0d, TREADY was low there", what,
              obs_rec_cycle[first_record+1]));
      end
      check(closing[0] - opening[0] == BatchWindows - drop && closing[1] - opening[1] == drop &&
            closing[2] - opening[2] == BatchWindows, $sformatf(
            "%s: RECORDS, RECORDS_DROPPED and TRIGGERS rose by %0d, %0d and %0d, expected %0d, %0d and %0d",
            what, closing[0] - opening[0], closing[1] - opening[1], closing[2] - opening[2],
            BatchWindows - drop, drop, BatchWindows));

      if (probe == ProbeClear) begin
        if (drop) expect_irq(push[0], p + 1, 0, {what, ", REC_DROP before its set cycle"});
        expect_irq(p + 2, p + BatchHold, drop, {what, ", REC_DROP from p + 2"});
        apb.set(RegIrqEnable, 0);
      end

      // Pause and check the neuron row that the probe wrote or left alone
      if (probe != ProbeClear) begin
        bit [31:0] row[4];
        apb.table_read(TblNeuron, BatchNeuron, row, err);
        check(!err && row[0] == batch_neuron_word, $sformatf(
              "%s: neuron row reads 0x%08h, expected 0x%08h", what, row[0], batch_neuron_word));
      end
      pause_engine();
      wait_paused();
    endtask

    task batch_bring_up();
      fork
        watch_irq();
      join_none
      pattern = PatQuiet;
      bring_up(1, 96, 0);
      pause_engine();
      batch_neuron_word = 32'h0000_0400;
      apb.set(RegTblIndex, 32'(TblNeuron) << 16 | BatchNeuron);
      apb.set(RegTblData0, batch_neuron_word);
      apb.set(RegTblCmd, TblCmdWrite);
      apb.staging_known = 0;
    endtask

    // Both sizes. The ninth record finds the FIFO full while the head is transferred in its
    // push cycle, and is dropped. One transfer a cycle earlier makes room for it. A W1C of every
    // bit in p + 1 must leave REC_DROP alone set for the drop and RECORD alone for the push.
    task test_record_push_meets_pop();
      batch_bring_up();
      record_batch(0, ProbeClear);
      record_batch(1, ProbeClear);
      expect_nonzero = '{"RECORDS_DROPPED"};
    endtask

    // Both sizes. PAUSE is set after the last start, and the engine is paused from the cycle
    // after the last record is pushed or dropped, while the records still wait on TREADY.
    task test_paused_after_last_record();
      batch_bring_up();
      for (int pop_before = 0; pop_before < 2; pop_before++) begin
        record_batch(pop_before, ProbeCommandInPush);
        record_batch(pop_before, ProbeCommandAfterPush);
        record_batch(pop_before, ProbeStatusInPush);
        record_batch(pop_before, ProbeStatusAfterPush);
        if (apb.aborted) return;
      end
      expect_nonzero = '{"RECORDS_DROPPED"};
    endtask

    // ========================================================================
    // INTERRUPT CLEAR AGAINST A SET IN THE NEXT CYCLE
    // ========================================================================
    localparam int ClearTrigLatency = 5;  // due long before E + 3, so every trigger is late
    localparam bit [31:0] ClearBits = 1 << IrqOverrun | 1 << IrqRecord | 1 << IrqTrigLate;

    // Quiet one-step windows with STEP_BUDGET 0 and TRIG_LATENCY 5 set OVERRUN in E + 1 and
    // RECORD and TRIG_LATE in E + 5. A W1C of a bit completing one cycle before its set cycle
    // must leave it set, and one completing in the set cycle must clear it.
    task test_irq_clear_meets_set();
      fork
        watch_irq();
      join_none
      pattern = PatQuiet;
      bring_up(1, 96, 0);
      apb.set(RegStepBudget, 0);
      set_trig_latency(ClearTrigLatency);
      commit();
      next_window = vif.next_cycle + 40;
      for (int offset = 0; offset < 2; offset++) begin
        int t0;
        int e;
        bit [31:0] data;
        bit kept = offset == 0;
        string what = "W1C one cycle before the set cycle";
        if (!kept) what = "W1C in the set cycle";
        apb.set(RegIrqStatus, 32'hFFF);
        apb.set(RegIrqEnable, ClearBits);
        void'(open_window(t0, 1));
        e = idle_start(t0, 0) + 18;
        write_at(e + offset, RegIrqStatus, 1 << IrqOverrun);
        write_at(e + 4 + offset, RegIrqStatus, 1 << IrqRecord | 1 << IrqTrigLate);
        read_at(e + 8, RegIrqStatus, data);
        check((data & ClearBits) == (kept ? ClearBits : 0), $sformatf(
              "%s: IRQ_STATUS 0x%03h with first access in E + 8, expected 0x%03h", what,
              data & ClearBits, kept ? ClearBits : 0));
        wait_until(e + 12);
        expect_irq(t0, e, 0, {what, ", before OVERRUN"});
        if (kept) begin
          expect_irq(e + 1, e + 11, 1, {what, ", OVERRUN kept"});
        end else begin
          expect_irq(e + 1, e + 1, 1, {what, ", OVERRUN in its set cycle"});
          expect_irq(e + 2, e + 4, 0, {what, ", OVERRUN cleared"});
          expect_irq(e + 5, e + 5, 1, {what, ", RECORD and TRIG_LATE in their set cycle"});
          expect_irq(e + 6, e + 11, 0, {what, ", RECORD and TRIG_LATE cleared"});
        end
        check(trigger_in(e + 3), $sformatf("%s: no trigger in E + 3 = %0d", what, e + 3));
        model_agrees(offset, e - 18, 18, what);
        apb.set(RegIrqEnable, 0);
        next_window = vif.next_cycle + 40;
      end
      expect_nonzero = '{"STEP_OVERRUN", "TRIG_LATE"};
    endtask

    // ========================================================================
    // SCRUB WRITE-BACK BEHIND THE DATAPATH AND ROWS WITH MIXED HALVES
    // ========================================================================
    localparam int WalkRow = 10;  // row read in t, the next one holds the second event
    localparam int WalkSecBit = 5;
    localparam int WalkDedBits[2] = '{3, 20};
    localparam int WalkMixedBits[3] = '{8, 72 + 3, 72 + 20};  // one in half 0, two in half 1
    localparam int WalkInputs = 4;  // quiet events on inputs 0, 2, 4 and 6, in t + 3 to t + 6
    localparam int WalkStop = 24;  // SCRUB_EN cleared after t, before the row comes round again
    localparam int WalkLoadOffset = 5;  // row loaded beside the scrubbed one

    task walk_counters(int corrected, int doubles, string what);
      bit [31:0] data;
      apb.get(counter_addr("SCRUB_CORRECTED"), data);
      check(data == 32'(corrected), $sformatf("%s: SCRUB_CORRECTED %0d, expected %0d", what, data,
                                              corrected));
      apb.get(counter_addr("SCRUB_DED"), data);
      check(data == 32'(doubles), $sformatf("%s: SCRUB_DED %0d, expected %0d", what, data,
                                            doubles));
    endtask

    // Reset, so the walk starts at row 0, and rows WalkRow and WalkRow + 1 of the last core
    // rewritten clean
    task walk_prepare(int core);
      do_reset(8);
      wait_init();
      scrub_restore_row(core, WalkRow);
      scrub_restore_row(core, WalkRow + 1);
      apb.set(RegIrqStatus, 32'hFFF);
      apb.set(RegIrqEnable, 1 << IrqSec | 1 << IrqDed);
    endtask

    // Row WalkRow of the last core has one flipped bit and is read in t, the start of a step
    // whose four input events read the synapse memory in t + 3 to t + 6. The write-back must
    // wait for t + 7, so SEC sets in t + 10, and the next row, with a double error, is read in
    // t + 8 and sets DED in t + 13. A W1C in t + 11 separates the two on the irq pin. The step
    // must start in t and take 22 cycles.
    task write_back_behind_step(int core);
      int t0;
      int tag;
      int t;
      int index;
      bit [31:0] data;
      string what = "write-back behind a step";
      walk_prepare(core);
      void'(scrub_flip(core, WalkRow, WalkSecBit));
      foreach (WalkDedBits[i]) void'(scrub_flip(core, WalkRow + 1, WalkDedBits[i]));

      pattern = PatQuiet;
      load_channels();
      set_front_end(1, 96, 96, 384);
      commit();
      run_engine();
      next_window = vif.next_cycle + 40;
      tag = open_window(t0, 1);
      for (int i = 0; i < WalkInputs; i++) irq_hit(tag, 2 * i, 0, IrqQuietAmp, t0 + 10 + i);
      t = idle_start(t0, 0);
      write_at(t - ScrubFirstRead - ScrubRowCycles * WalkRow, RegCtrl, 1 << CtrlScrubEn);
      write_at(t + 11, RegIrqStatus, 1 << IrqSec | 1 << IrqDed);
      read_at(t + 16, RegIrqStatus, data);
      check(!data[IrqSec] && data[IrqDed], $sformatf(
            "%s: IRQ_STATUS SEC %0d DED %0d in t + 16, expected 0 and 1", what, data[IrqSec],
            data[IrqDed]));
      write_at(t + WalkStop, RegCtrl, 0);
      wait_until(t + WalkStop + 4);
      expect_irq(t - 20, t + 9, 0, {what, ", before SEC"});
      expect_irq(t + 10, t + 11, 1, {what, ", SEC from t + 10"});
      expect_irq(t + 12, t + 12, 0, {what, ", SEC cleared in t + 11"});
      expect_irq(t + 13, t + WalkStop, 1, {what, ", DED from t + 13"});

      index = step_index(0);
      check(index >= 0 && hooks.step_start[index] == t &&
            hooks.step_cycles[index] == 18 + WalkInputs, $sformatf(
            "%s: the step must start in t = %0d and take %0d cycles, seen %0d and %0d", what, t,
            18 + WalkInputs, index < 0 ? -1 : hooks.step_start[index],
            index < 0 ? -1 : hooks.step_cycles[index]));
      walk_counters(1, 1, what);
      pause_engine();
      wait_paused();
    endtask

    // Paused, with the memory idle but for one weight write set up in t, which the walk reads
    // row WalkRow in. The write uses the memory somewhere in t + 1 to t + 3, its access cycles.
    // Loaded into the scrubbed row it cancels the write-back and the row reports nothing. Loaded
    // into another row of the core it must not: the write-back follows in t + 3 or t + 4, so SEC
    // sets in t + 6 or t + 7. Either way the row must be clean when the walk comes round again,
    // and both rows must read back as corrected or loaded.
    task write_back_meets_load(int core, bit same_row);
      int rows = syn_rows(core);
      int target = same_row ? WalkRow : WalkRow + WalkLoadOffset;
      int t;
      int waits;
      bit err;
      bit [31:0] data;
      bit [31:0] loaded[4];
      bit [31:0] original[4];
      bit [31:0] back[4];
      bit [31:0] expected[4];
      string what = "write-back and a load of another row";
      if (same_row) what = "write-back and a load of its own row";
      walk_prepare(core);
      scrub_restore_row(core, WalkRow + WalkLoadOffset);
      void'(scrub_flip(core, WalkRow, WalkSecBit));
      for (int w = 0; w < 4; w++) begin
        for (int b = 0; b < 4; b++) original[w][8*b+:8] = 8'(weight(core, WalkRow, 4 * w + b));
        loaded[w] = 32'h3C5A_96E1 ^ 32'(w << 8 | target);
      end

      // Staged ahead, so only the command meets the walk
      apb.set(RegTblIndex, 32'(TblWeight) << 16 | 32'(core * 512 + target));
      for (int w = 0; w < 4; w++) apb.set(RegTblData0 + 16'(4 * w), loaded[w]);
      apb.staging_known = 0;
      t = vif.next_cycle + 4 + ScrubFirstRead + ScrubRowCycles * WalkRow;
      write_at(t - ScrubFirstRead - ScrubRowCycles * WalkRow, RegCtrl,
               1 << CtrlPause | 1 << CtrlScrubEn);
      write_setup_in(t, RegTblCmd, TblCmdWrite, err, waits);
      check(!err && waits == 2, $sformatf(
            "%s: weight write set up in t ended with PSLVERR %0d after %0d wait states", what, err,
            waits));
      read_at(t + 5, RegIrqStatus, data);
      check(!data[IrqSec], $sformatf("%s: SEC set in t + 5, before its earliest set cycle", what));
      read_at(t + 8, RegIrqStatus, data);
      check(data[IrqSec] == !same_row, $sformatf("%s: IRQ_STATUS SEC %0d in t + 8, expected %0d",
                                                 what, data[IrqSec], !same_row));
      write_at(t + 20, RegIrqStatus, 32'hFFF);

      // The next pass over the row
      read_at(t + ScrubRowCycles * rows + 20, RegIrqStatus, data);
      check(!data[IrqSec] && !data[IrqDed], $sformatf(
            "%s: IRQ_STATUS SEC %0d DED %0d after the walk came round, expected both clear", what,
            data[IrqSec], data[IrqDed]));
      write_at(t + ScrubRowCycles * rows + 30, RegCtrl, 1 << CtrlPause);
      wait_cycles(8);
      walk_counters(!same_row, 0, what);
      if (same_row) expected = loaded;
      else expected = original;
      apb.table_read(TblWeight, core * 512 + WalkRow, back, err);
      check(!err && back == expected, $sformatf(
            "%s: row %0d reads %08h %08h %08h %08h, expected the %s row", what, WalkRow, back[3],
            back[2], back[1], back[0], same_row ? "loaded" : "corrected"));
      if (!same_row) begin
        apb.table_read(TblWeight, core * 512 + target, back, err);
        check(!err && back == loaded, $sformatf("%s: row %0d does not read back as loaded", what,
                                                target));
      end
    endtask

    // Both sizes. A scrub write-back held by a step of the engine and by a table load.
    task test_scrub_write_back_held();
      int core = num_cores - 1;
      fork
        watch_irq();
      join_none
      wait_init();
      load_weights();
      write_back_meets_load(core, 1);
      write_back_meets_load(core, 0);
      write_back_behind_step(core);
      expect_nonzero = '{"SCRUB_CORRECTED", "SCRUB_DED"};
    endtask

    // Both sizes, with the engine paused and the memory idle. Row WalkRow of the last core has
    // one flipped bit in half 0 and two in half 1, so it is not written back: DED sets in
    // t + 5, SEC stays clear and the next row, with one flipped bit, is read in t + 3 and sets
    // SEC in t + 9. The row comes round again N rows later and must set DED once more in
    // t + 3 * N + 1 + 5, the one write-back of the pass counted.
    task test_scrub_mixed_row_kept();
      int core = num_cores - 1;
      int rows = syn_rows(core);
      int t;
      int again;
      bit [31:0] data;
      string what = "row with one flipped bit in half 0 and two in half 1";
      fork
        watch_irq();
      join_none
      wait_init();
      load_weights();
      walk_prepare(core);
      foreach (WalkMixedBits[i]) void'(scrub_flip(core, WalkRow, WalkMixedBits[i]));
      void'(scrub_flip(core, WalkRow + 1, WalkSecBit));

      t = vif.next_cycle + 4 + ScrubFirstRead + ScrubRowCycles * WalkRow;
      again = t + ScrubRowCycles * rows + ScrubWriteBack;
      write_at(t - ScrubFirstRead - ScrubRowCycles * WalkRow, RegCtrl,
               1 << CtrlPause | 1 << CtrlScrubEn);
      write_at(t + 7, RegIrqStatus, 1 << IrqDed);
      read_at(t + 12, RegIrqStatus, data);
      check(data[IrqSec] && !data[IrqDed], $sformatf(
            "%s: IRQ_STATUS SEC %0d DED %0d in t + 12, expected 1 and 0", what, data[IrqSec],
            data[IrqDed]));
      write_at(t + 20, RegIrqStatus, 32'hFFF);
      write_at(again + ScrubDedDelay + 4, RegCtrl, 1 << CtrlPause);
      wait_until(again + ScrubDedDelay + 8);
      expect_irq(t - 20, t + 4, 0, {what, ", before DED"});
      expect_irq(t + 5, t + 7, 1, {what, ", DED from t + 5"});
      expect_irq(t + 8, t + 8, 0, {what, ", DED cleared in t + 7 and no SEC"});
      expect_irq(t + 9, t + 20, 1, {what, ", SEC of the next row from t + 9"});
      expect_irq(t + 21, again + ScrubDedDelay - 1, 0, {what, ", second pass before the row"});
      expect_irq(again + ScrubDedDelay, again + ScrubDedDelay + 4, 1, {what,
                                                                     ", DED on the second pass"});
      walk_counters(1, 2, what);
      expect_nonzero = '{"SCRUB_CORRECTED", "SCRUB_DED"};
    endtask

    // ========================================================================
    // TABLE READS AND ROWS THROUGH A RESET
    // ========================================================================
    localparam int StagingChannel = 5;
    localparam int StagingInput = 2;  // input with four mapped channels before the reset
    localparam int StagingNeuron = 256 + 2;  // layer 2 neuron 2
    localparam int StagingRow = 3;  // weight row of core 0
    localparam bit [31:0] StagingOnes = 32'hFFFF_FFFF;

    // TBL_DATA0 to 3 as they must read
    task staging_expect(bit [31:0] words[4], string what);
      for (int k = 0; k < 4; k++) begin
        bit [31:0] data;
        apb.get(RegTblData0 + 16'(4 * k), data);
        check(data == words[k], $sformatf("%s: TBL_DATA%0d reads 0x%08h, expected 0x%08h", what,
                                          k, data, words[k]));
      end
    endtask

    // Every staging word set to the given values, then the command
    task staging_command(int table_sel, int index, bit [31:0] words[4], int command,
                         bit refused, string what);
      apb.set(RegTblIndex, 32'(table_sel) << 16 | 32'(index));
      for (int k = 0; k < 4; k++) apb.set(RegTblData0 + 16'(4 * k), words[k]);
      apb.write_expect(RegTblCmd, command, refused, what);
      apb.staging_known = 0;
    endtask

    function int staging_fan_channel(int k);
      return (k % num_ports) * ch_per_port + 1 + k / num_ports;
    endfunction

    // Both sizes, paused and without windows. A read replaces all 128 staging bits, so bits
    // outside a channel or neuron row, DATA1 to DATA3 included, must read 0 after it, also after
    // a weight read filled them. Rows keep every field but mapped and enable through a reset,
    // and the reset frees the four places of an input.
    task test_tbl_read_clears_staging();
      bit [31:0] ones[4] = '{StagingOnes, StagingOnes, StagingOnes, StagingOnes};
      bit [31:0] weight_row[4] = '{32'h8091_A2B3, 32'hC4D5_E6F7, 32'h0819_2A3B, 32'h4C5D_6E7F};
      bit [31:0] channel_row[4];
      bit [31:0] neuron_row[4] = '{32'h0056_1234, 0, 0, 0};
      bit [31:0] kept_row[4];
      bit [31:0] mapped_row[4];
      bit [31:0] unmapped_row[4];
      bit [31:0] words[4];
      channel_row = '{channel_word(8'h12, 8'h34, 7, 1, 1), 0, 0, 0};
      kept_row = '{channel_row[0] & 32'h00FF_FFFF, 0, 0, 0};
      mapped_row = '{channel_word(8, 6, StagingInput, 1, 1), 0, 0, 0};
      unmapped_row = '{channel_word(8, 6, StagingInput, 0, 0), 0, 0, 0};
      wait_init();

      // Rows written with every bit outside their fields set
      words = ones;
      words[0] = channel_row[0] | 32'hFC00_0000;
      staging_command(TblChannel, StagingChannel, words, TblCmdWrite, 0, "channel write");
      words[0] = neuron_row[0] | 32'hFF00_8000;
      staging_command(TblNeuron, StagingNeuron, words, TblCmdWrite, 0, "neuron write");
      staging_command(TblWeight, StagingRow, weight_row, TblCmdWrite, 0, "weight write");

      // Reads over staging words of all ones
      staging_command(TblChannel, StagingChannel, ones, TblCmdRead, 0, "channel read");
      staging_expect(channel_row, "channel read over ones");
      staging_command(TblNeuron, StagingNeuron, ones, TblCmdRead, 0, "neuron read");
      staging_expect(neuron_row, "neuron read over ones");
      staging_command(TblWeight, StagingRow, ones, TblCmdRead, 0, "weight read");
      staging_expect(weight_row, "weight read over ones");

      // Reads straight after a weight read, with the staging words as it left them
      apb.write_expect(RegTblIndex, 32'(TblChannel) << 16 | StagingChannel, 0);
      apb.write_expect(RegTblCmd, TblCmdRead, 0, "channel read after a weight read");
      staging_expect(channel_row, "channel read after a weight read");
      apb.write_expect(RegTblIndex, 32'(TblWeight) << 16 | StagingRow, 0);
      apb.write_expect(RegTblCmd, TblCmdRead, 0, "weight read");
      apb.write_expect(RegTblIndex, 32'(TblNeuron) << 16 | StagingNeuron, 0);
      apb.write_expect(RegTblCmd, TblCmdRead, 0, "neuron read after a weight read");
      staging_expect(neuron_row, "neuron read after a weight read");

      // Four channels of different ports on one input, and a fifth refused
      for (int k = 0; k < 4; k++) begin
        staging_command(TblChannel, staging_fan_channel(k), mapped_row, TblCmdWrite, 0,
                        "channel mapped to the input");
      end
      staging_command(TblChannel, staging_fan_channel(4), mapped_row, TblCmdWrite, 1,
                      "fifth channel on the input");

      // Through a reset
      do_reset(8);
      wait_init();
      staging_command(TblChannel, StagingChannel, ones, TblCmdRead, 0, "channel read after reset");
      staging_expect(kept_row, "channel read after reset");
      staging_command(TblNeuron, StagingNeuron, ones, TblCmdRead, 0, "neuron read after reset");
      staging_expect(neuron_row, "neuron read after reset");
      staging_command(TblWeight, StagingRow, ones, TblCmdRead, 0, "weight read after reset");
      staging_expect(weight_row, "weight read after reset");
      for (int k = 0; k < 4; k++) begin
        staging_command(TblChannel, staging_fan_channel(k), ones, TblCmdRead, 0,
                        "fan-in channel read after reset");
        staging_expect(unmapped_row, "fan-in channel read after reset");
      end

      // The reset left no channel mapped, so the input takes four new ones
      staging_command(TblChannel, staging_fan_channel(4), mapped_row, TblCmdWrite, 0,
                      "first channel on the input after reset");
      for (int k = 0; k < 3; k++) begin
        staging_command(TblChannel, staging_fan_channel(k), mapped_row, TblCmdWrite, 0,
                        "channel mapped again after reset");
      end
      staging_command(TblChannel, staging_fan_channel(3), mapped_row, TblCmdWrite, 1,
                      "fifth channel on the input after reset");
      words = mapped_row;
      words[0][ChMappedBit] = 1'b0;
      staging_command(TblChannel, staging_fan_channel(3), words, TblCmdWrite, 0,
                      "unmapped channel naming the full input");
    endtask
