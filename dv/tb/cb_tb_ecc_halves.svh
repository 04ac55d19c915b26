    // ========================================================================
    // WEIGHT ERRORS IN BOTH HALVES OF A ROW
    // ========================================================================
    localparam int HalvesRowFull = 37;
    localparam int HalvesRowSmall = 5;
    localparam int HalvesSteps = 2;  // one read of the row per step
    localparam int HalvesWeight = 127;
    localparam int HalvesAmp = 100;
    localparam int HalvesCountRead = 70;  // counters read from S + 70, past E + 5 of every case
    localparam int HalvesQuiet = 20;

    typedef struct {
      int ones[2];  // cores with one flipped bit in half h
      int twos[2];  // cores with two flipped bits in half h
    } halves_case_t;

    function halves_case_t halves_plan(int ones0, int ones1, int twos0, int twos1);
      halves_case_t plan;
      plan.ones = '{ones0, ones1};
      plan.twos = '{twos0, twos1};
      return plan;
    endfunction

    function string core_names(int mask);
      string noun = "cores ";
      if ($countones(mask) == 1) noun = "core ";
      return {noun, core_list(mask)};
    endfunction

    function string halves_name(halves_case_t plan);
      string text = "";
      for (int h = 0; h < 2; h++) begin
        if (plan.ones[h] != 0) begin
          text = {text, (text == "") ? "" : ", ",
                  $sformatf("one bit in half %0d of %s", h, core_names(plan.ones[h]))};
        end
      end
      for (int h = 0; h < 2; h++) begin
        if (plan.twos[h] != 0) begin
          text = {text, (text == "") ? "" : ", ",
                  $sformatf("two bits in half %0d of %s", h, core_names(plan.twos[h]))};
        end
      end
      return text;
    endfunction

    // Lane of a core that the test row drives in half h, or -1 where the half holds no lane
    function int halves_lane(int core, int half);
      if (8 * half >= core_lanes) return -1;
      if (half == 0) return core % ((core_lanes < 8) ? core_lanes : 8);
      return 8 + (3 * core + 1) % 8;
    endfunction

    // Stored bits of half h, check bits included, with one or two of them flipped
    function void halves_bits(int core, int half, int flips, ref int bits[$]);
      int base = 72 * half;
      if (flips == 1) bits.push_back(base + (5 + 9 * core + 59 * half) % 72);
      if (flips == 2) begin
        bits.push_back(base + (11 + 7 * core + 13 * half) % 72);
        bits.push_back(base + (40 + 5 * core + 13 * half) % 72);
      end
    endfunction

    // Applied once ahead of the case and once after it, which restores the row
    task halves_flip(halves_case_t plan, int row);
      for (int c = 0; c < num_cores; c++) begin
        for (int h = 0; h < 2; h++) begin
          int bits[$];
          halves_bits(c, h, plan.twos[h][c] ? 2 : (plan.ones[h][c] ? 1 : 0), bits);
          foreach (bits[i]) void'(scrub_flip(c, row, bits[i]));
        end
      end
    endtask

    // One strong lane per half row in every core, so a half that reads as zero silences it
    task halves_bring_up(int row);
      bit err;
      wait_init();
      if (apb.aborted) return;
      load_channels();
      load_weights();
      if (load_path != "") apply_load_file(load_path);
      for (int c = 0; c < num_cores; c++) begin
        bit [31:0] words[4] = '{0, 0, 0, 0};
        for (int h = 0; h < 2; h++) begin
          int lane = halves_lane(c, h);
          if (lane >= 0) words[lane/4][8*(lane%4)+:8] = 8'(HalvesWeight);
        end
        apb.table_write(TblWeight, c * 512 + row, words, 4, err);
        check(!err, $sformatf("weight row %0d of core %0d refused", row, c));
      end
      set_front_end(HalvesSteps, period, hit_latency, release_delay);
      commit();
      run_engine();
      next_window = vif.next_cycle + 32;
    endtask

    // Step report, layer 1 spikes of every core and the model's step
    function void halves_step_checks(int gsn, int start, int fired[NumCoresFull], int spikes,
                                     string what);
      int k = step_index(gsn);
      check(k >= 0 && hooks.step_start[k] == start && hooks.step_counts[k][0] == 1 &&
            hooks.step_counts[k][1] == spikes, $sformatf(
            "%s: step %0d not run at S %0d with 1 input and %0d layer 1 spikes", what, gsn, start,
            spikes));
      if (k < 0) return;
      check(hooks.step_cycles[k] == 19 + hooks.step_counts[k][1] + hooks.step_counts[k][2],
            $sformatf("%s: step %0d took %0d cycles with %0d and %0d spike events", what, gsn,
                      hooks.step_cycles[k], hooks.step_counts[k][1], hooks.step_counts[k][2]));
      for (int c = 0; c < num_cores; c++) begin
        int seen = -1;
        if (k < hooks.fire_rows[0][c].size()) seen = hooks.fire_rows[0][c][k].atohex();
        check(seen == fired[c], $sformatf(
              "%s: layer 1 spikes of core %0d in step %0d 0x%0h, expected 0x%0h", what, c, gsn,
              seen, fired[c]));
      end
      model_agrees(gsn, start, hooks.step_cycles[k], what);
    endfunction

    // One window of two steps with one event on the row in each. Every core reads the row in
    // the bus cycle S + 3, so SEC and DED are set in S + 8, and each half row counts on its own.
    task halves_case(halves_case_t plan, int row, string what, ref bit poisoned[$],
                     ref int totals[2]);
      bit [15:0] count_addr[2];
      string count_name[2] = '{"SEC_CORRECTED", "DED"};
      int per_read[2] = '{0, 0};
      int per_core[2] = '{0, 0};
      int fired[NumCoresFull];
      int spikes = 0;
      int set_cycle[HalvesSteps];
      int clear_cycle[HalvesSteps];
      int from;
      int t0;
      int tag;
      int gsn;
      bit [31:0] data;
      string outcome;

      foreach (count_addr[k]) count_addr[k] = counter_addr(count_name[k]);

      // Expected counts and spikes
      for (int c = 0; c < num_cores; c++) begin
        fired[c] = 0;
        if (plan.ones[0][c] || plan.ones[1][c]) per_core[0]++;
        if (plan.twos[0][c] || plan.twos[1][c]) per_core[1]++;
        for (int h = 0; h < 2; h++) begin
          int lane = halves_lane(c, h);
          if (plan.twos[h][c]) per_read[1]++;
          else if (plan.ones[h][c]) per_read[0]++;
          if (!plan.twos[h][c] && lane >= 0) begin
            fired[c] |= 1 << lane;
            spikes++;
          end
        end
      end

      // Counters unchanged since the last case
      foreach (count_addr[k]) begin
        apb.get(count_addr[k], data);
        check(data == totals[k], $sformatf("%s: %s %0d before the case, expected %0d", what,
                                           count_name[k], data, totals[k]));
        totals[k] = data;
      end
      halves_flip(plan, row);

      // SEC and DED alone enabled
      apb.set(RegIrqEnable, 0);
      apb.set(RegIrqStatus, 32'hFFF);
      apb.set(RegIrqEnable, 1 << IrqSec | 1 << IrqDed);
      from = vif.cycle_now + 1;
      irq_open(HalvesSteps, t0, tag, gsn);
      for (int s = 0; s < HalvesSteps; s++) begin
        irq_hit(tag, row, s, HalvesAmp + s, t0 + s * period + 10);
      end

      for (int s = 0; s < HalvesSteps; s++) begin
        int start = idle_start(t0, s);
        string read_what = $sformatf("%s, read %0d", what, s);
        set_cycle[s] = start + 3 + 5;
        clear_cycle[s] = set_cycle[s] + IrqClearDelay;

        // Status around the set cycle and after a W1C
        read_at(set_cycle[s] - 3, RegIrqStatus, data);
        check(!data[IrqSec] && !data[IrqDed], $sformatf(
              "%s: IRQ_STATUS 0x%03h with first access in S + 5, expected SEC and DED clear",
              read_what, data[11:0]));
        read_at(set_cycle[s], RegIrqStatus, data);
        check(data[IrqSec] == (per_read[0] > 0) && data[IrqDed] == (per_read[1] > 0), $sformatf(
              "%s: IRQ_STATUS SEC %0d DED %0d with first access in S + 8, expected %0d and %0d",
              read_what, data[IrqSec], data[IrqDed], per_read[0] > 0, per_read[1] > 0));
        write_at(clear_cycle[s], RegIrqStatus, 1 << IrqSec | 1 << IrqDed);
        read_at(clear_cycle[s] + 2, RegIrqStatus, data);
        check(!data[IrqSec] && !data[IrqDed], $sformatf(
              "%s: IRQ_STATUS 0x%03h after the W1C", read_what, data[11:0]));

        // Counter steps once the step has ended
        foreach (count_addr[k]) begin
          read_at(start + HalvesCountRead + 3 * k, count_addr[k], data);
          check(data == totals[k] + per_read[k], $sformatf(
                "%s: %s moved by %0d, expected %0d (a count per core gives %0d)", read_what,
                count_name[k], int'(data) - totals[k], per_read[k], per_core[k]));
          totals[k] = data;
        end
        halves_step_checks(gsn + s, start, fired, spikes, read_what);
      end

      // irq from the enable to the last W1C
      expect_irq(from, set_cycle[0] - 1, 0, what);
      for (int s = 0; s < HalvesSteps; s++) begin
        int quiet_end = (s + 1 < HalvesSteps) ? set_cycle[s+1] - 1 : clear_cycle[s] + HalvesQuiet;
        expect_irq(set_cycle[s], clear_cycle[s], 1, what);
        expect_irq(clear_cycle[s] + 1, quiet_end, 0, what);
      end
      halves_flip(plan, row);
      poisoned.push_back(per_read[1] > 0);
      outcome = "clean";
      if (per_read[1] > 0) outcome = "poisoned";
      $display("HALVES %s: SEC_CORRECTED +%0d and DED +%0d per read, %0d layer 1 spikes, %s",
               what, per_read[0], per_read[1], spikes, outcome);
    endtask

    // A small-size row keeps both codewords with its lanes in half 0, so a double error in
    // half 1 counts and poisons while every lane still fires
    task test_weight_halves_counted();
      bit full = ch_per_port == ChPerPortFull;
      int row = full ? HalvesRowFull : HalvesRowSmall;
      int totals[2] = '{0, 0};
      bit poisoned[$];
      halves_case_t cases[$];
      fork
        watch_irq();
      join_none
      halves_bring_up(row);
      if (full) begin
        cases.push_back(halves_plan('hB5, 'hB5, 'h00, 'h00));
        cases.push_back(halves_plan('h00, 'h00, 'h5A, 'h5A));
        cases.push_back(halves_plan('h55, 'hAA, 'hAA, 'h55));
        cases.push_back(halves_plan('h81, 'h05, 'h60, 'hA0));
      end else begin
        cases.push_back(halves_plan('h3, 'h3, 'h0, 'h0));
        cases.push_back(halves_plan('h0, 'h0, 'h3, 'h3));
        cases.push_back(halves_plan('h1, 'h2, 'h2, 'h1));
        cases.push_back(halves_plan('h2, 'h2, 'h0, 'h1));
      end
      foreach (cases[i]) begin
        if (apb.aborted) return;
        halves_case(cases[i], row, $sformatf("row %0d, %s", row, halves_name(cases[i])), poisoned,
                    totals);
      end
      wait_records(poisoned.size());
      parity_records(poisoned);
      expect_nonzero = '{"SEC_CORRECTED", "DED"};
    endtask
