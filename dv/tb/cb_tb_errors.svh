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

    // One walk from row 0 after reset, with the row reloaded and flipped again first and every
    // row before it clean. Every core reads the row in c + 2 + 3 * row, so a single error sets
    // SEC in c + 8 + 3 * row and a double one DED in c + 7 + 3 * row, in all cores in the same
    // cycle. Only the bit of the kind under test is enabled, and its counter is read once, in
    // the set cycle or in the cycle before it. SCRUB_EN is cleared long before a walk can come
    // round to the row again.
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

    // ========================================================================
    // MEMBRANE PARITY CASES
    // ========================================================================
    localparam int ParityInputs = 8;  // inputs 0, 2, ..., 14 fire layer 1 neurons 0 to 7
    localparam int ParitySpikes1 = 8;
    localparam int ParitySpikes2 = 4;  // layer 2 neurons 0 to 3
    localparam int ParityAmp = 100;
    localparam int ParitySteps = 3;  // two steps of window F and the first of window N
    localparam int ParityClearLead = 5;  // W1C ahead of a later set cycle
    localparam int ParityTail = 60;  // from the start of N to the last reads of a case

    typedef enum int {
      AtLayer1,
      AtLayer2,
      AtReadout
    } parity_anchor_e;

    typedef struct {
      int core;
      int row;
      int lane;
      int bit_index;  // 0 to 15 membrane, 16 parity
      int step;  // 0 and 1 in F, 2 in N
      parity_anchor_e anchor;
      int offset;
    } parity_flip_t;

    function parity_flip_t pflip(int core, int row, int lane, int bit_index, int step,
                                 parity_anchor_e anchor, int offset);
      parity_flip_t flip;
      flip.core = core;
      flip.row = row;
      flip.lane = lane;
      flip.bit_index = bit_index;
      flip.step = step;
      flip.anchor = anchor;
      flip.offset = offset;
      return flip;
    endfunction

    // Row 0 holds layer 1 in every core, row 1 layer 2 in the layer 2 cores and the classes in
    // the readout core
    function int parity_kind(int core, int row);
      if (row == 0) return AtLayer1;
      if (core < num_cores / 2) return AtLayer2;
      if (core == num_cores / 2) return AtReadout;
      return -1;
    endfunction

    // Compares of a step with the planned event counts, F with every input neuron firing once
    // per step and N quiet
    function int parity_compare(int start, int step, int kind);
      int n_in = (step < 2) ? ParityInputs : 0;
      int n_s1 = (step < 2) ? ParitySpikes1 : 0;
      int n_s2 = (step < 2) ? ParitySpikes2 : 0;
      case (kind)
        AtLayer1: return start + n_in + 6;
        AtLayer2: return start + n_in + n_s1 + 11;
        default: return start + 18 + n_in + n_s1 + n_s2 - 2;
      endcase
    endfunction

    // One case in a window F of two steps with the same inputs in each and a quiet window N
    // behind it, whose first step reads what F leaves. Each flip is placed against a compare of its step and predicted from
    // the rules: the first compare of its row with the flip before it reads the flip, and one in
    // the compare to six cycles after it loses the flip. Each core and compare with a word of odd
    // parity is one error, set three cycles after the compare. A later set cycle is checked after
    // a W1C just ahead of it. The values that the flipped words give are left to the model.
    task parity_case(parity_flip_t flips[$], string what, ref bit poisoned[$],
                     ref bit [31:0] counted);
      int t0[2];
      int tag[2];
      int gsn[2];
      int start[ParitySteps];
      membrane_flip_t stored[$];
      int set_cycles[$];
      int errors = 0;
      bit read_in[2] = '{0, 0};
      int from;
      int last;
      int clear_cycle;
      bit [31:0] count;

      irq_only(IrqParity, from);
      irq_open(2, t0[0], tag[0], gsn[0]);
      irq_open(2, t0[1], tag[1], gsn[1]);
      for (int s = 0; s < 2; s++) begin
        for (int k = 0; k < ParityInputs; k++) begin
          irq_hit(tag[0], 2 * k, s, ParityAmp, t0[0] + s * period + 10 + k);
        end
      end
      start[0] = idle_start(t0[0], 0);
      start[1] = idle_start(t0[0], 1);
      start[2] = idle_start(t0[1], 0);

      // Readers, with the words of each core and compare
      begin
        int word_bits[string];
        string word_compare[string];  // core and compare of each word read
        int failed[string];
        foreach (flips[i]) begin
          parity_flip_t flip = flips[i];
          membrane_flip_t placed;
          int kind = parity_kind(flip.core, flip.row);
          int cycle = parity_compare(start[flip.step], flip.step, flip.anchor) + flip.offset;
          string fate = "";
          if (kind < 0) begin
            tb_error($sformatf("%s: row %0d of core %0d holds no layer", what, flip.row,
                               flip.core));
            continue;
          end
          for (int s = 0; s < ParitySteps && fate == ""; s++) begin
            int compare = parity_compare(start[s], s, kind);
            if (cycle < compare) begin
              string key = $sformatf("%0d %0d %0d", compare, flip.core, flip.lane);
              word_compare[key] = $sformatf("%0d %0d", compare, flip.core);
              fate = $sformatf("read by the compare in %0d of %s", compare,
                               (s < 2) ? $sformatf("step %0d of F", s) : "N");
              if (!word_bits.exists(key)) word_bits[key] = 0;
              word_bits[key] ^= 1 << flip.bit_index;
            end else if (cycle < compare + FlipWriteBack) begin
              fate = $sformatf("lost in the write-back of the compare in %0d", compare);
            end
          end
          check(fate != "", $sformatf("%s: flip %0d in %0d is read by no compare of the case",
                                      what, i, cycle));
          $display("PARITY %s: core %0d row %0d lane %0d bit %0d in %0d, %s", what, flip.core,
                   flip.row, flip.lane, flip.bit_index, cycle, fate);
          placed.cycle = cycle;
          placed.core = flip.core;
          placed.group = flip.lane / 4;
          placed.slot = flip.row;
          placed.bit_index = MembraneWord * (flip.lane % 4) + flip.bit_index;
          stored.push_back(placed);
        end

        // Several odd words of one core in one compare are one error
        foreach (word_bits[key]) begin
          if ($countones(word_bits[key]) % 2 == 1) failed[word_compare[key]] = 1;
        end
        foreach (failed[key]) begin
          int compare;
          void'($sscanf(key, "%d", compare));
          errors++;
          set_cycles.push_back(compare + 3);
        end
        set_cycles.sort();
        set_cycles = set_cycles.unique();
      end
      // Only a compare with an odd word poisons the window of its step
      foreach (set_cycles[i]) read_in[(set_cycles[i] - 3 >= start[2]) ? 1 : 0] = 1;

      fork
        apply_flips(stored, what);
      join_none

      // Status and pin around every set cycle
      foreach (set_cycles[i]) begin
        if (i > 0) begin
          clear_cycle = set_cycles[i] - ParityClearLead;
          check(clear_cycle > set_cycles[i-1] + 2, $sformatf(
                "%s: set cycles %0d and %0d too close to check apart", what, set_cycles[i-1],
                set_cycles[i]));
          write_at(clear_cycle, RegIrqStatus, 1 << IrqParity);
        end
        if (set_cycles[i] - 4 >= vif.next_cycle) begin
          expect_status(set_cycles[i] - 3, IrqParity, 0, what);
        end
        expect_status(set_cycles[i], IrqParity, 1, what);
      end
      last = start[2] + ParityTail;
      if (set_cycles.size() > 0) begin
        clear_cycle = set_cycles[$] + IrqClearDelay;
        write_at(clear_cycle, RegIrqStatus, 1 << IrqParity);
        expect_status(clear_cycle + 2, IrqParity, 0, what);
      end
      read_at(last, counter_addr("PARITY_ERRORS"), count);
      check(count == counted + errors, $sformatf("%s: PARITY_ERRORS %0d, expected %0d", what,
                                                 count, counted + errors));
      counted = count;
      expect_status(last + 3, IrqParity, 0, what);

      // irq high from each set cycle to the W1C after it
      wait_until(last + 5);
      if (set_cycles.size() == 0) begin
        expect_irq(from, last + 3, 0, what);
      end else begin
        expect_irq(from, set_cycles[0] - 1, 0, what);
        foreach (set_cycles[i]) begin
          int high_end = (i + 1 < set_cycles.size()) ? set_cycles[i+1] - ParityClearLead :
              set_cycles[i] + IrqClearDelay;
          int quiet_end = (i + 1 < set_cycles.size()) ? set_cycles[i+1] - 1 : last + 3;
          expect_irq(set_cycles[i], high_end, 1, what);
          expect_irq(high_end + 1, quiet_end, 0, what);
        end
      end

      // The plan's step times and event counts as the sequencer reports them
      for (int s = 0; s < 2; s++) begin
        int k = step_index(gsn[0] + s);
        check(k >= 0 && hooks.step_start[k] == start[s] &&
              hooks.step_counts[k][0] == ParityInputs &&
              hooks.step_counts[k][1] == ParitySpikes1, $sformatf(
              "%s: step %0d of F not run at S %0d with %0d inputs and %0d layer 1 spikes", what, s,
              start[s], ParityInputs, ParitySpikes1));
      end
      begin
        string outcome[2];
        foreach (outcome[w]) outcome[w] = read_in[w] ? "poisoned" : "clean";
        $display("PARITY %s: %0d errors, first set cycle %0d, F %s, N %s", what, errors,
                 set_cycles.size() > 0 ? set_cycles[0] : -1, outcome[0], outcome[1]);
      end
      poisoned.push_back(read_in[0]);
      poisoned.push_back(read_in[1]);
    endtask

    task parity_bring_up();
      bring_up(2);
      apb.set(RegL1Cfg, layer_cfg('h80));
      apb.set(RegL2Cfg, layer_cfg('h80));
      commit();
      pattern = PatQuiet;
    endtask

    function void parity_records(bit poisoned[$]);
      foreach (obs_rec[i]) begin
        bit [63:0] rec;
        void'($sscanf(obs_rec[i], "%h", rec));
        if (i >= poisoned.size()) break;
        check(rec[55:48] == 8'(i) && rec[61] == poisoned[i], $sformatf(
              "record %0d of window %0d poisoned %0d, expected %0d", i, rec[55:48], rec[61],
              poisoned[i]));
      end
      check(obs_rec.size() == poisoned.size(), $sformatf("%0d records, expected %0d",
                                                         obs_rec.size(), poisoned.size()));
    endfunction

    // A core with two layers has two compares in a step, and each row follows its own. At both
    // sizes core 0 hosts layers 1 and 2 and the readout core hosts layer 1 and the classes. At
    // full size cores 1 to 3 also host layer 2, and core 2 stands for them. Layer 1 fires eight
    // neurons, so the layer 2 compare comes 13 cycles after the layer 1 compare and a flip can
    // fall after the layer 1 write-back and before the layer 2 compare.
    task test_membrane_flip_between_compares();
      bit poisoned[$];
      bit [31:0] counted = 0;
      int other = (ch_per_port == ChPerPortFull) ? 2 : 0;
      int ro = num_cores / 2;
      parity_flip_t cases[$];
      string names[$];
      fork
        watch_irq();
      join_none
      parity_bring_up();

      cases.push_back(pflip(0, 1, 1, 14, 0, AtLayer1, FlipWriteBack));
      names.push_back("layer 2 row after the layer 1 write-back");
      cases.push_back(pflip(0, 1, 2, 15, 1, AtLayer1, 0));
      names.push_back("layer 2 row in the layer 1 compare");
      cases.push_back(pflip(0, 1, 0, 3, 0, AtLayer1, FlipWriteBack - 1));
      names.push_back("layer 2 row in the last cycle before the layer 1 write-back");
      cases.push_back(pflip(0, 1, 3, 13, 0, AtLayer2, -1));
      names.push_back("layer 2 row in the cycle before its compare");
      cases.push_back(pflip(0, 0, 3, 14, 0, AtLayer1, FlipWriteBack));
      names.push_back("layer 1 row after its write-back, read by step 1");
      cases.push_back(pflip(0, 0, 1, 14, 0, AtLayer1, 3));
      names.push_back("layer 1 row between its compare and write-back");
      cases.push_back(pflip(0, 0, 2, 12, 1, AtLayer2, -1));
      names.push_back("layer 1 row of the last step before the layer 2 compare, read by N");
      cases.push_back(pflip(0, 1, 1, 9, 0, AtLayer2, 0));
      names.push_back("layer 2 row in its compare");
      cases.push_back(pflip(other, 1, 1, 14, 1, AtLayer1, FlipWriteBack));
      names.push_back("layer 2 row of another layer 2 core after the layer 1 write-back");
      cases.push_back(pflip(ro, 1, 1, 15, 1, AtLayer1, FlipWriteBack));
      names.push_back("class row after the layer 1 write-back");
      cases.push_back(pflip(ro, 1, 2, 15, 0, AtReadout, FlipWriteBack));
      names.push_back("class row after its write-back, read by step 1");
      cases.push_back(pflip(ro, 0, 0, 14, 1, AtLayer1, 2));
      names.push_back("layer 1 row of the readout core between its compare and write-back");
      cases.push_back(pflip(ro, 0, 3, 2, 0, AtReadout, -1));
      names.push_back("layer 1 row of the readout core before the readout compare");

      foreach (cases[i]) begin
        parity_flip_t flips[$] = '{cases[i]};
        parity_case(flips, $sformatf("membrane flip, %s", names[i]), poisoned, counted);
        if (apb.aborted) return;
      end
      wait_records(poisoned.size());
      parity_records(poisoned);
      expect_nonzero = '{"PARITY_ERRORS"};
    endtask

    // Two flips read in one step: lanes of one row, one word (even parity, no error), both rows
    // of one core, two cores in one compare and two cores in two compares, the parity bit with a
    // membrane bit, one read and one lost flip in a core, and one bit flipped twice. The layer 2
    // flip beside the class flip keeps its neuron's spike, so the readout compare stays in place.
    task test_membrane_two_flips_one_step();
      bit poisoned[$];
      bit [31:0] counted = 0;
      int ro = num_cores / 2;
      int second = (ch_per_port == ChPerPortFull) ? 5 : 1;
      parity_flip_t cases[$][$];
      string names[$];
      fork
        watch_irq();
      join_none
      parity_bring_up();

      cases.push_back('{pflip(0, 0, 1, 2, 0, AtLayer1, -5), pflip(0, 0, 2, 3, 0, AtLayer1, -3)});
      names.push_back("two lanes of one row");
      cases.push_back('{pflip(0, 1, 2, 14, 0, AtLayer1, FlipWriteBack),
                        pflip(0, 1, 2, 13, 0, AtLayer1, FlipWriteBack + 1)});
      names.push_back("two bits of one word");
      cases.push_back('{pflip(0, 0, 1, 2, 0, AtLayer1, -4),
                        pflip(0, 1, 3, 3, 0, AtLayer1, FlipWriteBack + 1)});
      names.push_back("both rows of one core");
      cases.push_back('{pflip(0, 0, 1, 2, 0, AtLayer1, -6),
                        pflip(second, 0, 2, 4, 0, AtLayer1, -2)});
      names.push_back("two cores in one compare");
      cases.push_back('{pflip(0, 1, 0, 3, 1, AtLayer2, -2), pflip(ro, 1, 1, 15, 1, AtReadout, -2)});
      names.push_back("two cores in two compares");
      cases.push_back('{pflip(0, 0, 0, 5, 1, AtLayer1, -3), pflip(0, 0, 0, 16, 1, AtLayer1, -1)});
      names.push_back("a membrane bit and the parity bit of one word");
      cases.push_back('{pflip(0, 1, 1, 4, 0, AtLayer1, 2), pflip(0, 0, 2, 4, 0, AtLayer1, 3)});
      names.push_back("one read and one lost flip in one core");
      cases.push_back('{pflip(0, 0, 3, 9, 0, AtLayer1, -8), pflip(0, 0, 3, 9, 0, AtLayer1, -4)});
      names.push_back("one bit flipped twice");

      foreach (cases[i]) begin
        parity_case(cases[i], $sformatf("two membrane flips, %s", names[i]), poisoned, counted);
        if (apb.aborted) return;
      end
      wait_records(poisoned.size());
      parity_records(poisoned);
      expect_nonzero = '{"PARITY_ERRORS"};
    endtask
