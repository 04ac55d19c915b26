    // ========================================================================
    // SCRUBBER STOP
    // ========================================================================
    localparam int StopRow = 6;  // row read in t, row 7 holds a double error and row 8 a single one
    localparam int StopDedBits[2] = '{72 + 3, 72 + 20};
    localparam int StopSecBit = 5;
    localparam int StopInputs = 4;  // quiet events on inputs 0, 2, 4 and 6, in t + 3 to t + 6
    localparam int StopCount = 26;  // SCRUB_DED read after t, past any delayed read
    localparam int StopRestart = 40;  // SCRUB_EN set again after t
    localparam int StopHalt = 24;  // SCRUB_EN cleared again after the restart

    // IRQ_STATUS with its first access in cycle, against the set cycles of SEC and DED (-1 for
    // none)
    task stop_expect_irq(int cycle, int sec_set, int ded_set, int t, string what);
      bit [31:0] data;
      bit sec = sec_set >= 0 && cycle >= sec_set;
      bit ded = ded_set >= 0 && cycle >= ded_set;
      read_at(cycle, RegIrqStatus, data);
      check(data[IrqSec] == sec && data[IrqDed] == ded, $sformatf(
            "%s: IRQ_STATUS SEC %0d DED %0d with first access in t + %0d, expected %0d and %0d",
            what, data[IrqSec], data[IrqDed], cycle - t, sec, ded));
    endtask

    // The walk starts at row 0 after a reset and reads row StopRow in t. SCRUB_EN is cleared by
    // a write completing in t + offset. With busy set the engine runs and one step reads the
    // synapse memory in t + 3 to t + 6, so a read decided in t + 2 must wait for t + 7 or later.
    // SCRUB_EN is set again in t + 40 with the memory idle, and the walk must go on with the row
    // after the last one read.
    task scrub_stop_case(int offset, bit busy);
      int core = busy ? num_cores - 1 : offset % num_cores;
      bit [31:0] ctrl_on = busy ? 1 << CtrlScrubEn : 1 << CtrlPause | 1 << CtrlScrubEn;
      bit [31:0] ctrl_off = busy ? 0 : 1 << CtrlPause;
      bit next_read = offset >= 2;
      int enable_cycle;
      int t;
      int again;
      int sec_set;
      int ded_set;
      int first;
      bit [31:0] data;
      string what = $sformatf("scrub stop, core %0d, SCRUB_EN cleared in t + %0d", core, offset);

      if (busy) what = {what, " with the memory busy in t + 3"};
      do_reset(8);
      wait_init();
      for (int c = 0; c < num_cores; c++) begin
        scrub_restore_row(c, StopRow + 1);
        scrub_restore_row(c, StopRow + 2);
      end
      foreach (StopDedBits[i]) void'(scrub_flip(core, StopRow + 1, StopDedBits[i]));
      void'(scrub_flip(core, StopRow + 2, StopSecBit));

      if (busy) begin
        int t0;
        int tag;
        pattern = PatQuiet;
        load_channels();
        set_front_end(1, 96, 96, 384);
        commit();
        run_engine();
        next_window = vif.next_cycle + 40;
        tag = open_window(t0, 1);
        for (int i = 0; i < StopInputs; i++) irq_hit(tag, 2 * i, 0, IrqQuietAmp, t0 + 10 + i);
        t = idle_start(t0, 0);
        enable_cycle = t - ScrubFirstRead - ScrubRowCycles * StopRow;
      end else begin
        enable_cycle = vif.next_cycle + 4;
        t = enable_cycle + ScrubFirstRead + ScrubRowCycles * StopRow;
      end
      write_at(enable_cycle, RegCtrl, ctrl_on);
      write_at(t + offset, RegCtrl, ctrl_off);

      // Row StopRow + 1 is read in t + 3 only when SCRUB_EN was still set in t + 2
      ded_set = next_read && !busy ? t + ScrubRowCycles + ScrubDedDelay : -1;
      stop_expect_irq(t + 5, -1, ded_set, t, what);
      stop_expect_irq(t + 8, -1, ded_set, t, what);
      read_at(t + StopCount, counter_addr("SCRUB_DED"), data);
      check(data == 32'(next_read), $sformatf("%s: SCRUB_DED %0d in t + %0d, expected %0d", what,
                                              data, StopCount, next_read));
      stop_expect_irq(t + StopCount + 3, -1, next_read ? t : -1, t, what);
      if (busy) begin
        int index = step_index(0);
        check(index >= 0 && hooks.step_start[index] == t &&
              hooks.step_cycles[index] == 18 + StopInputs, $sformatf(
              "%s: step 0 must start in t = %0d and take %0d cycles, seen %0d and %0d", what, t,
              18 + StopInputs, index < 0 ? -1 : hooks.step_start[index],
              index < 0 ? -1 : hooks.step_cycles[index]));
      end

      // The walk goes on from the row after the last one read
      write_at(t + StopRestart - 8, RegIrqStatus, 32'hFFF);
      again = t + StopRestart;
      write_at(again, RegCtrl, ctrl_on);
      if (next_read) begin
        sec_set = again + ScrubFirstRead + ScrubSecDelay;
        ded_set = -1;
        first = sec_set;
      end else begin
        ded_set = again + ScrubFirstRead + ScrubDedDelay;
        sec_set = again + ScrubFirstRead + ScrubRowCycles + ScrubSecDelay;
        first = ded_set;
      end
      for (int k = -1; k < 3; k++) stop_expect_irq(first + 3 * k, sec_set, ded_set, t, what);
      write_at(again + StopHalt, RegCtrl, ctrl_off);
      wait_cycles(8);
      apb.get(counter_addr("SCRUB_DED"), data);
      check(data == 1, $sformatf("%s: SCRUB_DED %0d after the restart, expected 1", what, data));
      apb.get(counter_addr("SCRUB_CORRECTED"), data);
      check(data == 1, $sformatf("%s: SCRUB_CORRECTED %0d after the restart, expected 1", what,
                                 data));
      $display("SCRUB STOP %s: row %0d read %0s the restart, SEC %0d and DED %0d after t", what,
               StopRow + 1, next_read ? "before" : "after", sec_set - t,
               ded_set < 0 ? -1 : ded_set - t);
      if (busy) begin
        pause_engine();
        wait_paused();
      end
    endtask

    // Both sizes. Each case starts with a reset so that the walk begins at row 0.
    task test_scrub_stop_boundary();
      wait_init();
      load_weights();
      for (int offset = 0; offset < 4; offset++) begin
        scrub_stop_case(offset, 0);
        if (apb.aborted) return;
      end
      scrub_stop_case(1, 1);
      scrub_stop_case(2, 1);
      expect_nonzero = '{"SCRUB_CORRECTED", "SCRUB_DED"};
    endtask

    // ========================================================================
    // TABLE READS OF ROWS WITH FLIPPED BITS
    // ========================================================================
    localparam int DoubleCases = 8;
    localparam int DoubleBits[DoubleCases][3] = '{
        '{3, 41, -1},  // two data bits in half 0
        '{72, 135, -1},  // two data bits in half 1
        '{17, 66, -1},  // a data bit and a check bit in half 0
        '{137, 142, -1},  // two check bits in half 1
        '{5, 60, 102},  // two in half 0, one in half 1
        '{22, 82, 83},  // one in half 0, two in half 1
        '{8, 80, -1},  // one in each half
        '{64, 71, 99}  // two check bits in half 0, one in half 1
    };

    // Row data bit of a stored bit (half 0 data 63:0, check 71:64, half 1 from 72), or -1 for a
    // check bit
    function int row_data_bit(int stored);
      int half = stored / 72;
      int offset = stored % 72;
      return offset < 64 ? 64 * half + offset : -1;
    endfunction

    // Words of a weight row as a table read must return them after the flips: a half with two
    // flipped bits as stored, a half with one corrected
    function void expected_row(bit [31:0] written[4], int bits[$], output bit [31:0] words[4]);
      int count[2] = '{0, 0};
      words = written;
      foreach (bits[i]) count[bits[i] / 72]++;
      foreach (bits[i]) begin
        int data_bit = row_data_bit(bits[i]);
        if (count[bits[i] / 72] >= 2 && data_bit >= 0) words[data_bit/32][data_bit%32] ^= 1'b1;
      end
    endfunction

    function string row_text(bit [31:0] words[4]);
      return $sformatf("%08h %08h %08h %08h", words[3], words[2], words[1], words[0]);
    endfunction

    task flipped_row_read(int core, int row, bit [31:0] written[4], int bits[$], string what);
      bit [31:0] back[4];
      bit [31:0] expected[4];
      bit err;
      apb.table_write(TblWeight, core * 512 + row, written, 4, err);
      check(!err, $sformatf("%s: weight row %0d of core %0d refused", what, row, core));
      foreach (bits[i]) void'(scrub_flip(core, row, bits[i]));
      apb.table_read(TblWeight, core * 512 + row, back, err);
      check(!err, $sformatf("%s: table read refused", what));
      expected_row(written, bits, expected);
      check(back == expected, $sformatf("%s: read %s, expected %s (written %s)", what,
                                        row_text(back), row_text(expected), row_text(written)));
    endtask

    // Both sizes, with the engine paused and every row rewritten before its flips
    task test_tbl_read_double_half();
      wait_init();
      for (int c = 0; c < DoubleCases; c++) begin
        int core = (c % 2 == 0) ? 0 : num_cores - 1;
        int row = (c % 2 == 0) ? 12 : 9;
        int bits[$];
        bit [31:0] written[4];
        string what = "flipped bits";
        for (int k = 0; k < 4; k++) written[k] = 32'h9E37_79B9 * 32'(4 * c + k + 1);
        for (int i = 0; i < 3; i++) begin
          if (DoubleBits[c][i] >= 0) begin
            bits.push_back(DoubleBits[c][i]);
            what = $sformatf("%s %0d", what, DoubleBits[c][i]);
          end
        end
        flipped_row_read(core, row, written, bits, $sformatf("core %0d row %0d, %s", core, row,
                                                             what));
        if (apb.aborted) return;
      end
    endtask

    // ========================================================================
    // UPPER HALF ROW AT THE SMALL SIZE
    // ========================================================================
    localparam int UpperRow = 9;  // written with every byte distinct, then read back
    localparam int UpperDedInput = 1;  // two flipped bits in half 1 of core 0
    localparam int UpperSecInput = 5;  // one flipped bit in half 1 of the last core
    localparam int UpperCleanInput = 2;
    localparam int UpperScrubSec = 10;  // row of core 0 with one flipped bit in half 1
    localparam int UpperScrubDed = 12;  // row of the last core with two
    localparam int UpperScrubStop = 48;  // before the second pass of the smallest core

    task upper_scrub_walk(int corrected, int doubles, string what);
      int enable_cycle = vif.next_cycle + 4;
      int sec_set = enable_cycle + ScrubFirstRead + ScrubRowCycles * UpperScrubSec + ScrubSecDelay;
      int ded_set = enable_cycle + ScrubFirstRead + ScrubRowCycles * UpperScrubDed + ScrubDedDelay;
      bit [31:0] data;
      write_at(enable_cycle, RegCtrl, 1 << CtrlPause | 1 << CtrlScrubEn);
      read_at(sec_set - 3, counter_addr("SCRUB_CORRECTED"), data);
      check(data == 0, $sformatf("%s: SCRUB_CORRECTED %0d in c + %0d", what, data,
                                 sec_set - 3 - enable_cycle));
      read_at(sec_set, counter_addr("SCRUB_CORRECTED"), data);
      check(data == 32'(corrected), $sformatf("%s: SCRUB_CORRECTED %0d in its set cycle c + %0d, expected %0d",
                                        what, data, sec_set - enable_cycle, corrected));
      read_at(ded_set, counter_addr("SCRUB_DED"), data);
      check(data == 32'(doubles), $sformatf("%s: SCRUB_DED %0d in its set cycle c + %0d, expected %0d",
                                      what, data, ded_set - enable_cycle, doubles));
      write_at(enable_cycle + UpperScrubStop, RegCtrl, 1 << CtrlPause);
      wait_cycles(8);
      apb.get(counter_addr("SCRUB_CORRECTED"), data);
      check(data == 32'(corrected), $sformatf("%s: SCRUB_CORRECTED %0d after the walk, expected %0d",
                                        what, data, corrected));
      apb.get(counter_addr("SCRUB_DED"), data);
      check(data == 32'(doubles), $sformatf("%s: SCRUB_DED %0d after the walk, expected %0d", what,
                                      data, doubles));
    endtask

    // Both sizes. The rest of a row beyond the lanes of a core is stored, read, decoded,
    // counted and scrubbed, so the checks hold at full size as well.
    task test_small_row_upper_half();
      int last = num_cores - 1;
      int inputs[3] = '{UpperDedInput, UpperSecInput, UpperCleanInput};
      bit poisoned[3] = '{1, 0, 0};
      bit [31:0] words[4];
      bit [31:0] back[4];
      bit [31:0] data;
      bit err;
      int records;

      // Every byte of the row is kept, one flip in half 1 corrected and two read as stored
      wait_init();
      load_channels();
      load_weights();
      for (int core = 0; core < num_cores; core += last) begin
        int bits[$] = '{};
        for (int lane = 0; lane < 16; lane++) words[lane/4][8*(lane%4)+:8] = 8'(17 * lane + 5 * core + 1);
        flipped_row_read(core, UpperRow, words, bits, $sformatf("core %0d row %0d, no flip", core,
                                                                UpperRow));
        bits = '{72 + 45};
        flipped_row_read(core, UpperRow, words, bits, $sformatf(
                         "core %0d row %0d, one flip in half 1", core, UpperRow));
        bits = '{72 + 45, 72 + 68};
        flipped_row_read(core, UpperRow, words, bits, $sformatf(
                         "core %0d row %0d, a data and a check bit in half 1", core, UpperRow));
        bits = '{72 + 10, 72 + 50};
        flipped_row_read(core, UpperRow, words, bits, $sformatf(
                         "core %0d row %0d, two data bits in half 1", core, UpperRow));
        scrub_restore_row(core, UpperRow);
      end

      // Datapath reads: a double error in half 1 poisons its window, a single one is corrected
      void'(scrub_flip(0, UpperDedInput, 72 + 12));
      void'(scrub_flip(0, UpperDedInput, 72 + 50));
      void'(scrub_flip(last, UpperSecInput, 72 + 33));
      set_front_end(1, 96, 96, 384);
      commit();
      run_engine();
      pattern = PatQuiet;
      next_window = vif.next_cycle + 32;
      records = obs_rec.size();
      foreach (inputs[i]) begin
        int t0;
        int tag = open_window(t0, 1);
        irq_hit(tag, inputs[i], 0, IrqQuietAmp, t0 + 10);
        next_window = t0 + 2 * period;
      end
      wait_records(records + 3);
      wait_cycles(8);
      foreach (inputs[i]) begin
        bit [63:0] rec;
        if (records + i >= obs_rec.size()) break;
        void'($sscanf(obs_rec[records+i], "%h", rec));
        check(rec[61] == poisoned[i], $sformatf(
              "window on input %0d: record %016h poisoned %0d, expected %0d", inputs[i], rec,
              rec[61], poisoned[i]));
      end
      apb.get(counter_addr("DED"), data);
      check(data == 1, $sformatf("DED %0d after a double error in half 1, expected 1", data));
      apb.get(counter_addr("SEC_CORRECTED"), data);
      check(data == 1, $sformatf("SEC_CORRECTED %0d after a single error in half 1, expected 1",
                                 data));
      apb.get(RegIrqStatus, data);
      check(data[IrqDed] && data[IrqSec], $sformatf("IRQ_STATUS 0x%03h after the half 1 errors",
                                                    data[11:0]));

      // Scrubber: the single error is written back, the double one is found again
      pause_engine();
      wait_paused();
      scrub_restore_row(0, UpperDedInput);
      scrub_restore_row(last, UpperSecInput);
      do_reset(8);
      wait_init();
      void'(scrub_flip(0, UpperScrubSec, 72 + 61));
      void'(scrub_flip(last, UpperScrubDed, 72 + 2));
      void'(scrub_flip(last, UpperScrubDed, 72 + 44));
      upper_scrub_walk(1, 1, "first walk over half 1 errors");
      do_reset(8);
      wait_init();
      upper_scrub_walk(0, 1, "second walk after the write-back");
      scrub_restore_row(last, UpperScrubDed);
      apb.table_read(TblWeight, UpperScrubSec, back, err);
      for (int w = 0; w < 4; w++) begin
        for (int b = 0; b < 4; b++) words[w][8*b+:8] = 8'(weight(0, UpperScrubSec, 4 * w + b));
      end
      check(!err && back == words, $sformatf("row %0d of core 0 after the write-back: %s, expected %s",
                                            UpperScrubSec, row_text(back), row_text(words)));
      expect_nonzero = '{"SCRUB_DED"};
    endtask

    // ========================================================================
    // TBL_CMD AS A WHOLE WORD
    // ========================================================================
    localparam int WholeValues = 12;
    localparam bit [31:0] WholeRefused[WholeValues] = '{
        32'h0000_0101, 32'h0000_0102, 32'h0000_0201, 32'h0001_0001, 32'h8000_0001, 32'h8000_0002,
        32'h0000_0003, 32'h0000_0005, 32'h0000_0006, 32'h0000_0009, 32'h0000_0000, 32'hFFFF_FFFF
    };

    // A TBL_CMD set up in the next cycle, with its PSLVERR and wait states
    task whole_command(bit [31:0] command, bit expect_err, int expect_waits, string what);
      int setup = vif.next_cycle + 1;
      bit err;
      wait_until(setup);
      apb.immediate = 1;
      apb.write(RegTblCmd, command, err);
      check(err == expect_err, $sformatf("%s: TBL_CMD 0x%08h PSLVERR %0d, expected %0d", what,
                                         command, err, expect_err));
      check(vif.cycle_now == setup + 1 + expect_waits, $sformatf(
            "%s: TBL_CMD 0x%08h took %0d wait states, expected %0d", what, command,
            vif.cycle_now - setup - 1, expect_waits));
    endtask

    task whole_staging(bit [31:0] words[4]);
      for (int k = 0; k < 4; k++) apb.set(RegTblData0 + 16'(4 * k), words[k]);
      apb.staging_known = 0;
    endtask

    function bit [31:0] whole_mask(int table_sel, int word);
      if (table_sel == TblWeight) return 32'hFFFF_FFFF;
      if (word > 0) return 32'h0;
      return table_sel == TblChannel ? 32'h03FF_FFFF : 32'h00FF_7FFF;
    endfunction

    // The row is written with first, second is staged, and every refused command must leave
    // both the row and the staging as they were
    task whole_table(int table_sel, int index, bit [31:0] first[4], bit [31:0] second[4],
                     int write_waits, int read_waits, string name);
      bit [31:0] data;
      apb.set(RegTblIndex, 32'(table_sel) << 16 | 32'(index));
      whole_staging(first);
      whole_command(TblCmdWrite, 0, write_waits, {name, " write"});
      whole_staging(second);
      foreach (WholeRefused[i]) begin
        whole_command(WholeRefused[i], 1, 0, {name, " refused command"});
        if (apb.aborted) return;
      end
      for (int k = 0; k < 4; k++) begin
        apb.get(RegTblData0 + 16'(4 * k), data);
        check(data == second[k], $sformatf(
              "%s: TBL_DATA%0d 0x%08h after the refused commands, staged 0x%08h", name, k, data,
              second[k]));
      end
      whole_command(TblCmdRead, 0, read_waits, {name, " read"});
      for (int k = 0; k < 4; k++) begin
        bit [31:0] mask = whole_mask(table_sel, k);
        apb.get(RegTblData0 + 16'(4 * k), data);
        check((data & mask) == (first[k] & mask), $sformatf(
              "%s: TBL_DATA%0d reads 0x%08h after the refused commands, written 0x%08h", name,
              k, data, first[k]));
      end
    endtask

    // Both sizes, paused after init. Channel and neuron rows use DATA0 only.
    task test_tbl_cmd_whole_word();
      bit [31:0] first[4];
      bit [31:0] second[4];
      wait_init();
      for (int k = 0; k < 4; k++) begin
        first[k] = 32'h1357_9BDF ^ 32'(k) << 28;
        second[k] = 32'h2468_ACE0 ^ 32'(k) << 24;
      end
      whole_table(TblWeight, 3, first, second, 2, 4, "weight row 3 of core 0");
      first = '{channel_word(8, 6, 9, 1, 1), 0, 0, 0};
      second = '{channel_word(20, 30, 10, 1, 0), 0, 0, 0};
      whole_table(TblChannel, 5, first, second, 3, 2, "channel 5");
      first = '{32'h0056_1234, 0, 0, 0};
      second = '{32'h00A9_0765, 0, 0, 0};
      whole_table(TblNeuron, 3, first, second, 3, 3, "neuron 3 of layer 1");
    endtask

    // ========================================================================
    // MASK AND RELEASE IN ONE UPDATE
    // ========================================================================
    localparam int SameLength = 10;
    localparam int SameRounds = 3;
    localparam int SameOn[SameRounds] = '{2, 2, 3};
    localparam int SameOff[SameRounds] = '{8, 8, 3};
    localparam int SameRelease[SameRounds] = '{0, 1, 0};
    localparam int SameArrival = 10;  // hit after the start of its step, sealing the step before
    localparam int SameRead = 50;  // MASK_STATUS read after the start of a step

    // Mask state that each step's hits meet for a channel with one hit above its threshold in
    // every step from step 0 and none in the 64 steps before. Both rules use the state before
    // the update.
    function void same_expected(int round, output bit masked[SameLength], output bit after);
      bit state = 0;
      int mask_step = 0;
      for (int g = 0; g < SameLength; g++) begin
        int count = g + 1;
        bit release_now = state && count <= SameOff[round] && g - mask_step >= SameRelease[round];
        bit engage = !state && count >= SameOn[round] && SameOn[round] != 0;
        masked[g] = state;
        state = (state && !release_now) || engage;
        if (engage) mask_step = g;
      end
      after = state;
    endfunction

    task same_round(int round);
      int channels[2];
      int t0;
      int tag;
      int records = obs_rec.size();
      int expected_hits = 0;
      bit masked[SameLength];
      bit after;
      bit [31:0] base;
      bit [31:0] data;
      bit [63:0] rec;
      string pattern_text = "";
      string what = $sformatf("MASK_ON %0d, MASK_OFF %0d, RELEASE_STEPS %0d", SameOn[round],
                              SameOff[round], SameRelease[round]);

      channels[0] = 3 + round;
      channels[1] = (num_ports - 1) * ch_per_port + 3 + round;
      same_expected(round, masked, after);
      foreach (masked[g]) begin
        expected_hits += masked[g];
        pattern_text = {pattern_text, masked[g] ? "M" : "."};
      end
      apb.set(RegMaskCfg, 32'(SameOn[round]) | 32'(SameOff[round]) << 8);
      apb.set(RegReleaseSteps, SameRelease[round]);
      apb.get(counter_addr("MASKED"), base);
      next_window = vif.next_cycle + 32;
      tag = open_window(t0, SameLength);
      for (int g = 0; g < SameLength; g++) begin
        foreach (channels[i])
          irq_hit(tag, channels[i], g, 100 + g + 3 * i, t0 + g * period + SameArrival);
      end

      // State after the update of the step before, read in the middle of each step
      for (int g = 0; g < SameLength; g++) begin
        int last_word = -1;
        int cycle = t0 + g * period + SameRead;
        foreach (channels[i]) begin
          int word = channels[i] / 32;
          if (word != last_word) begin
            read_at(cycle, RegMaskStatus + 16'(4 * word), data);
            cycle += 3;
          end
          last_word = word;
          check(data[channels[i]%32] == masked[g], $sformatf(
                "%s: channel %0d auto-masked %0d in step %0d, expected %0d (%s)", what,
                channels[i], data[channels[i]%32], g, masked[g], pattern_text));
        end
      end

      wait_records(records + 1);
      wait_cycles(8);
      foreach (channels[i]) begin
        apb.get(RegMaskStatus + 16'(4 * (channels[i] / 32)), data);
        check(data[channels[i]%32] == after, $sformatf(
              "%s: channel %0d auto-masked %0d after the window, expected %0d", what,
              channels[i], data[channels[i]%32], after));
      end
      apb.get(counter_addr("MASKED"), data);
      check(data - base == 32'(2 * expected_hits), $sformatf(
            "%s: MASKED rose by %0d, expected %0d (%s)", what, data - base, 2 * expected_hits,
            pattern_text));
      if (obs_rec.size() > records) begin
        void'($sscanf(obs_rec[records], "%h", rec));
        check(int'(rec[47:36]) == 2 * expected_hits, $sformatf(
              "%s: record shows %0d masked hits, expected %0d", what, rec[47:36],
              2 * expected_hits));
      end
      $display("MASK %s: steps %s, %0d masked hits per channel", what, pattern_text,
               expected_hits);
    endtask

    // Both sizes. Each round takes fresh channels on the first and the last port, so their
    // counts start at zero.
    task test_mask_release_same_update();
      bring_up(SameLength);
      pattern = PatQuiet;
      for (int round = 0; round < SameRounds; round++) begin
        same_round(round);
        if (apb.aborted) return;
      end
      expect_nonzero = '{"MASKED", "BINNED"};
    endtask

    // ========================================================================
    // ACCESS SET UP IN RESET
    // ========================================================================
    typedef struct {
      bit write;
      bit [15:0] addr;
      bit [31:0] data;
      bit [3:0] strb;
      bit error;
    } setup_case_t;

    // A reset of the given length whose last cycle holds the setup cycle of an access. The
    // access is decoded in cycle 0 and completes after one wait state more than usual.
    task reset_with_setup(int cycles, setup_case_t access, output bit [31:0] rdata,
                          output bit err, output int done);
      int limit = 16;
      apb.lock.get(1);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      for (int p = 0; p < num_ports; p++) dig[p].flush();
      timing.flush();
      win_t0.delete();
      win_period.delete();
      win_last.delete();
      repeat (cycles - 1) @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.pwrite = access.write;
      vif.paddr = access.addr;
      vif.pwdata = access.write ? access.data : 32'h0;
      vif.pstrb = access.write ? access.strb : 4'h0;
      vif.pprot = 3'b000;
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      vif.penable = 1'b1;
      do begin
        @(negedge vif.clk);
        limit--;
      end while (!vif.apb_done && limit > 0);
      done = vif.apb_done ? vif.cycle_now : -1;
      rdata = vif.apb_rdata;
      err = vif.apb_err;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      apb.immediate = 1;
      apb.staging_known = 0;
      stim_end = 0;
      apb.lock.put(1);
    endtask

    // Both sizes. Reads complete in cycle 2 and writes in cycle 1, and PSLVERR is decided in
    // cycle 0. Nothing at the pins can change a register in cycle 0 after a reset, so the
    // values of cycle 1 equal those of cycle 0 here, and the reads check the values of init.
    task test_read_setup_in_reset();
      setup_case_t cases[$];
      bit [31:0] rdata;
      bit err;
      int done;
      cases.push_back('{0, RegStatus, 0, 0, 0});
      cases.push_back('{0, 16'h054, 0, 0, 1});
      cases.push_back('{0, RegStatus + 2, 0, 0, 1});
      cases.push_back('{0, counter_addr("ACCEPTED"), 0, 0, 0});
      cases.push_back('{1, RegIrqEnable, 32'h5A5, 4'hF, 0});
      cases.push_back('{1, RegId, 32'h0, 4'hF, 1});
      cases.push_back('{1, RegHitLatency, 32'd1024, 4'hF, 1});
      cases.push_back('{1, RegHitLatency, 32'd200, 4'hF, 0});
      cases.push_back('{1, RegCtrl, 32'h2, 4'h3, 1});
      cases.push_back('{1, RegTblCmd, TblCmdRead, 4'hF, 1});
      cases.push_back('{1, RegCtrl, 32'h0, 4'hF, 0});
      wait_init();
      foreach (cases[i]) begin
        setup_case_t access = cases[i];
        int cycles = (i % 2 == 0) ? 1 : 5;
        string what = $sformatf("%s of 0x%03h set up in the last cycle of a %0d-cycle reset",
                                access.write ? "write" : "read", access.addr, cycles);
        reset_with_setup(cycles, access, rdata, err, done);
        check(done == (access.write ? 1 : 2), $sformatf("%s: completed in cycle %0d, expected %0d",
                                                        what, done, access.write ? 1 : 2));
        check(err == access.error, $sformatf("%s: PSLVERR %0d, expected %0d", what, err,
                                             access.error));

        // Follow-up reads during init
        if (!access.write && access.addr == RegStatus) begin
          check(rdata == 32'h0000_0018, $sformatf("%s: STATUS 0x%08h, expected 0x00000018", what,
                                                  rdata));
        end else if (!access.write && !access.error) begin
          check(rdata == 0, $sformatf("%s: read 0x%08h, expected 0", what, rdata));
        end else if (access.addr == RegIrqEnable) begin
          apb.read_expect(RegIrqEnable, 32'h5A5, .what(what));
        end else if (access.addr == RegHitLatency) begin
          apb.read_expect(RegHitLatency, access.error ? 96 : 200, .what(what));
          apb.read_expect(RegStatus, access.error ? 32'h18 : 32'h08, .what(what));
        end else if (access.addr == RegCtrl) begin
          apb.read_expect(RegCtrl, access.error ? 32'h1 : 32'h0, .what(what));
        end else if (access.addr == RegId) begin
          apb.read_expect(RegId, 32'hCB5E_0100, .what(what));
        end
        $display("SETUP IN RESET %s: done in cycle %0d, PSLVERR %0d, data 0x%08h", what, done,
                 err, rdata);
        if (apb.aborted) return;
      end
      wait_init();
    endtask
