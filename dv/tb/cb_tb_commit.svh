    // ========================================================================
    // SHED CAPS OF SETS IN FLIGHT
    // ========================================================================
    localparam int CommitLongPeriod = 600;
    localparam int CommitLongSteps = 2;
    localparam int CommitLongInputs = 200;
    localparam int CommitLongSpikes1 = 100;
    localparam int CommitLongSpikes2 = 50;
    localparam int CommitShortSteps = 3;
    localparam int CommitShortInputs = 30;
    localparam int CommitShortSpikes1 = 12;
    localparam int CommitShortSpikes2 = 6;
    localparam int CommitLongCost = 18 + CommitLongInputs + CommitLongSpikes1 + CommitLongSpikes2;
    localparam int CommitDelay = 384;
    localparam int CommitHeldDelay = 1800;  // keeps C allocated behind two newer entries
    localparam int CommitFourPeriod = 400;
    localparam int CommitLastPeriod = 200;
    localparam int CommitLastInputs = 100;
    localparam int CommitLastSpikes1 = 20;
    localparam int CommitLastSpikes2 = 12;
    localparam int CommitLastCost = 18 + CommitLastInputs + CommitLastSpikes1 + CommitLastSpikes2;
    localparam int CommitShortCost = 18 + CommitShortInputs + CommitShortSpikes1 +
                                     CommitShortSpikes2;
    localparam int CommitShedPeriod = 120;
    localparam int CommitShedSteps = 12;
    localparam int CommitShedDense = 7;  // dense steps that build the backlog
    localparam int CommitShedInputs = 50;
    localparam int CommitShedSpikes1 = 15;
    localparam int CommitShedSpikes2 = 6;
    localparam int CommitShedCost = 18 + CommitShedInputs + CommitShedSpikes1 + CommitShedSpikes2;
    localparam int CommitBehindSteps = 12;

    int commit_windows;
    string commit_windows_names[4] = '{"J", "K", "L", "M"};

    task set_caps(int inputs, int spikes1, int spikes2);
      apb.set(RegShedInputs, inputs);
      apb.set(RegShedSpikes1, spikes1);
      apb.set(RegShedSpikes2, spikes2);
    endtask

    task short_caps();
      set_caps(CommitShortInputs, CommitShortSpikes1, CommitShortSpikes2);
    endtask

    task long_caps();
      set_caps(CommitLongInputs, CommitLongSpikes1, CommitLongSpikes2);
    endtask

    // A refused COMMIT leaves commit pending clear, because every case starts without one
    task commit_expect(bit refused, string what);
      bit [31:0] status;
      bit err;
      int done;
      apb.write(RegCommit, 1, err);
      done = vif.cycle_now;
      check(err == refused, $sformatf("COMMIT of %s: PSLVERR %0d in cycle %0d, expected %0d",
                                      what, err, done, refused));
      apb.get(RegStatus, status);
      check(status[StatCommitPending] == !refused, $sformatf(
            "COMMIT_PENDING %0d after the COMMIT of %s", status[StatCommitPending], what));
      $display("COMMIT %s: PSLVERR %0d in cycle %0d, expected %0d", what, err, done, refused);
    endtask

    task expect_commit_pending(bit pending, string what);
      bit [31:0] status;
      apb.get(RegStatus, status);
      check(status[StatCommitPending] == pending, $sformatf(
            "COMMIT_PENDING %0d %s, expected %0d", status[StatCommitPending], what, pending));
    endtask

    function void commit_window();
      shower.kind = commit_windows % 2 ? ShowerWide : ShowerNarrow;
      shower.centre = (5 + 37 * commit_windows) % num_channels();
      shower.peak = 150 + 13 * commit_windows;
      commit_windows++;
      void'(window());
    endfunction

    // Every channel at full scale in the dense steps, then three channels of every eight
    function void shed_window(int steps, int dense_steps);
      int t0;
      int tag = open_window(t0, steps);
      for (int s = 0; s < steps; s++) begin
        hit_t hits[$];
        for (int ch = 0; ch < num_channels(); ch++) begin
          if (s < dense_steps) cb_shower_gen::add_hit(hits, s, ch, 230);
          else if (ch % 8 < 3) cb_shower_gen::add_hit(hits, s, ch, 8 + 100);
        end
        queue_hits(hits, tag, t0 + s * period);
      end
      commit_windows++;
    endfunction

    // Four one-step windows on their own entries, J, K and L at P = 400 with the short caps and
    // M at P = 200 with a cost of 150. The long RELEASE_DELAY keeps all four allocated while the
    // shadows are tried against M at both boundaries. J, K and L pass every check, so M alone
    // refuses. The last accepted COMMIT is taken by N once the record of J frees an entry.
    task commit_four_entries();
      bit [31:0] status;
      int records;
      foreach (commit_windows_names[i]) begin
        if (i < 3) begin
          short_caps();
          set_front_end(1, CommitFourPeriod, hit_latency, CommitHeldDelay);
        end else begin
          set_caps(CommitLastInputs, CommitLastSpikes1, CommitLastSpikes2);
          set_front_end(1, CommitLastPeriod, hit_latency, CommitHeldDelay);
        end
        commit_expect(0, $sformatf("%s with %0d entries allocated", commit_windows_names[i],
                                   i == 0 ? 1 : i));
        commit_window();
        wait_window_started();
      end

      // Cost of the shadows against the period of M
      expect_pq_used(4, "with J, K, L and M");
      records = obs_rec.size();
      check(records == commit_windows - 4, $sformatf(
            "%0d records before the COMMITs behind J, K, L and M, expected %0d", records,
            commit_windows - 4));
      set_caps(CommitLastPeriod - 18 - 30 - 12, 30, 12);
      set_front_end(1, CommitFourPeriod, hit_latency, CommitHeldDelay);
      commit_expect(1, "cost 200 with M allocated at period 200 behind J, K and L");
      expect_pq_used(4, "after the refused COMMIT of cost 200");
      apb.set(RegShedInputs, CommitLastPeriod - 18 - 30 - 12 - 1);
      commit_expect(0, "cost 199 with M allocated at period 200 behind J, K and L");

      // Period of the shadows against the cost of M
      short_caps();
      period = CommitLastCost;
      apb.set(RegStepPeriod, period);
      commit_expect(1, "period 150 with M allocated at cost 150 behind J, K and L");
      expect_pq_used(4, "after the refused COMMIT of period 150");
      period = CommitLastCost + 1;
      apb.set(RegStepPeriod, period);
      commit_expect(0, "period 151 with M allocated at cost 150 behind J, K and L");
      check(obs_rec.size() == records, $sformatf(
            "%0d records by the last COMMIT behind J, K, L and M, expected %0d", obs_rec.size(),
            records));

      // N on the accepted set once J is freed
      wait_records(records + 1, 4000);
      wait_cycles(4);
      expect_pq_used(3, "after the record of J");
      expect_commit_pending(1, "after the record of J");
      commit_window();
      wait_window_started();
      wait_records(commit_windows, 8000);
      wait_cycles(4);
      expect_pq_used(1, "after the records of J to N");
    endtask

    // X at P = 120 with caps of cost 89 builds a backlog with its dense steps and sheds. Y at
    // P = 90 is tried at the boundary 89 against X while X is allocated and runs behind it, so
    // the shed steps of X take at most one cycle less than the period of Y. Y is long enough
    // for its first steps to shed on their own caps too. At small size no step takes as long as
    // 72 cycles, so no backlog builds and neither window sheds.
    task commit_shed_boundary();
      bit full = ch_per_port == ChPerPortFull;
      int first = obs_rec.size();
      int degraded = 0;
      bit [31:0] shed_steps;
      set_caps(CommitShedInputs, CommitShedSpikes1, CommitShedSpikes2);
      set_front_end(CommitShedSteps, CommitShedPeriod, hit_latency, CommitDelay);
      commit_expect(0, "cost 89 at period 120 for X");
      shed_window(CommitShedSteps, CommitShedDense);
      wait_window_started();

      expect_pq_used(1, "with X, N freed");
      short_caps();
      set_front_end(CommitBehindSteps, CommitShedCost, hit_latency, CommitDelay);
      commit_expect(1, "period 89 with X allocated at cost 89");
      period = CommitShedCost + 1;
      apb.set(RegStepPeriod, period);
      commit_expect(0, "period 90 with X allocated at cost 89");
      shed_window(CommitBehindSteps, 0);
      wait_window_started();

      wait_records(commit_windows, 30000);
      apb.get(counter_addr("SHED_STEPS"), shed_steps);
      for (int i = first; i < obs_rec.size(); i++) begin
        bit [63:0] rec;
        void'($sscanf(obs_rec[i], "%h", rec));
        degraded += rec[60];
      end
      $display("COMMIT shed windows X and Y: SHED_STEPS %0d, %0d of 2 records degraded",
               shed_steps, degraded);
      if (full) begin
        check(shed_steps > 0 && degraded == 2, $sformatf(
              "SHED_STEPS %0d and %0d degraded records after X and Y, expected both shed",
              shed_steps, degraded));
      end else begin
        check(shed_steps == 0 && degraded == 0, $sformatf(
              "SHED_STEPS %0d and %0d degraded records after X and Y at small size", shed_steps,
              degraded));
      end
    endtask

    // Window A runs on a long set (P = 600) whose caps cost 368 cycles. Each COMMIT of a later
    // set is tried at the cost boundary against one entry while it is allocated, first as the
    // newest entry and then behind a newer one, and tried again once that entry is freed. Every
    // case starts without a pending commit, so a refusal must leave it clear. Behind a newer
    // entry the COMMIT follows the shadow write that reaches the boundary in the next cycle.
    // C has a long RELEASE_DELAY, so its entry is still allocated when E starts. Then four
    // entries are held while only the newest blocks, and two windows at an accepted boundary
    // run shed steps.
    task test_commit_caps_mixed_periods();
      wait_init();
      long_caps();
      bring_up(CommitLongSteps, CommitLongPeriod);
      commit_window();
      wait_window_started();

      // Period against the cost of the long set, A newest
      expect_pq_used(1, "with A alone");
      short_caps();
      set_front_end(CommitShortSteps, CommitLongCost, hit_latency, CommitDelay);
      commit_expect(1, "period 368 with A allocated");
      set_front_end(CommitShortSteps, CommitLongCost + 1, hit_latency, CommitDelay);
      commit_expect(0, "period 369 with A allocated");
      commit_window();
      wait_window_started();

      // A behind the newer B, then freed by its record
      expect_pq_used(2, "with A and B");
      period = CommitLongCost;
      apb.set(RegStepPeriod, period);
      commit_expect(1, "period 368 with A allocated behind B");
      expect_pq_used(2, "after the refused COMMIT behind B");
      check(obs_rec.size() == 0, "the record of A came before the COMMIT behind B");
      wait_records(1);
      wait_cycles(4);
      expect_pq_used(1, "after the record of A");
      release_delay = CommitHeldDelay;
      apb.set(RegReleaseDelay, release_delay);
      commit_expect(0, "period 368 with A freed");
      commit_window();
      wait_window_started();

      // Cost against the period of the short set C, C newest
      expect_pq_used(2, "with B and C");
      long_caps();
      set_front_end(CommitLongSteps, CommitLongPeriod, hit_latency, CommitDelay);
      commit_expect(1, "cost 368 with C allocated");
      apb.set(RegShedSpikes2, CommitLongSpikes2 - 1);
      commit_expect(0, "cost 367 with C allocated");
      commit_window();
      wait_window_started();

      // C behind the newer D, then behind D and E, then freed by its record
      expect_pq_used(2, "with C and D");
      apb.set(RegShedSpikes2, CommitLongSpikes2);
      commit_expect(1, "cost 368 with C allocated behind D");
      expect_pq_used(2, "after the refused COMMIT behind D");
      check(obs_rec.size() == 2, $sformatf("%0d records before the COMMIT behind D, expected 2",
                                           obs_rec.size()));
      apb.set(RegShedSpikes2, CommitLongSpikes2 - 1);
      commit_expect(0, "cost 367 with C allocated behind D");
      commit_window();
      wait_window_started();
      expect_pq_used(3, "with C, D and E");
      apb.set(RegShedSpikes2, CommitLongSpikes2);
      commit_expect(1, "cost 368 with C allocated behind D and E");
      expect_pq_used(3, "after the refused COMMIT behind E");
      check(obs_rec.size() == 2, $sformatf("%0d records before the COMMIT behind E, expected 2",
                                           obs_rec.size()));
      wait_records(4);
      wait_cycles(4);
      expect_pq_used(1, "after the records of C and D");
      commit_expect(0, "cost 368 with C freed");
      commit_window();
      wait_window_started();

      // A shadow write withdraws an accepted COMMIT, so G shares the set of F
      short_caps();
      set_front_end(CommitShortSteps, CommitLongCost + 1, hit_latency, CommitDelay);
      commit_expect(0, "period 369 with F allocated");
      apb.set(RegStepPeriod, CommitLongCost);
      expect_commit_pending(0, "after the period write that follows the COMMIT");
      length = CommitLongSteps;
      period = CommitLongPeriod;
      commit_window();
      wait_window_started();

      // A shadow write in the start cycle of H is not taken, and I shares the set of H
      apb.set(RegStepPeriod, CommitLongCost + 1);
      commit_expect(0, "period 369 for H");
      length = CommitShortSteps;
      period = CommitLongCost + 1;
      commit_window();
      write_at(last_t0(), RegWinLength, 1);
      expect_commit_pending(0, "after the start of H");
      commit_window();

      wait_records(commit_windows, 30000);
      expect_pq_used(1, "after I");

      // Four entries allocated, then shed steps across an accepted boundary
      commit_four_entries();
      commit_shed_boundary();

      wait_records(commit_windows, 30000);
      expect_pq_used(1, "at rest");
      check(obs_rec.size() == commit_windows, $sformatf("%0d records, expected %0d",
                                                        obs_rec.size(), commit_windows));
      foreach (obs_rec[i]) begin
        bit [63:0] rec;
        void'($sscanf(obs_rec[i], "%h", rec));
        check(rec[55:48] == 8'(i) && rec[23:16] == 8'(win_last[i]), $sformatf(
              "record %0d: window %0d, decision step %0d, expected window %0d and step %0d", i,
              rec[55:48], rec[23:16], i, win_last[i]));
      end
    endtask
