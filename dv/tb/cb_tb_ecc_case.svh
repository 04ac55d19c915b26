    // ========================================================================
    // BOTH HALVES OF ONE W1 ROW
    // ========================================================================
    localparam int CaseCore = 3;
    localparam int CaseRow = 222;
    localparam int CaseAmp = 255;
    localparam int CasePeriod = 72;
    localparam int CaseDelay = 288;
    localparam bit [31:0] CaseL1Cfg = 32'h8C0;  // decay 0xC0, per-neuron thresholds
    localparam int CaseShed[3] = '{32, 16, 4};  // cost 70, below the period
    localparam int CaseHitOffset = 10;  // hit arrival after T0
    localparam int CaseBusSlot = 3;  // the only input event, S + 3
    localparam int CaseSetDelay = 5;
    localparam int CaseEndRead = 8;  // both counters read from E + 8
    localparam int CaseQuiet = 20;

    typedef enum int {
      CaseDouble,  // two flipped bits in each half
      CaseSingle,  // one flipped bit in each half
      CaseMixed,  // one in half 0, two in half 1
      CaseClean
    } case_kind_e;

    // Positive weights in all sixteen lanes, every one above the threshold at amplitude 255
    function int case_weight(int lane);
      return 9 + 7 * lane;
    endfunction

    // Stored bit of a weight bit, in the numbering of flip_weight_bit
    function int case_bit(int lane, int position);
      return 72 * (lane / 8) + 8 * (lane % 8) + position;
    endfunction

    // Sign bits turn a weight negative, so an uncorrected single flip silences its lane
    function void case_flips(case_kind_e kind, ref int bits[$]);
      bits.delete();
      case (kind)
        CaseDouble: bits = '{case_bit(1, 7), case_bit(6, 2), case_bit(9, 4), case_bit(14, 7)};
        CaseSingle: bits = '{case_bit(3, 7), case_bit(12, 7)};
        CaseMixed: bits = '{case_bit(3, 7), case_bit(9, 4), case_bit(14, 7)};
        default: ;
      endcase
    endfunction

    function string case_name(case_kind_e kind);
      case (kind)
        CaseDouble: return "two flipped bits in each half";
        CaseSingle: return "one flipped bit in each half";
        CaseMixed: return "one flipped bit in half 0 and two in half 1";
        default: return "clean row";
      endcase
    endfunction

    // Counter steps of the read (SEC_CORRECTED, DED) and the lanes of core 3 that fire
    function void case_expect(case_kind_e kind, output int steps[2], output int fired);
      case (kind)
        CaseDouble: begin
          steps = '{0, 2};
          fired = 'h0000;
        end
        CaseSingle: begin
          steps = '{2, 0};
          fired = 'hFFFF;
        end
        CaseMixed: begin
          steps = '{1, 1};
          fired = 'h00FF;
        end
        default: begin
          steps = '{0, 0};
          fired = 'hFFFF;
        end
      endcase
    endfunction

    // Tables and shadows, written while paused from reset
    task case_bring_up();
      bit err;
      bit [31:0] words[4];
      wait_init();
      if (apb.aborted) return;
      pause_engine();

      // Synapse rows
      for (int core = 0; core < num_cores; core++) begin
        for (int row = 0; row < syn_rows(core); row++) begin
          words = '{0, 0, 0, 0};
          if (core == CaseCore && row == CaseRow) begin
            for (int lane = 0; lane < 16; lane++) begin
              words[lane/4][8*(lane%4)+:8] = 8'(case_weight(lane));
            end
          end
          apb.table_write(TblWeight, core * 512 + row, words, 4, err);
          check(!err, $sformatf("weight row %0d of core %0d refused", row, core));
          if (apb.aborted) return;
        end
      end

      // Channel c to input c
      for (int ch = 0; ch < num_channels(); ch++) begin
        words = '{channel_word(0, 0, ch, 1, 1), 0, 0, 0};
        apb.table_write(TblChannel, ch, words, 1, err);
        check(!err, $sformatf("channel %0d table write refused", ch));
      end

      // Thresholds, 1 for the lanes of core 3 in layer 1
      for (int layer = 0; layer < 3; layer++) begin
        int size = num_cores * core_lanes;
        if (layer == 1) size = size / 2;
        if (layer == 2) size = core_lanes;
        for (int n = 0; n < size; n++) begin
          int threshold = 32767;
          if (layer == 0 && n / core_lanes == CaseCore) threshold = 1;
          words = '{32'(threshold) | 32'hC0 << 16, 0, 0, 0};
          apb.table_write(TblNeuron, layer * 256 + n, words, 1, err);
          check(!err, $sformatf("neuron %0d of layer %0d refused", n, layer));
        end
      end

      // Shadows
      set_front_end(1, CasePeriod, 0, CaseDelay);
      apb.set(RegL1Cfg, CaseL1Cfg);
      apb.set(RegTrigClassMask, 0);
      apb.set(RegShedInputs, CaseShed[0]);
      apb.set(RegShedSpikes1, CaseShed[1]);
      apb.set(RegShedSpikes2, CaseShed[2]);
      commit();
      run_engine();
      next_window = vif.next_cycle + 32;
    endtask

    // One window with one hit on channel 222. The row is read on the bus in S + 3 in every
    // core, so SEC and DED are set and both counters show the read from S + 8. Only the
    // interrupt bit of the counter under test is enabled, and that counter is read once, in
    // the set cycle or one cycle before it, because two reads cannot be one cycle apart.
    task case_window(case_kind_e kind, int count_kind, int lead, string what,
                     ref bit poisoned[$], ref int totals[2]);
      bit [15:0] count_addr[2];
      string count_name[2] = '{"SEC_CORRECTED", "DED"};
      int irq_bit[2] = '{IrqSec, IrqDed};
      int steps[2];
      int fired;
      int spikes;
      int cycles;
      int from;
      int t0;
      int tag;
      int gsn;
      int start;
      int set_cycle;
      int clear_cycle;
      int end_cycle;
      int k;
      bit [31:0] data;

      foreach (count_addr[i]) count_addr[i] = counter_addr(count_name[i]);
      case_expect(kind, steps, fired);
      spikes = $countones(fired);
      cycles = 18 + 1 + spikes;

      // Counters unchanged since the last window
      foreach (count_addr[i]) begin
        apb.get(count_addr[i], data);
        check(data == totals[i], $sformatf("%s: %s %0d before the window, expected %0d", what,
                                           count_name[i], data, totals[i]));
        totals[i] = data;
      end

      apb.set(RegIrqEnable, 0);
      apb.set(RegIrqStatus, 32'hFFF);
      apb.set(RegIrqEnable, 1 << irq_bit[count_kind]);
      from = vif.cycle_now + 1;
      irq_open(1, t0, tag, gsn);
      irq_hit(tag, CaseRow, 0, CaseAmp, t0 + CaseHitOffset);
      start = idle_start(t0, 0);
      set_cycle = start + CaseBusSlot + CaseSetDelay;
      clear_cycle = set_cycle + IrqClearDelay;
      end_cycle = start + cycles;

      // Status before and after the set cycle, the counter at it
      read_at(set_cycle - 4, RegIrqStatus, data);
      check(!data[IrqSec] && !data[IrqDed], $sformatf(
            "%s: IRQ_STATUS 0x%03h with first access in S + 4, expected SEC and DED clear", what,
            data[11:0]));
      read_at(set_cycle - lead, count_addr[count_kind], data);
      check(data == totals[count_kind] + ((lead == 0) ? steps[count_kind] : 0), $sformatf(
            "%s: %s %0d with first access in S + %0d, expected %0d", what,
            count_name[count_kind], data, set_cycle - lead - start,
            totals[count_kind] + ((lead == 0) ? steps[count_kind] : 0)));
      read_at(set_cycle + 3, RegIrqStatus, data);
      check(data[IrqSec] == (steps[0] > 0) && data[IrqDed] == (steps[1] > 0), $sformatf(
            "%s: IRQ_STATUS SEC %0d DED %0d with first access in S + 11, expected %0d and %0d",
            what, data[IrqSec], data[IrqDed], steps[0] > 0, steps[1] > 0));
      write_at(clear_cycle, RegIrqStatus, 1 << IrqSec | 1 << IrqDed);
      read_at(clear_cycle + 2, RegIrqStatus, data);
      check(!data[IrqSec] && !data[IrqDed], $sformatf("%s: IRQ_STATUS 0x%03h after the W1C",
                                                      what, data[11:0]));

      // Counter steps once the step has ended
      foreach (count_addr[i]) begin
        read_at(end_cycle + CaseEndRead + 3 * i, count_addr[i], data);
        check(data == totals[i] + steps[i], $sformatf(
              "%s: %s moved by %0d, expected %0d", what, count_name[i], int'(data) - totals[i],
              steps[i]));
        totals[i] = data;
      end

      // Step report, layer 1 spikes and the model's step
      k = step_index(gsn);
      check(k >= 0 && hooks.step_start[k] == start && hooks.step_cycles[k] == cycles &&
            hooks.step_counts[k][0] == 1 && hooks.step_counts[k][1] == spikes &&
            hooks.step_counts[k][2] == 0, $sformatf(
            "%s: step %0d not run at S %0d with D %0d, 1 input and %0d layer 1 spikes", what, gsn,
            start, cycles, spikes));
      if (k >= 0) begin
        for (int c = 0; c < num_cores; c++) begin
          int seen = -1;
          int expected = (c == CaseCore) ? fired : 0;
          if (k < hooks.fire_rows[0][c].size()) seen = hooks.fire_rows[0][c][k].atohex();
          check(seen == expected, $sformatf(
                "%s: layer 1 spikes of core %0d 0x%0h, expected 0x%0h", what, c, seen,
                expected));
        end
      end
      model_agrees(gsn, start, cycles, what);

      // irq follows the enabled bit alone
      wait_until(clear_cycle + CaseQuiet + 1);
      expect_irq(from, set_cycle - 1, 0, what);
      if (steps[count_kind] > 0) begin
        expect_irq(set_cycle, clear_cycle, 1, what);
        expect_irq(clear_cycle + 1, clear_cycle + CaseQuiet, 0, what);
      end else begin
        expect_irq(set_cycle, clear_cycle + CaseQuiet, 0, what);
      end
      poisoned.push_back(steps[1] > 0);
      $display("ECC CASE %s: SEC_CORRECTED +%0d, DED +%0d, core %0d fired 0x%04h, D %0d", what,
               steps[0], steps[1], CaseCore, fired, cycles);
    endtask

    // Each damaged row runs four windows, so both counters are read one cycle before their
    // set cycle and in it. The last window reads the restored row.
    task test_ecc_both_halves_case();
      case_kind_e kinds[4] = '{CaseDouble, CaseSingle, CaseMixed, CaseClean};
      int totals[2] = '{0, 0};
      bit poisoned[$];
      if (ch_per_port != ChPerPortFull) begin
        tb_error("ecc_both_halves_case needs core 3 and channel 222, so it runs at full size only");
        return;
      end
      fork
        watch_irq();
      join_none
      case_bring_up();

      foreach (kinds[i]) begin
        int bits[$];
        int windows = (kinds[i] == CaseClean) ? 1 : 4;
        case_flips(kinds[i], bits);
        foreach (bits[j]) void'(scrub_flip(CaseCore, CaseRow, bits[j]));
        for (int w = 0; w < windows; w++) begin
          int count_kind = w / 2;
          int lead = 1 - w % 2;
          string counter = "SEC_CORRECTED";
          string read_name = "in the set cycle";
          if (count_kind == 1) counter = "DED";
          if (lead == 1) read_name = "one cycle before the set cycle";
          if (apb.aborted) return;
          case_window(kinds[i], count_kind, lead, $sformatf(
                      "W1 row %0d of core %0d, %s, %s read %s", CaseRow, CaseCore,
                      case_name(kinds[i]), counter, read_name), poisoned, totals);
        end
        foreach (bits[j]) void'(scrub_flip(CaseCore, CaseRow, bits[j]));
      end

      wait_records(poisoned.size());
      parity_records(poisoned);
      expect_nonzero = '{"SEC_CORRECTED", "DED"};
    endtask
