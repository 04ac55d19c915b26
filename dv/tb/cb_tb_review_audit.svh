    // ========================================================================
    // PARAMETER QUEUE BEHIND A LAGGING SEQUENCER
    // ========================================================================
    localparam int LagSharedWindows = 12;
    localparam int LagRewrittenWindows = 24;

    int lag_t0[$];  // start cycle of every window_start
    bit lag_pending[$];  // commit pending at that start
    bit lag_opened[$];  // WINDOW_OPEN in the window's first step
    int lag_phase_split;  // first start of the rewritten phase

    task lag_window(bit pending);
      bit [31:0] status;
      void'(window());
      lag_t0.push_back(last_t0());
      lag_pending.push_back(pending);
      wait_until(last_t0() + 2);
      apb.get(RegStatus, status);
      lag_opened.push_back(status[StatWindowOpen]);
    endtask

    // A dense step puts the sequencer behind, and one-step windows follow back to back, first
    // on one shared set and then with L1_THR and COMMIT before every start
    task test_review_param_queue_lag();
      bring_up(4);
      dense_step = 1;
      lag_window(1);
      dense_step = -1;
      set_front_end(1, period, hit_latency, release_delay);
      commit();
      for (int w = 0; w < LagSharedWindows; w++) begin
        shower.centre = 20 * w;
        lag_window(w == 0);
      end

      lag_phase_split = lag_t0.size();
      dense_step = 0;
      for (int w = 0; w < LagRewrittenWindows; w++) begin
        apb.set(RegL1Thr, 600 + 20 * w);
        commit();
        shower.centre = (30 + 37 * w) % num_channels();
        lag_window(1);
        dense_step = -1;
      end

      drain();
      read_counters();
      lag_checks();
    endtask

    // The record of opened window k is pushed one cycle before it is taken, as TREADY stays high
    function int lag_push(int k);
      return (k < obs_rec_cycle.size()) ? obs_rec_cycle[k] - 1 : 32'h7FFF_FFFF;
    endfunction

    // Parameter entries rebuilt from the observed starts and record pushes. A start with commit
    // pending must be refused exactly when four entries are allocated.
    function void lag_checks();
      int entry_t0[$];
      int entry_last[$];  // opened window whose record frees the entry
      int opened = 0;
      int refused = 0;
      int opened_after_refusal = 0;
      int most_windows = 0;
      int most_sets = 0;

      foreach (lag_t0[i]) begin
        if (!lag_opened[i]) continue;
        if (lag_pending[i] || entry_t0.size() == 0) begin
          entry_t0.push_back(lag_t0[i]);
          entry_last.push_back(opened);
        end else entry_last[entry_last.size()-1] = opened;
        opened++;
      end

      opened = 0;
      foreach (lag_t0[i]) begin
        int t = lag_t0[i];
        int sets = 0;
        int windows = 0;
        bit expected;
        // The newest entry stays allocated
        foreach (entry_t0[e]) begin
          int held_until = 32'h7FFF_FFFF;
          if (e + 1 < entry_t0.size()) begin
            held_until = lag_push(entry_last[e]);
            if (entry_t0[e+1] > held_until) held_until = entry_t0[e+1];
          end
          if (entry_t0[e] < t && t <= held_until) sets++;
        end
        for (int k = 0; k < opened; k++) if (lag_push(k) >= t) windows++;
        expected = lag_pending[i] ? sets < 4 : entry_t0.size() > 0;
        check(lag_opened[i] == expected, $sformatf(
              "start %0d in cycle %0d with %0d sets and %0d windows in flight, commit pending %0d: %s",
              i, t, sets, windows, lag_pending[i], lag_opened[i] ? "opened" : "refused"));
        if (i > 0 && i < lag_phase_split) begin
          if (windows > most_windows) most_windows = windows;
          if (sets > most_sets) most_sets = sets;
          check(lag_opened[i], $sformatf("start %0d on the shared set refused", i));
        end
        if (lag_opened[i]) begin
          if (refused > 0) opened_after_refusal++;
          opened++;
        end else refused++;
      end

      $display("LAG shared set: up to %0d windows and %0d sets in flight at a start", most_windows,
               most_sets);
      $display("LAG rewritten sets: %0d starts refused with four sets in flight, %0d opened after the first refusal",
               refused, opened_after_refusal);
      check(most_windows >= 3, $sformatf(
            "at most %0d windows in flight on the shared set, the sequencer never lagged",
            most_windows));
      check(refused > 0 && opened_after_refusal > 0,
            "the rewritten sets never filled the queue and freed it again");
      check(obs_cnt["WIN_REFUSED"] == refused && obs_cnt["WIN_OPENED"] == opened, $sformatf(
            "WIN_REFUSED %0d WIN_OPENED %0d, expected %0d and %0d", obs_cnt["WIN_REFUSED"],
            obs_cnt["WIN_OPENED"], refused, opened));
      check(obs_rec.size() == opened, $sformatf("%0d records for %0d windows", obs_rec.size(),
                                                opened));
      foreach (obs_rec[k]) begin
        bit [63:0] rec;
        void'($sscanf(obs_rec[k], "%h", rec));
        check(rec[55:48] == 8'(k), $sformatf("record %0d carries window %0d", k, rec[55:48]));
      end
    endfunction

    // ========================================================================
    // SUSTAINED BURST ON EVERY CHANNEL
    // ========================================================================
    localparam int SustainedWindows = 2;
    localparam int SustainedQuietWindows = 2;
    localparam int SustainedLength = 20;

    // 18 + inputs + layer 1 + layer 2 spike events
    function int step_cycles_max();
      int l1_neurons = num_cores * core_lanes;
      return 18 + num_channels() + l1_neurons + l1_neurons / 2;
    endfunction

    // Each port sends its hits at one per cycle from the second cycle of the step, so no port
    // may drop hit_ready
    function void sustained_step(int tag, int t0, int step);
      for (int p = 0; p < num_ports; p++) begin
        for (int i = 0; i < ch_per_port; i++) begin
          dig[p].push(t0 + step * period + 1 + i,
                      hit_word(tag, p * ch_per_port + i, step, 40 + int'($urandom_range(210))));
        end
      end
    endfunction

    // Masking is off, so every channel keeps firing through both dense windows. The quiet
    // windows after them carry no hits.
    task test_review_sustained_burst();
      wait_init();
      apb.set(RegMaskCfg, 0);
      bring_up(SustainedLength);
      for (int w = 0; w < SustainedWindows + SustainedQuietWindows; w++) begin
        int t0;
        int tag = open_window(t0);
        if (w < SustainedWindows) for (int s = 0; s < length; s++) sustained_step(tag, t0, s);
      end
      measure_ready = 1;
      ready_limit = 0;
      drain();
      read_counters();
      sustained_checks();
    endtask

    // Lag is S - R with R = T_end + RELEASE_DELAY. Every step must end before
    // T_end(g + 8) + W_eff + D_max, and W_eff is RELEASE_DELAY here.
    function void sustained_checks();
      int gsn = 0;
      int lag = 0;
      int lag_before = 0;
      bit shed_before = 0;
      int peak = 0;
      int shed_total = 0;
      int shed_steps[$];
      foreach (win_t0[w]) begin
        shed_steps.push_back(0);
        for (int s = 0; s <= win_last[w]; s++) begin
          int k = step_index(gsn);
          int step_end;
          int t_end = win_t0[w] + (s + 1) * win_period[w];
          if (k < 0) begin
            tb_error($sformatf("step %0d did not run", gsn));
            return;
          end
          lag = hooks.step_start[k] - (t_end + release_delay);
          step_end = hooks.step_start[k] + hooks.step_cycles[k];
          if (lag > peak) peak = lag;
          check(lag >= 0, $sformatf("step %0d starts %0d cycles before its release", gsn, -lag));
          check(step_end < t_end + 8 * period + release_delay + step_cycles_max(), $sformatf(
                "step %0d ends in cycle %0d, %0d cycles after its own end", gsn, step_end,
                step_end - t_end));
          if (shed_before) begin
            check(lag < lag_before, $sformatf(
                  "step %0d starts %0d cycles after its release, %0d for the shed step before",
                  gsn, lag, lag_before));
          end
          if (hooks.step_shed[k]) begin
            shed_steps[w]++;
            check(hooks.step_cycles[k] <= shed_cost() && hooks.step_cycles[k] < period,
                  $sformatf("shed step %0d takes %0d cycles, cost %0d, P %0d", gsn,
                            hooks.step_cycles[k], shed_cost(), period));
          end
          shed_before = hooks.step_shed[k];
          lag_before = lag;
          gsn++;
        end
        shed_total += shed_steps[w];
      end

      $display("BURST largest lag %0d cycles, shed steps %0d of %0d, last step lag %0d", peak,
               shed_total, gsn, lag);
      for (int w = 0; w < SustainedWindows; w++) begin
        check(shed_steps[w] > 0, $sformatf("no step of dense window %0d ran in shed mode", w));
      end
      check(lag == 0, $sformatf("last step starts %0d cycles after its release", lag));
      check(obs_cnt["SHED_STEPS"] == shed_total, $sformatf(
            "SHED_STEPS %0d, %0d shed steps reported", obs_cnt["SHED_STEPS"], shed_total));
      check(obs_cnt["SHED"] > 0 && obs_cnt["SPIKES_DROPPED"] > 0, $sformatf(
            "SHED %0d SPIKES_DROPPED %0d", obs_cnt["SHED"], obs_cnt["SPIKES_DROPPED"]));
      check(obs_cnt["RELEASE_MISS"] == 0 && obs_cnt["POOL_STALL"] == 0 &&
            obs_cnt["REJ_TIMESTAMP"] == 0 && obs_cnt["MASKED"] == 0, $sformatf(
            "RELEASE_MISS %0d POOL_STALL %0d REJ_TIMESTAMP %0d MASKED %0d",
            obs_cnt["RELEASE_MISS"], obs_cnt["POOL_STALL"], obs_cnt["REJ_TIMESTAMP"],
            obs_cnt["MASKED"]));
      check(obs_rec.size() == win_t0.size(), $sformatf("%0d records for %0d windows",
                                                       obs_rec.size(), win_t0.size()));
    endfunction
