    // ========================================================================
    // SCRUBBER EVENTS OF SEVERAL CORES
    // ========================================================================
    localparam int MultiCases = 4;
    localparam int MultiRowFull = 40;
    localparam int MultiRowSmall = 2;
    localparam int MultiStopDelay = 6;  // SCRUB_EN cleared after the last set cycle
    localparam int MultiSecBits[8] = '{5, 66, 90, 140, 33, 100, 70, 130};

    typedef struct {
      int sec_mask;  // one flipped bit
      int both_mask;  // a second single flip in the other half
      int ded_mask;  // two flipped bits in one half
    } multi_case_t;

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

    function string multi_name(multi_case_t flips, int row);
      return $sformatf("scrub row %0d, SEC in cores %s (both halves in %s), DED in cores %s", row,
                       core_list(flips.sec_mask), core_list(flips.both_mask),
                       core_list(flips.ded_mask));
    endfunction

    function string after_enable(int cycle, int enable_cycle);
      return (cycle < 0) ? "no cycle" : $sformatf("c + %0d", cycle - enable_cycle);
    endfunction

    task multi_flip(multi_case_t flips, int row, bit ded_only);
      for (int c = 0; c < num_cores; c++) begin
        if (flips.sec_mask[c] && !ded_only) begin
          void'(scrub_flip(c, row, MultiSecBits[c]));
          if (flips.both_mask[c]) void'(scrub_flip(c, row, (MultiSecBits[c] + 72) % 144));
        end
        if (flips.ded_mask[c]) begin
          for (int i = 0; i < 2; i++) void'(scrub_flip(c, row, multi_ded_bit(c, i)));
        end
      end
    endtask

    // One walk from row 0 after reset over rows that are all clean but the given row, which is
    // reloaded and flipped again first. Every core reads it as row k = row of its walk in
    // c + 2 + 3 * k, so a single error sets SEC in c + 8 + 3 * k and a double one DED in
    // c + 7 + 3 * k, in every core in the same cycle. Only the bit of the event kind under test
    // is enabled, so irq rises exactly in its set cycle. Its counter is read once, in the set
    // cycle or the cycle before it. SCRUB_EN is cleared long before the walk can come round to
    // the row again, so each row is found once.
    task multi_walk(multi_case_t flips, int row, int kind, bit in_set_cycle);
      int count[2] = '{$countones(flips.sec_mask), $countones(flips.ded_mask)};
      int irq_bit[2] = '{IrqSec, IrqDed};
      string name[2] = '{"SEC", "DED"};
      bit [15:0] count_addr[2];
      int set_cycle[2];
      int from;
      int enable_cycle;
      int read_cycle;
      int stop_cycle;
      int rise;
      bit [31:0] data;
      bit [31:0] value[2];
      string count_name[2] = '{"SCRUB_CORRECTED", "SCRUB_DED"};
      string read_text;
      string what;
      if (in_set_cycle) read_text = "set cycle";
      else read_text = "cycle before it";
      what = $sformatf("%s, %s walk, counter read in the %s", multi_name(flips, row), name[kind],
                       read_text);
      foreach (count_addr[k]) count_addr[k] = counter_addr(count_name[k]);

      do_reset(8);
      wait_init();
      for (int c = 0; c < num_cores; c++) begin
        if (flips.sec_mask[c] || flips.ded_mask[c]) scrub_restore_row(c, row);
      end
      multi_flip(flips, row, 0);
      apb.set(RegIrqEnable, 0);
      apb.set(RegIrqStatus, 32'hFFF);
      apb.set(RegIrqEnable, 1 << irq_bit[kind]);
      from = vif.cycle_now + 1;
      apb.get(RegIrqStatus, data);
      check(data[11:0] == 0, $sformatf("%s: IRQ_STATUS 0x%03h ahead of the walk", what,
                                       data[11:0]));

      enable_cycle = vif.next_cycle + 4;
      set_cycle[0] = enable_cycle + 8 + 3 * row;
      set_cycle[1] = enable_cycle + 7 + 3 * row;
      write_at(enable_cycle, RegCtrl, 1 << CtrlPause | 1 << CtrlScrubEn);

      // Counter in or before the set cycle, then IRQ_STATUS once both kinds are set
      read_cycle = set_cycle[kind] - (in_set_cycle ? 0 : 1);
      read_at(read_cycle, count_addr[kind], data);
      check(data == (in_set_cycle ? count[kind] : 0), $sformatf(
            "%s: %s read %0d with first access in c + %0d, set cycle c + %0d, expected %0d",
            what, count_name[kind], data, read_cycle - enable_cycle,
            set_cycle[kind] - enable_cycle, in_set_cycle ? count[kind] : 0));
      read_at(read_cycle + ScrubReadSpacing, RegIrqStatus, data);
      foreach (irq_bit[k]) begin
        check(data[irq_bit[k]] == (count[k] > 0), $sformatf(
              "%s: IRQ_STATUS %s read %0d in c + %0d, expected %0d", what, name[k],
              data[irq_bit[k]], read_cycle + ScrubReadSpacing - enable_cycle, count[k] > 0));
      end

      // Both counters once the walk has stopped
      stop_cycle = set_cycle[0] + MultiStopDelay;
      write_at(stop_cycle, RegCtrl, 1 << CtrlPause);
      wait_until(stop_cycle + 8);
      foreach (value[k]) apb.get(count_addr[k], value[k]);
      check(value[0] == count[0] && value[1] == count[1], $sformatf(
            "%s: SCRUB_CORRECTED %0d and SCRUB_DED %0d after the walk, expected %0d and %0d",
            what, value[0], value[1], count[0], count[1]));

      // irq rises in the set cycle if the kind was found
      wait_cycles(2);
      rise = irq_rise(from, vif.cycle_now - 1);
      if (count[kind] > 0) begin
        check(rise == set_cycle[kind], $sformatf("%s: irq rose in %s, expected c + %0d", what,
                                                 after_enable(rise, enable_cycle),
                                                 set_cycle[kind] - enable_cycle));
        if (rise >= 0) expect_irq(rise, vif.cycle_now - 1, 1, what);
      end else begin
        expect_irq(from, vif.cycle_now - 1, 0, what);
      end
      $display("SCRUB %s: counters %0d %0d, irq in %s", what, value[0], value[1],
               after_enable(rise, enable_cycle));
    endtask

    // Every event kind of the case in two walks, then the double errors are flipped back and a
    // walk over every row must find nothing, because the single errors were written back and the
    // double ones were left alone
    task scrub_multi_case(multi_case_t flips, int row);
      int longest = 0;
      int enable_cycle;
      int stop_cycle;
      bit [31:0] corrected;
      bit [31:0] doubles;
      bit [31:0] status;
      string what = multi_name(flips, row);
      for (int c = 0; c < num_cores; c++) if (syn_rows(c) > longest) longest = syn_rows(c);
      for (int kind = 0; kind < 2; kind++) begin
        if ((kind == 0 ? flips.sec_mask : flips.ded_mask) == 0) continue;
        multi_walk(flips, row, kind, 0);
        multi_walk(flips, row, kind, 1);
      end
      if (apb.aborted) return;

      multi_flip(flips, row, 1);
      apb.set(RegIrqStatus, 32'hFFF);
      enable_cycle = vif.next_cycle + 4;
      write_at(enable_cycle, RegCtrl, 1 << CtrlPause | 1 << CtrlScrubEn);
      stop_cycle = enable_cycle + 4 * longest + MultiStopDelay;
      write_at(stop_cycle, RegCtrl, 1 << CtrlPause);
      wait_until(stop_cycle + 8);
      apb.get(counter_addr("SCRUB_CORRECTED"), corrected);
      apb.get(counter_addr("SCRUB_DED"), doubles);
      apb.get(RegIrqStatus, status);
      check(corrected == $countones(flips.sec_mask) && doubles == $countones(flips.ded_mask) &&
            !status[IrqSec] && !status[IrqDed], $sformatf(
            {"%s: a walk over the repaired rows left SCRUB_CORRECTED %0d, SCRUB_DED %0d and ",
             "IRQ_STATUS 0x%03h"}, what, corrected, doubles, status[11:0]));
    endtask

    // At small size the two cores take every case, one error of each kind in either order, two
    // of one kind, and a row with a single error in both halves. The first case of each size has
    // one single error and one double error. The counters and IRQ_STATUS read in the set cycles
    // need the walk timing with the synapse memory idle, so the engine stays paused.
    task test_scrub_multi_core_events();
      bit full = ch_per_port == ChPerPortFull;
      int row = full ? MultiRowFull : MultiRowSmall;
      multi_case_t cases[MultiCases];
      if (full) begin
        cases = '{'{'h02, 'h00, 'h10}, '{'hA6, 'h20, 'h00}, '{'h00, 'h00, 'h49},
                  '{'h55, 'h04, 'hAA}};
      end else begin
        cases = '{'{'h1, 'h0, 'h2}, '{'h3, 'h2, 'h0}, '{'h0, 'h0, 'h3}, '{'h2, 'h0, 'h1}};
      end
      fork
        watch_irq();
      join_none
      wait_init();
      load_weights();
      foreach (cases[i]) begin
        if (apb.aborted) break;
        scrub_multi_case(cases[i], row);
      end
      expect_nonzero = '{"SCRUB_CORRECTED", "SCRUB_DED"};
    endtask
