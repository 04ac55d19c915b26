    // ========================================================================
    // SCRUBBER EVENTS OF SEVERAL CORES
    // ========================================================================
    localparam int MultiCases = 4;
    localparam int MultiRowFull = 40;
    localparam int MultiRowSmall = 2;
    localparam int MultiWriteBack = 4;  // last cycle of a row after its read
    localparam int MultiSecBits[8] = '{5, 66, 90, 140, 33, 100, 70, 130};

    // Both flipped bits of a double error lie in one half row, half 0 in even cores
    function int multi_ded_bit(int core, int index);
      return 72 * (core % 2) + (index == 0 ? 3 : 20 + core);
    endfunction

    function string core_list(int mask);
      string text = "";
      for (int c = 0; c < num_cores; c++) begin
        if (mask[c]) text = {text, (text == "") ? "" : " ", $sformatf("%0d", c)};
      end
      return (text == "") ? "none" : text;
    endfunction

    function string after_enable(int cycle, int enable_cycle);
      return (cycle < 0) ? "none" : $sformatf("c + %0d", cycle - enable_cycle);
    endfunction

    task multi_flip(int sec_mask, int ded_mask, int row, bit restore);
      for (int c = 0; c < num_cores; c++) begin
        if (sec_mask[c] && !restore) void'(scrub_flip(c, row, MultiSecBits[c]));
        if (ded_mask[c]) begin
          for (int i = 0; i < 2; i++) void'(scrub_flip(c, row, multi_ded_bit(c, i)));
        end
      end
    endtask

    task multi_counters(output bit [31:0] value[4]);
      string names[4] = '{"SCRUB_CORRECTED", "SCRUB_DED", "SEC_CORRECTED", "DED"};
      foreach (names[k]) apb.get(counter_addr(names[k]), value[k]);
    endtask

    // A walk that starts at row 0 after reset meets the flips of every core in the same row in
    // the same cycle. Rows are read in ascending order at one to four cycles each, so the row is
    // read from c + row + 1 to c + 4 * (row + 1) + 2. The scrubber is stopped once the row's
    // write-back is done and before any core can come round to the row again, so every flipped
    // row is read exactly once. The double errors are then flipped back, and a second walk over
    // every row must find nothing, because the single errors were written back.
    task scrub_multi_case(int sec_mask, int ded_mask, int row);
      int sec_count = $countones(sec_mask);
      int ded_count = $countones(ded_mask);
      int irq_bit[2] = '{IrqSec, IrqDed};
      bit expected[2];
      int shortest = 1 << 30;
      int longest = 0;
      int from;
      int enable_cycle;
      int row_read;
      int stop_cycle;
      int bound;
      int cycle;
      int seen[2] = '{-1, -1};
      int unseen[2] = '{-1, -1};
      int quiet_read = -1;
      int rise;
      bit [31:0] base[4];
      bit [31:0] count[4];
      bit [31:0] data;
      string what = $sformatf("scrub row %0d, SEC in cores %s, DED in cores %s", row,
                              core_list(sec_mask), core_list(ded_mask));
      expected = '{sec_count > 0, ded_count > 0};
      for (int c = 0; c < num_cores; c++) begin
        if (syn_rows(c) > longest) longest = syn_rows(c);
        if ((sec_mask[c] || ded_mask[c]) && syn_rows(c) < shortest) shortest = syn_rows(c);
      end

      // Flips with the scrubber off and the engine paused
      apb.set(RegCtrl, 1 << CtrlPause);
      multi_counters(base);
      multi_flip(sec_mask, ded_mask, row, 0);
      apb.set(RegIrqEnable, 0);
      apb.set(RegIrqStatus, 32'hFFF);
      apb.set(RegIrqEnable, 1 << IrqSec | 1 << IrqDed);
      from = vif.cycle_now + 1;

      // First walk
      enable_cycle = vif.next_cycle + 4;
      row_read = enable_cycle + ScrubRowCycles * (row + 1) + ScrubWalkSlack;
      stop_cycle = row_read + MultiWriteBack;
      bound = row_read + ScrubEventCycles;
      check(stop_cycle < enable_cycle + 1 + row + shortest, $sformatf(
            "%s: a core of %0d rows can read the row again before the stop in c + %0d", what,
            shortest, stop_cycle - enable_cycle));
      write_at(enable_cycle, RegCtrl, 1 << CtrlPause | 1 << CtrlScrubEn);

      // IRQ_STATUS every three cycles, with the stop in between and a read in the bound
      cycle = enable_cycle + row + 1;
      while (cycle <= bound && !apb.aborted) begin
        if (cycle > stop_cycle - ScrubReadSpacing && cycle < stop_cycle + 2) begin
          write_at(stop_cycle, RegCtrl, 1 << CtrlPause);
          cycle = stop_cycle + 2;
          continue;
        end
        if (cycle > bound - ScrubReadSpacing) cycle = bound;
        read_at(cycle, RegIrqStatus, data);
        foreach (seen[k]) begin
          if (data[irq_bit[k]] && seen[k] < 0) seen[k] = cycle;
          if (!data[irq_bit[k]]) unseen[k] = cycle;
        end
        if (!data[IrqSec] && !data[IrqDed]) quiet_read = cycle;
        if (cycle == enable_cycle + row + 1) begin
          check(!data[IrqSec] && !data[IrqDed], $sformatf(
                "%s: IRQ_STATUS 0x%03h read in c + %0d, before the row can be read", what,
                data[11:0], row + 1));
        end
        if (cycle == bound) break;
        cycle += ScrubReadSpacing;
      end
      check(stop_cycle < bound, $sformatf("%s: no stop before the bound", what));

      foreach (seen[k]) begin
        string name = (k == 0) ? "SEC" : "DED";
        if (!expected[k]) begin
          check(seen[k] < 0, $sformatf("%s: IRQ_STATUS %s set in c + %0d with no such error",
                                       what, name, seen[k] - enable_cycle));
        end else begin
          check(seen[k] >= 0 && unseen[k] < seen[k], $sformatf(
                "%s: IRQ_STATUS %s clear up to %s, bound c + %0d, first set read %s", what, name,
                after_enable(unseen[k], enable_cycle), bound - enable_cycle,
                after_enable(seen[k], enable_cycle)));
        end
      end

      // Counters, once every event of the reads up to the stop has been counted
      wait_until(stop_cycle + ScrubEventCycles + 4);
      multi_counters(count);
      check(count[0] == base[0] + sec_count, $sformatf(
            "%s: SCRUB_CORRECTED moved from %0d to %0d, expected +%0d", what, base[0], count[0],
            sec_count));
      check(count[1] == base[1] + ded_count, $sformatf(
            "%s: SCRUB_DED moved from %0d to %0d, expected +%0d", what, base[1], count[1],
            ded_count));
      check(count[2] == base[2] && count[3] == base[3], $sformatf(
            "%s: datapath SEC_CORRECTED %0d to %0d, DED %0d to %0d with no step run", what,
            base[2], count[2], base[3], count[3]));

      // irq follows the first bit to set and stays high
      wait_cycles(2);
      rise = irq_rise(from, vif.cycle_now - 1);
      begin
        int first = (seen[0] >= 0 && (seen[1] < 0 || seen[0] < seen[1])) ? seen[0] : seen[1];
        check(rise >= 0 && rise > quiet_read && (first < 0 || rise <= first), $sformatf(
              "%s: irq rose in %s, IRQ_STATUS clear in %s and set in %s", what,
              after_enable(rise, enable_cycle), after_enable(quiet_read, enable_cycle),
              after_enable(first, enable_cycle)));
      end
      if (rise >= 0) expect_irq(rise, vif.cycle_now - 1, 1, what);
      $display("SCRUB %s", $sformatf(
               "%s: SEC first shown in %s, DED in %s, irq in %s, bound c + %0d, counters +%0d +%0d",
               what, after_enable(seen[0], enable_cycle), after_enable(seen[1], enable_cycle),
               after_enable(rise, enable_cycle), bound - enable_cycle, count[0] - base[0],
               count[1] - base[1]));

      // Second walk over clean rows
      multi_flip(sec_mask, ded_mask, row, 1);
      apb.set(RegIrqStatus, 32'hFFF);
      multi_counters(base);
      enable_cycle = vif.next_cycle + 4;
      write_at(enable_cycle, RegCtrl, 1 << CtrlPause | 1 << CtrlScrubEn);
      stop_cycle = enable_cycle + ScrubRowCycles * longest + ScrubWalkSlack + MultiWriteBack;
      write_at(stop_cycle, RegCtrl, 1 << CtrlPause);
      wait_until(stop_cycle + ScrubEventCycles + 4);
      multi_counters(count);
      apb.get(RegIrqStatus, data);
      check(count[0] == base[0] && count[1] == base[1] && !data[IrqSec] && !data[IrqDed],
            $sformatf({"%s: a second walk over the repaired rows moved SCRUB_CORRECTED by %0d ",
                       "and SCRUB_DED by %0d, IRQ_STATUS 0x%03h"}, what, count[0] - base[0],
                      count[1] - base[1], data[11:0]));
    endtask

    // At small size the two cores take every case, one error of each kind in either order or
    // two of one kind. The row lies early in the walk, because core 1 holds only 20 rows and the
    // stop must come before a second pass.
    task test_scrub_multi_core_events();
      bit full = ch_per_port == ChPerPortFull;
      int row = full ? MultiRowFull : MultiRowSmall;
      int sec_mask[MultiCases];
      int ded_mask[MultiCases];
      if (full) begin
        sec_mask = '{'h02, 'hA6, 'h00, 'h55};
        ded_mask = '{'h10, 'h00, 'h49, 'hAA};
      end else begin
        sec_mask = '{'h1, 'h3, 'h0, 'h2};
        ded_mask = '{'h2, 'h0, 'h3, 'h1};
      end
      fork
        watch_irq();
      join_none
      wait_init();
      load_weights();
      for (int i = 0; i < MultiCases && !apb.aborted; i++) begin
        if (i > 0) begin
          do_reset(8);
          wait_init();
        end
        scrub_multi_case(sec_mask[i], ded_mask[i], row);
      end
      expect_nonzero = '{"SCRUB_CORRECTED", "SCRUB_DED"};
    endtask
