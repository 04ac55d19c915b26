    // ========================================================================
    // QUEUE HOLD BOUND
    // ========================================================================
    localparam int HoldPoolDepth = 1024;
    localparam int HoldStepsAhead = 37;  // running step, descriptor queue and a done queue
    localparam int HoldSparsePeriod = 187;
    localparam int HoldSparseSteps = 15;
    localparam int HoldDenseSteps = 8;
    localparam int HoldFastSteps = 80;
    localparam int HoldQuietSteps = 16;

    function int step_max();
      return 18 + num_channels() + num_cores * core_lanes + num_cores * core_lanes / 2;
    endfunction

    // Steps that can wait in shed mode ahead of the last step that must end
    function int hold_shed_steps();
      return HoldStepsAhead - HoldPoolDepth / ch_per_port;
    endfunction

    // T_hold of the Overload section. The shed term applies only when releases can bunch, which
    // takes a drop in RELEASE_DELAY between windows or a release miss.
    function int hold_bound(int delay, int short_period, int shed_caps, bit bunched);
      int shed_cycles = 18 + shed_caps < step_max() ? 18 + shed_caps : step_max();
      int bound = delay - 8 * short_period;
      if (bound < 0) bound = 0;
      bound += step_max() + 4 * ch_per_port + 26;
      if (bunched) bound += hold_shed_steps() * shed_cycles;
      return bound;
    endfunction

    // Sum of the caps that short_period_caps writes
    function int short_caps_sum();
      int inputs = num_channels() / 2 < 30 ? num_channels() / 2 : 30;
      int spikes1 = num_cores * core_lanes / 2 < 12 ? num_cores * core_lanes / 2 : 12;
      int spikes2 = num_cores * core_lanes / 4 < 6 ? num_cores * core_lanes / 4 : 6;
      return inputs + spikes1 + spikes2;
    endfunction

    // Window A at P = 187 and RELEASE_DELAY 4095 opens with 15 steps of a single hit. Full-scale
    // weights make each of them fire every neuron, so they run unshed for about 211 cycles and
    // keep the sequencer busy while the eight dense steps that close the window are released.
    // The sparse steps hold almost no pool room, so the pools fill with the dense steps of A and
    // the first dense steps of window B at P = 72, and every port's sample queue fills behind
    // them.
    task test_hold_sparse_backlog();
      int t0;
      int tag;
      bit [31:0] steps;
      hit_latency   = QueueLowLatency;
      release_delay = QueueStallDelay;
      weight_set = WeightStrong;
      wait_init();
      short_period_caps();
      apb.set(RegMaskCfg, 0);
      bring_up(HoldSparseSteps + HoldDenseSteps, HoldSparsePeriod);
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
      wait_window_started();
      set_front_end(HoldQuietSteps, QueuePeriod, QueueLowLatency,
                    release_minimum(QueueLowLatency));
      commit();
      pattern = PatQuiet;
      void'(window());
      void'(window());

      drain();
      apb.get(counter_addr("STEPS"), steps);
      check(steps == HoldSparseSteps + HoldDenseSteps + HoldFastSteps + 2 * HoldQuietSteps,
            $sformatf("STEPS %0d after the stall", steps));

      pattern = PatShower;
      shower.kind = ShowerNarrow;
      shower.peak = 220;
      shower.noise_permille = 20;
      set_front_end(16, 96, QueueLowLatency, release_minimum(QueueLowLatency));
      commit();
      showers(2);

      measure_ready = 1;
      ready_limit = hold_bound(QueueStallDelay, QueuePeriod, short_caps_sum(), 1);
      expect_nonzero = '{"POOL_STALL", "SHED_STEPS"};
    endtask

    function void hold_end_checks();
      int longest = 0;
      int longest_port = 0;
      int longest_first = 0;
      int over = 0;
      int sparse_unshed = 0;
      int sparse_cycles = 0;
      foreach (ready_run_cycles[i]) begin
        if (ready_run_cycles[i] > ready_limit) over++;
        if (ready_run_cycles[i] > longest) begin
          longest = ready_run_cycles[i];
          longest_port = ready_run_port[i];
          longest_first = ready_run_first[i];
        end
      end
      foreach (hooks.step_gsn[i]) begin
        if (hooks.step_gsn[i] < HoldSparseSteps && !hooks.step_shed[i]) begin
          sparse_unshed++;
          if (hooks.step_cycles[i] > sparse_cycles) sparse_cycles = hooks.step_cycles[i];
        end
      end
      $display("HOLD %0d hit_ready low runs, longest %0d cycles on port %0d from cycle %0d",
               ready_run_cycles.size(), longest, longest_port, longest_first);
      $display("HOLD T_hold %0d, previous bound %0d, %0d sparse steps unshed, longest %0d cycles",
               ready_limit, QueueStallDelay - 16 * QueuePeriod + step_max() + 4 * ch_per_port + 26,
               sparse_unshed, sparse_cycles);
      check(over == 0, $sformatf("%0d hit_ready low runs above T_hold %0d", over, ready_limit));
      check(longest > ch_per_port + 8, $sformatf(
            "hit_ready low for at most %0d cycles, no sample queue filled", longest));
      check(sparse_unshed == HoldSparseSteps, $sformatf(
            "%0d of %0d sparse steps ran unshed", sparse_unshed, HoldSparseSteps));
      check(obs_rec.size() == win_t0.size(), $sformatf(
            "%0d records, expected %0d", obs_rec.size(), win_t0.size()));
      check(obs_cnt["TRIG_DROPPED"] == 0 && obs_cnt["RECORDS_DROPPED"] == 0, $sformatf(
            "TRIG_DROPPED %0d RECORDS_DROPPED %0d", obs_cnt["TRIG_DROPPED"],
            obs_cnt["RECORDS_DROPPED"]));
    endfunction
