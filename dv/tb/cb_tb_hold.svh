    // ========================================================================
    // QUEUE HOLD BOUND
    // ========================================================================
    localparam int HoldSparsePeriod = 187;
    localparam int HoldSparseSteps = 15;
    localparam int HoldDenseSteps = 8;
    localparam int HoldFastSteps = 80;
    localparam int HoldQuietSteps = 16;
    localparam int HoldOneSetSteps = 160;
    localparam int HoldOneSetDelay = 22 * QueuePeriod;
    localparam int HoldDropSteps = 24;
    localparam int HoldDropFastSteps = 64;
    localparam int HoldPileRounds = 2;
    localparam int HoldPileAmp = 8;  // pedestal 8 and threshold 6, so 9 and 10 end below it

    // Tails of T_hold after E(G - 37) at full size and after S(G - 56) at small size
    function int hold_tail();
      return 4 * ch_per_port + (ch_per_port * (DescDepth + 5) <= PoolDepth ? 20 : 18);
    endfunction

    function int step_max();
      return 18 + num_channels() + num_cores * core_lanes + num_cores * core_lanes / 2;
    endfunction

    // T_hold of the Overload section. Every window of a hold test has the same HIT_LATENCY, and
    // the form after a drop needs every shed step to take less than the shortest period.
    function int hold_bound(int delay, int short_period, int shed_caps, bit bunched);
      int w_eff = release_minimum(hit_latency) > delay ? release_minimum(hit_latency) : delay;
      int excess = w_eff + step_max() - 30 * short_period;
      if (ch_per_port * (DescDepth + 5) <= PoolDepth) return hold_tail();
      if (bunched) begin
        check(18 + shed_caps < short_period, $sformatf(
              "shed caps of %0d reach the period %0d, T_hold is not derived", shed_caps,
              short_period));
      end
      return (excess > 0 ? excess : 0) + hold_tail();
    endfunction

    function int short_caps_sum();
      return short_inputs_cap() + short_spikes1_cap() + short_spikes2_cap();
    endfunction

    // Every channel of every port from start, one hit per cycle and port. The low rounds end
    // below the threshold and leave every sample value as it is, and with them a port's hits can
    // run on into the steps after.
    function void dense_step_hits(int tag, int start, int step, int amp_step, bit skip_port0 = 0,
                                  int low_rounds = 0);
      for (int p = skip_port0 ? 1 : 0; p < num_ports; p++) begin
        for (int round = 0; round <= low_rounds; round++) begin
          for (int ch = 0; ch < ch_per_port; ch++) begin
            int channel = p * ch_per_port + ch;
            int amp = round == 0 ? 200 - (amp_step + ch) % 7 : HoldPileAmp + round;
            dig[p].push(start + round * ch_per_port + ch, hit_word(tag, channel, step, amp));
          end
        end
      end
    endfunction

    task hold_quiet_then_showers(int quiet_period, int quiet_delay, int expected_steps);
      bit [31:0] steps;
      wait_window_started();
      set_front_end(HoldQuietSteps, quiet_period, QueueLowLatency, quiet_delay);
      commit();
      pattern = PatQuiet;
      void'(window());
      void'(window());

      drain();
      apb.get(counter_addr("STEPS"), steps);
      check(steps == expected_steps, $sformatf("STEPS %0d after the hold, expected %0d", steps,
                                               expected_steps));

      pattern = PatShower;
      shower.kind = ShowerNarrow;
      shower.peak = 220;
      shower.noise_permille = 20;
      set_front_end(16, 96, QueueLowLatency, release_minimum(QueueLowLatency));
      commit();
      showers(2);
    endtask

    // Window A at P = 187 and RELEASE_DELAY 4095 opens with 15 steps of a single hit. Full-scale
    // weights make each of them fire every neuron, so they run unshed for about 211 cycles and
    // keep the sequencer busy while the eight dense steps that close the window are released.
    // The sparse steps hold almost no pool room, so the pools fill with the dense steps of A and
    // the first dense steps of window B at P = 72, and every port's sample queue fills behind
    // them.
    task test_hold_sparse_backlog();
      int t0;
      int tag;
      weight_set = WeightStrong;
      short_period_bring_up(HoldSparseSteps + HoldDenseSteps, HoldSparsePeriod, QueueLowLatency,
                            QueueStallDelay, .mask_off(1));
      queue_delay.delete();

      tag = queue_window(release_delay, t0);
      for (int s = 0; s < length; s++) begin
        for (int p = 0; p < num_ports; p++) begin
          if (s < HoldSparseSteps && p > 0) continue;
          for (int ch = 0; ch < (s < HoldSparseSteps ? 1 : ch_per_port); ch++) begin
            int channel = p * ch_per_port + ch;
            dig[p].push(t0 + s * period + 1 + ch, hit_word(tag, channel, s, 200 - (s + ch) % 7));
          end
        end
      end

      wait_window_started();
      set_front_end(HoldFastSteps, QueuePeriod, QueueLowLatency, release_minimum(QueueLowLatency));
      commit();
      shower.kind = ShowerDense;
      shower.peak = 200;
      shower.noise_permille = 0;
      pattern = PatShower;
      void'(window());
      hold_quiet_then_showers(QueuePeriod, release_minimum(QueueLowLatency),
                              HoldSparseSteps + HoldDenseSteps + HoldFastSteps +
                              2 * HoldQuietSteps);

      measure_ready = 1;
      ready_limit = hold_bound(QueueStallDelay, QueuePeriod, short_caps_sum(), 1);
      expect_nonzero = '{"POOL_STALL", "SHED_STEPS"};
    endtask

    // One parameter set at P = 72 and RELEASE_DELAY 22 * P. Every channel of every port is hit in
    // every step, and full-scale weights make an unshed step take D_max, so long stretches of shed
    // steps follow each unshed one. When the backlog falls back to seven steps, the next unshed
    // step ends close to R(u + 8) + D_max with the pools full, which is the longest wait that one
    // parameter set allows.
    task test_hold_one_set_backlog();
      int t0;
      int tag;
      weight_set = WeightStrong;
      short_period_bring_up(HoldOneSetSteps, QueuePeriod, QueueLowLatency, HoldOneSetDelay,
                            .mask_off(1));

      tag = open_window(t0);
      for (int s = 0; s < HoldOneSetSteps; s++) dense_step_hits(tag, t0 + s * period + 1, s, s);
      hold_quiet_then_showers(QueuePeriod, HoldOneSetDelay, HoldOneSetSteps + 2 * HoldQuietSteps);

      measure_ready = 1;
      ready_limit = hold_bound(HoldOneSetDelay, QueuePeriod, short_caps_sum(), 0);
      expect_nonzero = '{"POOL_STALL", "SHED_STEPS"};
    endtask

    // RELEASE_DELAY 4095 at P = 187 keeps about 21 dense steps waiting for release, and the dense
    // steps at P = 72 behind them wait for the last of those releases. The descriptor queue and
    // the done queues fill, and the lanes then take one step for each long-delay step that
    // starts, one per 187 cycles, while the ports seal one every 72. At the last long-delay
    // release the sample queues are full and the conditioners wait in the flush of the step
    // before the one in progress, so the piled hits of the next step fill the ingest FIFOs.
    task test_hold_small_drop();
      int t0;
      int tag;
      short_period_bring_up(HoldDropSteps, QueueStallPeriod, QueueLowLatency, QueueStallDelay,
                            .mask_off(1));

      tag = open_window(t0);
      for (int s = 0; s < HoldDropSteps; s++) dense_step_hits(tag, t0 + s * period + 1, s, s);
      wait_window_started();
      set_front_end(HoldDropFastSteps, QueuePeriod, QueueLowLatency,
                    release_minimum(QueueLowLatency));
      commit();

      // Piled rounds from the first cycle a step takes hits, so they fill the ingest FIFO within
      // one step
      tag = open_window(t0);
      for (int s = 0; s < HoldDropFastSteps; s++) begin
        dense_step_hits(tag, t0 + s * period + (s == 0), s, s, .low_rounds(HoldPileRounds));
      end
      hold_quiet_then_showers(QueuePeriod, release_minimum(QueueLowLatency),
                              HoldDropSteps + HoldDropFastSteps + 2 * HoldQuietSteps);

      measure_ready = 1;
      ready_limit = hold_bound(QueueStallDelay, QueuePeriod, short_caps_sum(), 1);
      expect_nonzero = '{"RELEASE_MISS"};
    endtask

    // Runs of hit_ready low and their gap to T_hold for the log, then records and drops
    function int hold_run_summary();
      int longest = 0;
      int longest_port = 0;
      int longest_first = 0;
      int above_ready = 0;
      foreach (ready_run_cycles[i]) begin
        if (ready_run_cycles[i] > ch_per_port + 8) begin
          above_ready++;
          $display("HOLD run of %0d cycles on port %0d from cycle %0d", ready_run_cycles[i],
                   ready_run_port[i], ready_run_first[i]);
        end
        if (ready_run_cycles[i] > longest) begin
          longest = ready_run_cycles[i];
          longest_port = ready_run_port[i];
          longest_first = ready_run_first[i];
        end
      end
      $display("HOLD %0d hit_ready low runs, %0d above T_ready %0d, longest %0d cycles on port %0d",
               ready_run_cycles.size(), above_ready, ch_per_port + 8, longest, longest_port);
      $display("HOLD longest run from cycle %0d, T_hold %0d, %0d cycles below it", longest_first,
               ready_limit, ready_limit - longest);
      $display("HOLD RELEASE_MISS %0d POOL_STALL %0d SHED_STEPS %0d", obs_cnt["RELEASE_MISS"],
               obs_cnt["POOL_STALL"], obs_cnt["SHED_STEPS"]);
      check(obs_rec.size() == win_t0.size(), $sformatf(
            "%0d records, expected %0d", obs_rec.size(), win_t0.size()));
      check(obs_cnt["TRIG_DROPPED"] == 0 && obs_cnt["RECORDS_DROPPED"] == 0, $sformatf(
            "TRIG_DROPPED %0d RECORDS_DROPPED %0d", obs_cnt["TRIG_DROPPED"],
            obs_cnt["RECORDS_DROPPED"]));
      return longest;
    endfunction

    function void hold_end_checks();
      int longest = hold_run_summary();
      int sparse_unshed = 0;
      int sparse_cycles = 0;
      foreach (hooks.step_gsn[i]) begin
        if (hooks.step_gsn[i] < HoldSparseSteps && !hooks.step_shed[i]) begin
          sparse_unshed++;
          if (hooks.step_cycles[i] > sparse_cycles) sparse_cycles = hooks.step_cycles[i];
        end
      end
      $display("HOLD %0d sparse steps unshed, longest %0d cycles", sparse_unshed, sparse_cycles);
      check(longest > ch_per_port + 8, $sformatf(
            "hit_ready low for at most %0d cycles, no sample queue filled", longest));
      check(sparse_unshed == HoldSparseSteps, $sformatf(
            "%0d of %0d sparse steps ran unshed", sparse_unshed, HoldSparseSteps));
    endfunction

    // The end of an unshed step u against R(u + 8), which the bound takes as at most D_max
    function void one_set_end_checks();
      int longest = hold_run_summary();
      int unshed = 0;
      int lateness = -1 << 30;
      int worst_gsn = -1;
      foreach (hooks.step_gsn[i]) begin
        int gsn = hooks.step_gsn[i];
        int late;
        if (gsn < 2 || gsn + 8 >= HoldOneSetSteps || hooks.step_shed[i]) continue;
        unshed++;
        late = hooks.step_start[i] + hooks.step_cycles[i] -
            (win_t0[0] + (gsn + 9) * QueuePeriod + HoldOneSetDelay);
        if (late > lateness) begin
          lateness = late;
          worst_gsn = gsn;
        end
      end
      $display("HOLD %0d unshed steps after the backlog formed, latest E(u) - R(u + 8) %0d",
               unshed, lateness);
      $display("HOLD at GSN %0d", worst_gsn);
      check(longest > ch_per_port + 8, $sformatf(
            "hit_ready low for at most %0d cycles, no sample queue filled", longest));
      check(obs_cnt["RELEASE_MISS"] == 0, $sformatf(
            "RELEASE_MISS %0d after a hold with one parameter set", obs_cnt["RELEASE_MISS"]));
      check(lateness < step_max(), $sformatf(
            "step %0d ended %0d cycles after R(u + 8)", worst_gsn, lateness));
    endfunction

    // Release misses that the full descriptor queue forces. Up to the last long-delay release the
    // queue holds that step and steps 0 to 30 of the fast window, so step k >= 32 enters it no
    // earlier than the start of step k - 32, and every step runs for at least 18 cycles. R(k) is
    // at most the later of that release, T_end(k) + RELEASE_DELAY and the entry of step k - 1.
    function int forced_queue_misses(int last_release);
      int forced = 0;
      for (int k = DescDepth; k < HoldDropFastSteps; k++) begin
        int entry = last_release + 18 * (k - DescDepth + 1);
        int t_end = win_t0[1] + (k + 1) * QueuePeriod;
        if (entry > t_end + release_minimum(QueueLowLatency)) forced++;
      end
      return forced;
    endfunction

    // The piled hits meet full sample queues just after the last long-delay release. A run longer
    // than T_ready is required, so that the T_hold limit measures a real hold.
    function void small_drop_end_checks();
      int longest = hold_run_summary();
      int last_release = win_t0[0] + HoldDropSteps * QueueStallPeriod + QueueStallDelay;
      int forced = forced_queue_misses(last_release);
      $display("HOLD last long-delay release in cycle %0d, at least %0d release misses forced",
               last_release, forced);
      check(longest > ch_per_port + 8, $sformatf(
            "hit_ready low for at most %0d cycles, no sample queue filled", longest));
      check(forced > 0, "the full descriptor queue forces no release miss");
      check(obs_cnt["RELEASE_MISS"] >= forced, $sformatf(
            "RELEASE_MISS %0d, but the full descriptor queue forces at least %0d",
            obs_cnt["RELEASE_MISS"], forced));
    endfunction

    // ========================================================================
    // LATE END OF G - 37 AFTER A DROP
    // ========================================================================
    localparam int HoldLateSlowSteps = 19;
    localparam int HoldLateFastSteps = 40;
    localparam int HoldLateQuietFirst = HoldLateSlowSteps - 6;  // GSN of port 0's first quiet step
    localparam int HoldLateQuietSteps = 19;
    localparam int HoldLateHeld = HoldLateSlowSteps + 28;  // G, so that G - 29 ends window A

    // Window A at P = 187 and RELEASE_DELAY 4095 has 19 dense steps, and full-scale weights make
    // each unshed step fire every neuron. The sequencer then starts step 10 unshed 18 cycles
    // before the release of step 18, the last of A, so it ends close to the latest end that the
    // bound allows for G - 37. Every port hits every step of A and of window B at P = 72, except
    // that port 0 is quiet from step 13 to step 31. Its queue then holds the seal tokens of those
    // steps besides the dense steps from 32 (G - 15) on, and fills only once its conditioner
    // flushes G.
    task test_hold_drop_late_end();
      int t0;
      int tag;
      weight_set = WeightStrong;

      // Port 0 shares the inputs of port 1, so its samples of G - 15 wait for a lane whose pool
      // holds 64 events of every step. A step then has 192 input events and takes 402 cycles.
      for (int ch = 0; ch < ch_per_port; ch++) chan_input[ch] = ch_per_port + ch;
      short_period_bring_up(HoldLateSlowSteps, HoldSparsePeriod, QueueLowLatency, QueueStallDelay,
                            .mask_off(1));
      tag = open_window(t0);
      for (int s = 0; s < HoldLateSlowSteps; s++) begin
        dense_step_hits(tag, t0 + s * period + 1, s, s, late_quiet(s));
      end

      wait_window_started();
      set_front_end(HoldLateFastSteps, QueuePeriod, QueueLowLatency,
                    release_minimum(QueueLowLatency));
      commit();
      tag = open_window(t0);
      for (int s = 0; s < HoldLateFastSteps; s++) begin
        int gsn = HoldLateSlowSteps + s;
        dense_step_hits(tag, t0 + s * period + 1, s, gsn, late_quiet(gsn));
      end
      hold_quiet_then_showers(QueuePeriod, release_minimum(QueueLowLatency),
                              HoldLateSlowSteps + HoldLateFastSteps + 2 * HoldQuietSteps);

      measure_ready = 1;
      ready_limit = hold_bound(QueueStallDelay, QueuePeriod, short_caps_sum(), 1);
      expect_nonzero = '{"POOL_STALL", "SHED_STEPS"};
    endtask

    function bit late_quiet(int gsn);
      return gsn >= HoldLateQuietFirst && gsn < HoldLateQuietFirst + HoldLateQuietSteps;
    endfunction

    // Port 0's longest run against the end of G - 37, with G taken from the run's first cycle
    function void late_end_checks();
      int longest = hold_run_summary();
      int aim = step_index(HoldLateHeld - 37);
      int last_release = win_t0[0] + HoldLateSlowSteps * HoldSparsePeriod + QueueStallDelay;
      int first = 0;
      int cycles = 0;
      int held;
      int index;
      int step_end;
      foreach (ready_run_cycles[i]) begin
        if (ready_run_port[i] == 0 && ready_run_cycles[i] > cycles) begin
          cycles = ready_run_cycles[i];
          first = ready_run_first[i];
        end
      end
      held = HoldLateSlowSteps + (first - win_t0[1]) / QueuePeriod - 2;
      index = step_index(held - 37);
      check(aim >= 0 && index >= 0, $sformatf("no step report for GSN %0d or %0d",
                                              HoldLateHeld - 37, held - 37));
      if (aim < 0 || index < 0) return;
      step_end = hooks.step_start[index] + hooks.step_cycles[index];

      $display("HOLD GSN %0d (G - 37 by design) %s, %0d cycles, ends %0d cycles after R(G - 29)",
               HoldLateHeld - 37, hooks.step_shed[aim] ? "shed" : "unshed",
               hooks.step_cycles[aim],
               hooks.step_start[aim] + hooks.step_cycles[aim] - last_release);
      $display("HOLD port 0 run of %0d cycles from cycle %0d, G %0d, T_end(G + 1) %0d", cycles,
               first, held, win_t0[1] + (held - HoldLateSlowSteps + 2) * QueuePeriod);
      $display("HOLD run ends %0d cycles after E(G - 37), tail %0d", first + cycles - step_end,
               hold_tail());
      check(longest > ch_per_port + 8, $sformatf(
            "hit_ready low for at most %0d cycles, no sample queue filled", longest));
      check(!hooks.step_shed[aim], $sformatf("GSN %0d ran in shed mode", HoldLateHeld - 37));
      check(held == HoldLateHeld, $sformatf("port 0 held behind GSN %0d, expected %0d", held,
                                            HoldLateHeld));
      check(hooks.step_start[aim] + hooks.step_cycles[aim] > last_release, $sformatf(
            "GSN %0d ended before the last release of window A", HoldLateHeld - 37));

      // An unshed G - 37 outlasts the high pass before it, so the tail starts at its end
      check(first + cycles - step_end <= hold_tail(), $sformatf(
            "port 0 run ends %0d cycles after E(G - 37)", first + cycles - step_end));
    endfunction

    // ========================================================================
    // RELEASE CREDIT UNDER DENSE TRAFFIC
    // ========================================================================
    localparam int CreditHighLatency = 1023;
    localparam int CreditHighSteps = 20;
    localparam int CreditDenseSteps = 64;
    localparam int CreditFullBatch = 3;
    localparam int CreditChainWindows = 2;  // one-step windows, each with an entry of its own
    localparam int CreditChainHighSteps = 40;
    localparam int CreditLane = 1;
    localparam int CreditTailPeriod = 96;
    localparam int CreditTailSteps = 16;
    localparam int CreditTailWindows = 2;
    localparam int CreditSpare = 8;  // cycles of a step without a hit on a port
    localparam int CreditMarginSafe = 10;  // largest offset below the minimum without a miss
    localparam int CreditSettle = 64;  // cycles from a drained read to the next window
    localparam int CreditPlaces = 32;  // steps that one timer seal can cover

    int credit_latency[$];  // HIT_LATENCY of each window
    bit credit_batch[$];  // window whose steps share the timer seal of the window before
    int credit_offset;  // RELEASE_DELAY less its HL_eff minimum
    bit credit_fan_in;
    bit credit_long;  // batches as long as the high latency allows, at full size too
    int credit_dense_windows;
    int credit_dense_gsns;
    int credit_phase_gsn;  // first GSN run at the second offset of a margin test
    int credit_phase_offset[2];
    int credit_phase_misses[2];  // RELEASE_MISS of each phase, from drained reads
    bit credit_fresh;  // next window opens after a drain

    // Per dense GSN: step end, RELEASE_DELAY, first timer seal cycle and place j in that seal
    int credit_t_end[$];
    int credit_delay[$];
    int credit_seal[$];
    int credit_j[$];
    int credit_seal_last = -1;

    // HL_eff of the next window from every window queued so far
    function int credit_effective(int latency);
      int next_gsn = 0;
      int effective = latency;
      foreach (win_last[w]) next_gsn += win_last[w] + 1;
      foreach (win_last[w]) begin
        int last_gsn = -1;
        for (int v = 0; v <= w; v++) last_gsn += win_last[v] + 1;
        if (credit_latency[w] - 3 * (next_gsn - last_gsn) > effective) begin
          effective = credit_latency[w] - 3 * (next_gsn - last_gsn);
        end
      end
      return effective;
    endfunction

    // Steps of a timer seal after the last step of a high-latency window. At full size the model
    // counts every step of such a seal in the pool from the seal on, and with more than three of
    // them and the backlog of an 82-cycle step it passes 1024 events and checks the run in part.
    function int credit_batch_steps(int step_period);
      int longest = CreditHighLatency / step_period;
      if (credit_long) return longest;
      if (ch_per_port == ChPerPortFull && longest > CreditFullBatch) return CreditFullBatch;
      return longest;
    endfunction

    // Amplitudes change with every step and round, so no hit repeats the one before it on its
    // channel
    function int credit_amp(int port, int ch, int gsn, int round);
      return 15 + (7 * ch + 5 * port + 3 * gsn + 11 * round) % 41;
    endfunction

    // Hits of one port and step, one per cycle from start, every channel once and then
    // pile-up rounds until count
    function void credit_port_hits(int port, int tag, int step, int gsn, int start, int count);
      for (int i = 0; i < count; i++) begin
        int ch = i % ch_per_port;
        dig[port].push(start + i, hit_word(tag, port * ch_per_port + ch, step,
                                           credit_amp(port, ch, gsn, i / ch_per_port)));
      end
    endfunction

    // Ports 1 and up hit from the first cycle a step takes hits, one hit per cycle, so they seal
    // each step as the next one begins. Port 0 hits every channel of a high-latency step in the
    // cycles up to its timer seal, the last hit one cycle before it, and stays silent in a
    // batched step, whose hits could only arrive after the shared seal. Every port leaves
    // CreditSpare cycles of a step without a hit, so that these tests depend on the release
    // schedule and not on the intake rate, which seal_rate_early_port checks.
    function void credit_window_hits(int tag, int t0, int first_gsn, bit batched);
      int count = period - CreditSpare;
      for (int s = 0; s < length; s++) begin
        int seal = t0 + (s + 1) * period + hit_latency;
        for (int p = 1; p < num_ports; p++) begin
          credit_port_hits(p, tag, s, first_gsn + s, t0 + s * period + (s == 0), count);
        end
        if (!batched) credit_port_hits(0, tag, s, first_gsn + s, seal - count, count);
      end
    endfunction

    // A timer seal covers every step whose seal cycle it has reached, so a step whose Tseal is
    // not later than the last one joins that seal
    function void credit_note_steps(int t0);
      for (int s = 0; s < length; s++) begin
        int t_end = t0 + (s + 1) * period;
        int seal = t_end + hit_latency;
        credit_t_end.push_back(t_end);
        credit_delay.push_back(release_delay);
        if (seal > credit_seal_last) begin
          credit_seal.push_back(seal);
          credit_j.push_back(0);
          credit_seal_last = seal;
        end else begin
          credit_seal.push_back(credit_seal[credit_seal.size()-1]);
          credit_j.push_back(credit_j[credit_j.size()-1] + 1);
        end
      end
    endfunction

    task credit_open(bit batched);
      int t0;
      int tag;
      int expected_t0;
      if (credit_fresh) next_window = vif.next_cycle + CreditSettle;
      credit_fresh = 0;
      expected_t0 = next_window;
      tag = queue_window(release_delay, t0);
      check(t0 == expected_t0, $sformatf("window %0d opens in cycle %0d, %0d after the one before",
                                         win_t0.size() - 1, t0, t0 - expected_t0));
      credit_note_steps(t0);
      credit_latency.push_back(hit_latency);
      credit_batch.push_back(batched);
      credit_window_hits(tag, t0, credit_dense_gsns, batched);
      credit_dense_gsns += length;
      credit_dense_windows++;
    endtask

    task credit_next(int len, int step_period, int latency);
      wait_window_started();
      set_front_end(len, step_period, latency,
                    release_minimum(credit_effective(latency)) + credit_offset);
      commit();
    endtask

    // High-latency windows at P alternate with windows whose steps the timer seals together with
    // the last high-latency step, every window at its HL_eff minimum plus the offset. The batch is
    // one window of several steps, or with chain two one-step windows of their own parameter
    // sets. The fan-in map sends channel i of every port to input i of one lane, so that lane
    // flushes a full step from every partial table while the sequencer sees one lane of events.
    // Without it every port fills its own lane.
    task credit_run(int cycles, int high_steps, int batch, int step_period, int low_latency,
                    bit chain, bit first);
      for (int c = 0; c < cycles; c++) begin
        if (c > 0 || !first) credit_next(high_steps, step_period, CreditHighLatency);
        credit_open(0);
        if (!chain) begin
          credit_next(batch, step_period, low_latency);
          credit_open(1);
        end

        // Each one-step window has HL_eff three cycles below the window before, so every step of
        // the seal is released 69 cycles after the one before. A third such window would need a
        // fifth parameter entry before the next high-latency window can start. The high-latency
        // windows are longer here, so that the records of the one-step windows, which come out
        // behind the backlog of the 82-cycle steps, are done before the next two need entries.
        for (int k = 0; chain && k < batch; k++) begin
          credit_next(1, step_period, low_latency);
          credit_open(1);
        end
      end
    endtask

    // RELEASE_MISS after a drained STEPS read, so it counts every step run so far
    task credit_drained_misses(output int misses);
      bit [31:0] steps;
      bit [31:0] value;
      drain();
      apb.get(counter_addr("STEPS"), steps);
      check(steps == credit_dense_gsns, $sformatf("STEPS %0d after the dense run, expected %0d",
                                                   steps, credit_dense_gsns));
      apb.get(counter_addr("RELEASE_MISS"), value);
      misses = int'(value);
    endtask

    // With margin, the dense run goes once at the offset and once more, after a drain, one cycle
    // further below the minimum
    task test_credit(int step_period, bit fan_in, int offset, bit long_batch = 0,
                     bit chain = 0, bit margin = 0);
      bit [31:0] late_hits;
      int batch;
      int low_latency;
      int high_steps = chain ? CreditChainHighSteps : CreditHighSteps;
      int cycles;
      int misses;

      // +credit_offset replaces the offset, so the margin can be measured below the minimum
      void'($value$plusargs("credit_offset=%d", offset));
      credit_fan_in = fan_in;
      credit_offset = offset;
      credit_long = long_batch;
      credit_phase_gsn = -1;
      credit_phase_offset = '{offset, offset - 1};
      batch = chain ? CreditChainWindows : credit_batch_steps(step_period);
      low_latency = CreditHighLatency - batch * step_period;
      cycles = (CreditDenseSteps + high_steps + batch - 1) / (high_steps + batch);
      if (fan_in) begin
        for (int p = 0; p < num_ports; p++) begin
          for (int ch = 0; ch < ch_per_port; ch++) begin
            chan_input[p*ch_per_port+ch] = CreditLane * ch_per_port + ch;
          end
        end
      end
      short_period_bring_up(high_steps, step_period, CreditHighLatency,
                            release_minimum(CreditHighLatency) + offset, .quiet_layer1(1),
                            .mask_off(1));
      $display("CREDIT P %0d, %0d cycles of %0d + %0d steps, HIT_LATENCY %0d then %0d, offset %0d",
               step_period, cycles, high_steps, batch, CreditHighLatency, low_latency,
               offset);

      credit_run(cycles, high_steps, batch, step_period, low_latency, chain, 1);
      credit_drained_misses(misses);
      credit_phase_misses[0] = misses;
      if (margin) begin
        credit_offset = offset - 1;
        credit_phase_gsn = credit_dense_gsns;
        credit_fresh = 1;
        $display("CREDIT second run at offset %0d from GSN %0d", credit_offset, credit_phase_gsn);
        credit_run(cycles, high_steps, batch, step_period, low_latency, chain, 0);
        credit_drained_misses(misses);
        credit_phase_misses[1] = misses - credit_phase_misses[0];
      end

      // The drained STEPS read lets the model check the tail windows in full after a run below
      // the minimum
      apb.get(counter_addr("REJ_TIMESTAMP"), late_hits);
      check(late_hits == 0, $sformatf("%0d hits of the dense run rejected by timestamp",
                                      late_hits));
      pattern = PatShower;
      shower.kind = ShowerNarrow;
      shower.peak = 220;
      shower.noise_permille = 20;
      for (int w = 0; w < CreditTailWindows; w++) begin
        wait_window_started();
        set_front_end(CreditTailSteps, CreditTailPeriod, QueueLowLatency,
                      release_minimum(credit_effective(QueueLowLatency)));
        commit();
        queue_delay.push_back(release_delay);
        credit_latency.push_back(hit_latency);
        credit_batch.push_back(0);
        void'(window());
      end

      expect_nonzero = '{"BINNED"};
      if (credit_offset < 0) begin
        measure_ready = 1;
        ready_limit = hold_bound(release_minimum(CreditHighLatency), step_period,
                                 short_caps_sum(), 1);
      end else begin
        check_ready_bound = 1;
      end
    endtask

    // Input events that a dense step of the window puts on the bus, before shedding
    function int credit_step_events(bit batched);
      if (credit_fan_in) return ch_per_port;
      return (batched ? num_ports - 1 : num_ports) * ch_per_port;
    endfunction

    // Most steps that can wait in the descriptor queue at once, each counted from its T_end to
    // its start
    function int credit_queue_bound();
      int changes[int];
      int first = 0;
      int held = 0;
      int most = 0;
      foreach (win_last[w]) begin
        for (int s = 0; s <= win_last[w]; s++) begin
          int index = step_index(first + s);
          int t_end = win_t0[w] + (s + 1) * win_period[w];
          if (index < 0) continue;
          if (!changes.exists(t_end)) changes[t_end] = 0;
          if (!changes.exists(hooks.step_start[index])) changes[hooks.step_start[index]] = 0;
          changes[t_end]++;
          changes[hooks.step_start[index]]--;
        end
        first += win_last[w] + 1;
      end
      foreach (changes[cycle]) begin
        held += changes[cycle];
        if (held > most) most = held;
      end
      return most;
    endfunction

    // Lines of the model's expectation that mark a region it checks only in part
    function int credit_partial_lines();
      int fd;
      int found = 0;
      string line;
      fd = $fopen(expect_path, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot read %s", expect_path));
        return -1;
      end
      while ($fgets(line, fd) > 0) begin
        if (line.substr(0, 4) == "SKIP " || line.substr(0, 8) == "CNTRANGE ") found++;
      end
      $fclose(fd);
      return found;
    endfunction

    // Latest cycle in which a step of a timer seal is queued, 4 * ChPerPort + 21 + j * (ChPerPort
    // + 5) after the seal. It is complete from the next cycle, so a release one cycle later or
    // more finds it complete.
    function int credit_queued(int gsn);
      return credit_seal[gsn] + 4 * ch_per_port + 21 + credit_j[gsn] * (ch_per_port + 5);
    endfunction

    // Every dense step starts at max(R(g), E(g - 1)), or later only if it may miss, and then by
    // the cycle after its queue bound. R(g) follows a late release of the step before, so the
    // upper chain takes the latest release the step before may have had.
    function void credit_release_checks();
      int steps[2][CreditPlaces];
      int allowed[2][CreditPlaces];
      int late[2][CreditPlaces];
      int release_low = 0;
      int release_high = 0;
      int previous_end = 0;
      int margin_low[2];
      margin_low = '{1 << 30, 1 << 30};
      for (int phase = 0; phase < 2; phase++) begin
        for (int j = 0; j < CreditPlaces; j++) begin
          steps[phase][j] = 0;
          allowed[phase][j] = 0;
          late[phase][j] = 0;
        end
      end
      foreach (hooks.step_gsn[i]) begin
        int gsn = hooks.step_gsn[i];
        int phase;
        int j;
        int queued;
        int nominal;
        int low;
        int high;
        bit may_miss;
        if (i > 0) previous_end = hooks.step_start[i-1] + hooks.step_cycles[i-1];
        if (gsn >= credit_dense_gsns || gsn >= credit_t_end.size()) continue;
        phase = credit_phase_gsn >= 0 && gsn >= credit_phase_gsn;
        j = credit_j[gsn];
        queued = credit_queued(gsn);
        nominal = credit_t_end[gsn] + credit_delay[gsn];
        if (gsn == 0 || phase && gsn == credit_phase_gsn) begin
          release_low = 0;
          release_high = 0;
        end
        release_low = nominal > release_low ? nominal : release_low;
        may_miss = queued >= release_low;
        if (release_low - queued < margin_low[phase]) margin_low[phase] = release_low - queued;
        release_high = nominal > release_high ? nominal : release_high;
        if (may_miss && queued + 1 > release_high) release_high = queued + 1;
        low = release_low > previous_end ? release_low : previous_end;
        high = release_high > previous_end ? release_high : previous_end;
        if (j >= CreditPlaces) begin
          tb_error($sformatf("step %0d is step %0d of its timer seal", gsn, j));
          continue;
        end
        steps[phase][j]++;
        allowed[phase][j] += may_miss;
        if (hooks.step_start[i] > low) late[phase][j]++;
        check(hooks.step_start[i] >= low, $sformatf(
              "step %0d starts in cycle %0d, before its release %0d or the end %0d of the one before",
              gsn, hooks.step_start[i], release_low, previous_end));
        check(hooks.step_start[i] <= low || may_miss, $sformatf(
              "step %0d (j %0d) starts in cycle %0d after its release %0d, queued by %0d",
              gsn, j, hooks.step_start[i], release_low, queued));
        check(hooks.step_start[i] <= high, $sformatf(
              "step %0d (j %0d) starts in cycle %0d, after the cycle %0d following its queue bound",
              gsn, j, hooks.step_start[i], queued + 1));
      end

      for (int phase = 0; phase < 2; phase++) begin
        int phase_allowed = 0;
        int phase_late = 0;
        if (phase == 1 && credit_phase_gsn < 0) break;
        for (int j = 0; j < CreditPlaces; j++) begin
          if (steps[phase][j] == 0) continue;
          $display("CREDIT offset %0d, j %0d: %0d steps, %0d may miss, %0d started late",
                   credit_phase_offset[phase], j, steps[phase][j], allowed[phase][j],
                   late[phase][j]);
          phase_allowed += allowed[phase][j];
          phase_late += late[phase][j];
        end
        $display("CREDIT offset %0d: RELEASE_MISS %0d, %0d may miss, least gap to the bound %0d",
                 credit_phase_offset[phase], credit_phase_misses[phase], phase_allowed,
                 margin_low[phase]);
        check(credit_phase_misses[phase] >= phase_late &&
              credit_phase_misses[phase] <= phase_allowed, $sformatf(
              "RELEASE_MISS %0d at offset %0d, %0d steps started late and %0d may miss",
              credit_phase_misses[phase], credit_phase_offset[phase], phase_late, phase_allowed));
      end

      // No dense step may miss from CreditMarginSafe cycles below the minimum up
      if (credit_phase_offset[0] >= -CreditMarginSafe) begin
        check(margin_low[0] > 0, $sformatf(
              "a step may miss at offset %0d, the queue bounds leave %0d cycles",
              credit_phase_offset[0], margin_low[0]));
      end
    endfunction

    function void credit_end_checks();
      int late = late_starts();
      int dense_unshed = 0;
      int dense_full = 0;
      int shed = 0;
      void'(hold_run_summary());
      foreach (hooks.step_gsn[i]) begin
        int first = 0;
        int w = 0;
        if (hooks.step_gsn[i] >= credit_dense_gsns) continue;
        while (w < credit_dense_windows && hooks.step_gsn[i] > first + win_last[w]) begin
          first += win_last[w] + 1;
          w++;
        end
        if (hooks.step_shed[i]) begin
          shed++;
          continue;
        end
        dense_unshed++;
        if (hooks.step_counts[i][0] == credit_step_events(credit_batch[w])) dense_full++;
      end
      $display("CREDIT %0d dense steps, %0d shed, %0d of %0d unshed with every input event",
               credit_dense_gsns, shed, dense_full, dense_unshed);
      $display("CREDIT %0d steps started after their release cycle, RELEASE_MISS %0d", late,
               obs_cnt["RELEASE_MISS"]);
      check(credit_dense_gsns >= CreditDenseSteps, $sformatf(
            "%0d dense steps, below %0d", credit_dense_gsns, CreditDenseSteps));
      check(dense_full == dense_unshed && dense_unshed > 0, $sformatf(
            "%0d of %0d unshed dense steps carry every input event", dense_full, dense_unshed));
      check(obs_cnt["WIN_REFUSED"] == 0, $sformatf("WIN_REFUSED %0d", obs_cnt["WIN_REFUSED"]));
      check(obs_cnt["RELEASE_MISS"] >= late, $sformatf(
            "RELEASE_MISS %0d, but %0d steps started after their release cycle",
            obs_cnt["RELEASE_MISS"], late));

      if (!credit_long) credit_release_checks();
      if (credit_phase_gsn >= 0 || credit_offset < 0) return;

      // A long batch passes the model's pool count, so the model checks the run in part. At the
      // minimum and with a descriptor queue that cannot fill, only a pool stall past a release
      // cycle can then delay a release.
      if (credit_long) begin
        int queue = credit_queue_bound();
        $display("CREDIT at most %0d steps between T_end and start, descriptor queue %0d", queue,
                 DescDepth);
        check(queue < DescDepth, $sformatf(
              "%0d steps can wait for their start, the descriptor queue can fill", queue));
        check(obs_cnt["POOL_STALL"] > 0 || obs_cnt["RELEASE_MISS"] == 0 && late == 0, $sformatf(
              "RELEASE_MISS %0d and %0d late starts at the HL_eff minimum without a pool stall",
              obs_cnt["RELEASE_MISS"], late));
        return;
      end

      // At the minimum every release is on time and no pool stalls, and the model must have
      // checked the whole run
      check(obs_cnt["RELEASE_MISS"] == 0 && obs_cnt["POOL_STALL"] == 0, $sformatf(
            "RELEASE_MISS %0d POOL_STALL %0d at the HL_eff minimum", obs_cnt["RELEASE_MISS"],
            obs_cnt["POOL_STALL"]));
      if (pass == 2) begin
        int partial = credit_partial_lines();
        check(partial == 0, $sformatf("the model checks the run in part (%0d region lines)",
                                      partial));
      end
    endfunction

    // ========================================================================
    // INTAKE RATE OF AN EARLY PORT
    // ========================================================================
    localparam int RateSteps = 64;
    localparam int RateSealCost = 5;  // cycles of intake that a seal behind a waiting hit costs

    int rate_dense_first;  // first cycle of the window above the sustained rate

    // Port 0 hits every channel and then piles up, one hit per cycle from the first cycle of each
    // step. The first window sends P - 5 hits per step, exactly the intake left by the seals,
    // and the second one hit more, so its FIFO gains a hit per step until it is full.
    task test_seal_rate();
      int t0;
      int tag;
      short_period_bring_up(RateSteps, QueuePeriod, QueueLowLatency,
                            release_minimum(QueueLowLatency), .quiet_layer1(1), .mask_off(1));
      tag = queue_window(release_delay, t0);
      for (int s = 0; s < length; s++) begin
        credit_port_hits(0, tag, s, s, t0 + s * period + (s == 0), period - RateSealCost);
      end

      wait_window_started();
      set_front_end(RateSteps, QueuePeriod, QueueLowLatency, release_minimum(QueueLowLatency));
      commit();
      tag = queue_window(release_delay, t0);
      rate_dense_first = t0;
      for (int s = 0; s < length; s++) begin
        credit_port_hits(0, tag, s, RateSteps + s, t0 + s * period + (s == 0),
                         period - RateSealCost + 1);
      end
      measure_ready = 1;
      ready_limit = ch_per_port + 8;
      check_ready_bound = 1;
    endtask

    function void seal_rate_end_checks();
      int early = 0;
      int dense = 0;
      int first = -1;
      int others = 0;
      foreach (ready_run_port[r]) begin
        if (ready_run_port[r] != 0) others++;
        else if (ready_run_first[r] < rate_dense_first) early++;
        else begin
          dense++;
          if (first < 0) first = ready_run_first[r];
        end
      end
      $display("RATE port 0: %0d hits per step of %0d cycles, %0d hit_ready low runs", QueuePeriod
               - RateSealCost, QueuePeriod, early);
      $display("RATE port 0: %0d hits per step of %0d cycles, %0d hit_ready low runs, first in step %0d",
               QueuePeriod - RateSealCost + 1, QueuePeriod, dense,
               first < 0 ? -1 : (first - rate_dense_first) / QueuePeriod);
      $display("RATE %0d hit_ready low runs on the other ports, longest on port 0 %0d cycles",
               others, ready_low_max[0]);
      check(early == 0, $sformatf("hit_ready[0] falls %0d times at P - 5 hits per step", early));
      check(dense > 0, "hit_ready[0] never falls at P - 4 hits per step");
      check(others == 0, $sformatf("hit_ready falls %0d times on a port without hits", others));
      check(obs_cnt["REJ_TIMESTAMP"] == 0, $sformatf("%0d hits rejected by timestamp",
                                                     obs_cnt["REJ_TIMESTAMP"]));
    endfunction

    // ========================================================================
    // INGEST FIFO AT THE TIMER SEAL
    // ========================================================================
    localparam int FifoPeriod = 96;
    localparam int FifoGroups = 8;
    localparam int FifoGroupSteps = 4;
    localparam int FifoSealCost = 5;
    localparam int FifoWaitLimit = 16;  // hits a full ingest FIFO can hold

    int fifo_first_gsn[2];
    int fifo_t0[2];
    int fifo_misses[2];

    // Hits of port 0 in step k of a group, full steps and then a light one that lets the FIFO
    // drain
    function int fifo_hits(int k);
      return k == FifoGroupSteps - 1 ? 40 : FifoPeriod;
    endfunction

    // Port 0 sends the same hits in both windows. In the first, each step's hits run one per
    // cycle up to the cycle before its timer seal, so every full step leaves five more hits in
    // the FIFO than the one before. In the second, each group is sent from the first cycle of
    // its first step with a seal's five cycles between steps, so each step is sealed by the next
    // one's first hit with its FIFO drained.
    task test_dense_port_fifo();
      bit [31:0] value;
      short_period_bring_up(FifoGroups * FifoGroupSteps, FifoPeriod, QueueLowLatency,
                            release_minimum(QueueLowLatency), .quiet_layer1(1), .mask_off(1));
      for (int phase = 0; phase < 2; phase++) begin
        int t0;
        int tag;
        if (phase == 1) begin
          wait_window_started();
          set_front_end(FifoGroups * FifoGroupSteps, FifoPeriod, QueueLowLatency,
                        release_minimum(QueueLowLatency));
          commit();
        end
        tag = queue_window(release_delay, t0);
        fifo_t0[phase] = t0;
        fifo_first_gsn[phase] = phase * FifoGroups * FifoGroupSteps;
        for (int s = 0; s < length; s++) begin
          int k = s % FifoGroupSteps;
          int start;
          if (phase == 0) start = t0 + (s + 1) * period + hit_latency - fifo_hits(k);
          else begin
            start = t0 + (s - k) * period;
            for (int i = 0; i < k; i++) start += fifo_hits(i) + FifoSealCost;
          end
          credit_port_hits(0, tag, s, fifo_first_gsn[phase] + s, start, fifo_hits(k));
        end
        drain();
        apb.get(counter_addr("RELEASE_MISS"), value);
        fifo_misses[phase] = int'(value) - (phase == 1 ? fifo_misses[0] : 0);
      end
      measure_ready = 1;
      ready_limit = ch_per_port + 8;
      check_ready_bound = 1;
    endtask

    // A step released late is complete by its timer seal plus 4 * ChPerPort + 22 and one cycle
    // for each hit waiting at the seal, at most a full FIFO
    function void dense_port_fifo_end_checks();
      int late[2];
      int dense[2];
      int previous_end = 0;
      late = '{0, 0};
      dense = '{0, 0};
      foreach (hooks.step_gsn[i]) begin
        int gsn = hooks.step_gsn[i];
        int phase = gsn >= fifo_first_gsn[1];
        int s = gsn - fifo_first_gsn[phase];
        int t_end = fifo_t0[phase] + (s + 1) * FifoPeriod;
        int nominal = t_end + release_minimum(QueueLowLatency);
        int low;
        int latest = t_end + QueueLowLatency + 4 * ch_per_port + 22 + FifoWaitLimit;
        if (i > 0) previous_end = hooks.step_start[i-1] + hooks.step_cycles[i-1];
        if (gsn >= 2 * FifoGroups * FifoGroupSteps) continue;
        low = nominal > previous_end ? nominal : previous_end;
        if (fifo_hits(s % FifoGroupSteps) > FifoPeriod - FifoSealCost) dense[phase]++;
        if (hooks.step_start[i] > low) late[phase]++;
        check(hooks.step_start[i] >= low, $sformatf(
              "step %0d starts in cycle %0d, before its release %0d", gsn, hooks.step_start[i],
              low));
        check(hooks.step_start[i] <= (latest > low ? latest : low), $sformatf(
              "step %0d starts in cycle %0d, after %0d with a full FIFO at its seal", gsn,
              hooks.step_start[i], latest));
      end
      for (int phase = 0; phase < 2; phase++) begin
        $display("FIFO %s: %0d steps above P - 5 hits, %0d started late, RELEASE_MISS %0d",
                 phase == 0 ? "hits up to the seal" : "hits sent early", dense[phase],
                 late[phase], fifo_misses[phase]);
      end
      check(fifo_misses[0] >= late[0] && fifo_misses[0] <= dense[0], $sformatf(
            "RELEASE_MISS %0d with hits up to the seal, %0d late starts, %0d steps above P - 5",
            fifo_misses[0], late[0], dense[0]));
      check(fifo_misses[1] == 0 && late[1] == 0, $sformatf(
            "RELEASE_MISS %0d and %0d late starts with at most 10 hits waiting at each seal",
            fifo_misses[1], late[1]));
      $display("FIFO %0d hits held past their seal and rejected by timestamp",
               obs_cnt["REJ_TIMESTAMP"]);
    endfunction
