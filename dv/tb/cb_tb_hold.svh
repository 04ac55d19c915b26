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
