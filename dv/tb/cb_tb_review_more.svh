    // ========================================================================
    // STRAGGLERS BESIDE THE NEXT WINDOW'S STEP 0
    // ========================================================================
    localparam int PairWindows = 7;
    localparam int PairOrdinary = 2;  // hits per port early in every step
    localparam int PairStragglers = 3;  // hits of A's last step on each straggler port
    localparam int PairDelays = 3;
    localparam int PairLength[PairWindows] = '{3, 3, 1, 1, 1, 1, 2};
    localparam int PairDelay[PairDelays] = '{1, 30, 88};  // first straggler after T0 of B

    int pair_t0[$];
    int pair_tag[$];
    int pair_base[$];  // GSN of each window's step 0
    int pair_cycle[NumPortsFull][$];  // planned acceptance, in time order per port
    bit [31:0] pair_word[NumPortsFull][$];
    bit [255:0] pair_inputs[int];  // channels of every GSN, identity map

    // Ports that carry stragglers of window a into the start of window a + 1 alternate
    function bit pair_straggler_port(int a, int port);
      return port % 2 == a % 2;
    endfunction

    function int pair_amp(int w, int step, int c);
      return 40 + (37 * w + 13 * step + 11 * c) % 180;
    endfunction

    function void pair_plan(int port, int cycle, int w, int step, int c, int amp);
      int channel = port * ch_per_port + c;
      int k = pair_cycle[port].size();
      while (k > 0 && pair_cycle[port][k-1] > cycle) k--;
      pair_cycle[port].insert(k, cycle);
      pair_word[port].insert(k, hit_word(pair_tag[w], channel, step, amp));
      if (!pair_inputs.exists(pair_base[w] + step)) pair_inputs[pair_base[w] + step] = '0;
      pair_inputs[pair_base[w] + step][channel] = 1'b1;
    endfunction

    // Straggler ports send PairStragglers hits of A's last step from T0(B) + delay, one per
    // cycle, and then hits of B's step 0 with the same channels and amplitudes. In the same
    // cycles as the stragglers the other ports send hits of B's step 0 on channels of their own.
    function void pair_boundary(int a);
      int b = a + 1;
      int last = PairLength[a] - 1;
      int first = pair_t0[b] + PairDelay[a%PairDelays];
      for (int p = 0; p < num_ports; p++) begin
        for (int k = 0; k < PairStragglers; k++) begin
          if (pair_straggler_port(a, p)) begin
            int c = PairOrdinary + k;
            int amp = pair_amp(a, last, c);
            pair_plan(p, first + k, a, last, c, amp);
            pair_plan(p, first + PairStragglers + k, b, 0, c, amp);
          end else begin
            int c = PairOrdinary + PairStragglers + k;
            pair_plan(p, first + k, b, 0, c, pair_amp(b, 0, c));
          end
        end
      end
    endfunction

    // Seven back-to-back windows of 3, 3, 1, 1, 1, 1 and 2 steps, so the pairs are 3 to 3, 3 to
    // 1, three times 1 to 1 (A's last step and B's step 0 both carry timestamp 0) and 1 to 2.
    // LENGTH changes with a COMMIT inside the window before the first of its new length.
    task test_back_to_back_pairs();
      bring_up(PairLength[0]);
      for (int w = 0; w < PairWindows; w++) begin
        int t0;
        pair_base.push_back(w == 0 ? 0 : pair_base[w-1] + PairLength[w-1]);
        pair_tag.push_back(open_window(t0, PairLength[w]));
        pair_t0.push_back(t0);
      end

      // Ordinary hits, except on the ports whose step 0 begins with stragglers
      for (int w = 0; w < PairWindows; w++) begin
        for (int s = 0; s < PairLength[w]; s++) begin
          for (int p = 0; p < num_ports; p++) begin
            if (w > 0 && s == 0 && pair_straggler_port(w - 1, p)) continue;
            for (int c = 0; c < PairOrdinary; c++)
              pair_plan(p, pair_t0[w] + s * period + 20 + 3 * c, w, s, c, pair_amp(w, s, c));
          end
        end
        if (w + 1 < PairWindows) pair_boundary(w);
      end
      for (int p = 0; p < num_ports; p++) begin
        foreach (pair_cycle[p][i]) dig[p].push(pair_cycle[p][i], pair_word[p][i]);
      end

      wait_until(pair_t0[1] + 1);
      set_front_end(1, period, hit_latency, release_delay);
      commit();
      check(vif.next_cycle < pair_t0[2] - 1, "LENGTH 1 committed too late for window 2");
      wait_until(pair_t0[5] + 1);
      set_front_end(2, period, hit_latency, release_delay);
      commit();
      check(vif.next_cycle < pair_t0[6] - 1, "LENGTH 2 committed too late for window 6");

      expect_zero = '{"REJ_TIMESTAMP", "REJ_DUPLICATE", "REJ_THRESHOLD", "MASKED", "SHED",
                      "WIN_REFUSED"};
      drain();
      read_counters();
      pair_checks();
    endtask

    function void pair_checks();
      string tokens[$];
      int planned = 0;
      int missed = 0;
      int port_of[int][$];  // acceptance cycle -> port of every hit
      bit [31:0] word_of[int][$];

      foreach (stim_lines[i]) begin
        split(stim_lines[i], tokens);
        if (tokens.size() == 4 && tokens[0] == "HIT") begin
          int cycle = tokens[1].atoi();
          port_of[cycle].push_back(tokens[2].atoi());
          word_of[cycle].push_back(32'(tokens[3].atohex()));
        end
      end

      // Every hit accepted in its planned cycle
      for (int p = 0; p < num_ports; p++) begin
        foreach (pair_cycle[p][i]) begin
          bit found = 0;
          int cycle = pair_cycle[p][i];
          planned++;
          if (port_of.exists(cycle)) begin
            foreach (port_of[cycle][j])
              if (port_of[cycle][j] == p && word_of[cycle][j] == pair_word[p][i]) found = 1;
          end
          if (!found) begin
            missed++;
            if (missed <= 8) tb_error($sformatf(
                "hit %08h of port %0d not accepted in cycle %0d", pair_word[p][i], p, cycle));
          end
        end
      end

      // Stragglers of A accepted after T0(B), before the seal of A's last step, in the cycle of
      // a step 0 hit of B on another port
      for (int a = 0; a + 1 < PairWindows; a++) begin
        int b = a + 1;
        int t0 = pair_t0[b];
        int stragglers = 0;
        int beside = 0;
        foreach (port_of[cycle]) begin
          int straggler = 0;
          bit fresh = 0;
          if (cycle <= t0) continue;
          foreach (word_of[cycle][j]) begin
            int tag = int'(word_of[cycle][j][30:26]);
            int stamp = int'(word_of[cycle][j][17:8]);
            if (tag == pair_tag[a] && stamp == PairLength[a] - 1) begin
              stragglers++;
              straggler++;
              check(cycle < t0 + hit_latency, $sformatf(
                    "straggler of window %0d accepted in T0(B) + %0d, at or after its seal", a,
                    cycle - t0));
            end
          end
          foreach (word_of[cycle][j]) begin
            int tag = int'(word_of[cycle][j][30:26]);
            int stamp = int'(word_of[cycle][j][17:8]);
            if (tag == pair_tag[b] && stamp == 0) fresh = 1;
          end
          if (fresh) beside += straggler;
        end
        $display("PAIR %0d to %0d steps: %0d stragglers after T0(B), from T0(B) + %0d, %0d beside a step 0 hit of B",
                 PairLength[a], PairLength[b], stragglers, PairDelay[a%PairDelays], beside);
        check(stragglers > 0 && beside > 0, $sformatf(
              "windows %0d and %0d: %0d stragglers after T0(B), %0d beside a hit of B", a, b,
              stragglers, beside));
      end

      // Each step gets exactly its own inputs
      for (int g = 0; g < pair_base[PairWindows-1] + PairLength[PairWindows-1]; g++) begin
        int k = step_index(g);
        int expected = pair_inputs.exists(g) ? $countones(pair_inputs[g]) : 0;
        if (k < 0) begin
          tb_error($sformatf("step %0d did not run", g));
          continue;
        end
        check(hooks.step_counts[k][0] == expected && !hooks.step_shed[k], $sformatf(
              "step %0d: %0d input events, shed %0d, expected %0d unshed", g,
              hooks.step_counts[k][0], hooks.step_shed[k], expected));
      end

      $display("PAIR %0d hits planned, %0d not accepted in their cycle", planned, missed);
      check(obs_cnt["ACCEPTED"] == planned && obs_cnt["BINNED"] == planned, $sformatf(
            "ACCEPTED %0d BINNED %0d, expected %0d each", obs_cnt["ACCEPTED"], obs_cnt["BINNED"],
            planned));
      check(obs_cnt["WIN_OPENED"] == PairWindows && obs_rec.size() == PairWindows, $sformatf(
            "WIN_OPENED %0d, %0d records, expected %0d each", obs_cnt["WIN_OPENED"],
            obs_rec.size(), PairWindows));
    endfunction

    // ========================================================================
    // MASK CHANGE BEHIND A FULL INGEST FIFO
    // ========================================================================
    localparam int FullLength = 70;
    localparam int FullLatency = 300;
    localparam int FullFirst = 61;  // first step of the run up to the burst
    localparam int FullStep = 64;  // its update releases channel 5 and masks channel 6
    localparam int FullBurst = 40;  // hits of step 65, one per cycle

    function int full_run_hits();
      return (FullStep - FullFirst) * (ch_per_port - 2) + 3;
    endfunction

    // MASK_ON 4, MASK_OFF 3, RELEASE_STEPS 8 and stuck detection off, with the channels of
    // mask_change_at_hit_seal. Port 0 sends steps 61 to 64 back to back up to the first cycle
    // of step 65 and the burst of step 65 right behind them, so every step is sealed by the
    // next one's first hit. Steps 61 to 63 have a sample on every channel but 5 and 7, so the
    // seal of 64 waits for a full flush while the burst fills the ingest FIFO.
    task test_mask_change_fifo_full();
      int t0;
      int tag;
      int cycle;
      int engaged = 0;
      int run_hits = full_run_hits();
      bit [31:0] mask;
      hit_latency = FullLatency;
      release_delay = release_minimum(FullLatency);
      bring_up(FullLength);
      apb.set(RegMaskCfg, 4 | 3 << 8);
      apb.set(RegReleaseSteps, 8);
      tag = open_window(t0);
      for (int s = 0; s < 4; s++)
        dig[0].push(t0 + s * period + 10, hit_word(tag, MaskReleased, s, 100 + s));

      // Steps 61 to 64 back to back. The other channels get three occupied bits, one below
      // MASK_ON.
      cycle = t0 + (FullStep + 1) * period + 1 - run_hits;
      check(cycle >= t0 + FullFirst * period, "run of steps starts before step 61");
      for (int s = FullFirst; s < FullStep; s++) begin
        for (int c = 0; c < ch_per_port; c++) begin
          int amp = (c == MaskEngaged) ? 120 + s : 20 + (7 * c + s) % 200;
          if (c != MaskReleased && c != MaskNever) dig[0].push(cycle++, hit_word(tag, c, s, amp));
        end
      end
      dig[0].push(cycle++, hit_word(tag, MaskReleased, FullStep, 10));
      dig[0].push(cycle++, hit_word(tag, MaskReleased, FullStep, 11));
      dig[0].push(cycle++, hit_word(tag, MaskEngaged, FullStep, 120 + FullStep));

      // Channel 5 takes twice the hits of channel 6, so hits judged under the old masks change
      // MASKED. The values are small, so no pile-up sum saturates.
      for (int i = 0; i < FullBurst; i++) begin
        int channel = (i % 4 == 1) ? MaskEngaged : (i % 4 == 2) ? MaskNever : MaskReleased;
        if (channel == MaskEngaged) engaged++;
        dig[0].push(cycle++, hit_word(tag, channel, FullStep + 1, 15 + i % 7));
      end
      check_ready_bound = 1;

      wait_until(t0 + FullFirst * period);
      apb.get(RegMaskStatus, mask);
      check(mask[MaskReleased] && !mask[MaskEngaged] && !mask[MaskNever], $sformatf(
            "MASK_STATUS 0x%08h in step %0d, expected only channel %0d", mask, FullFirst,
            MaskReleased));

      // The update of 64 shows from R(64), and channel 6 stays masked after it
      wait_until(t0 + (FullStep + 1) * period + release_delay + 4);
      apb.get(RegMaskStatus, mask);
      check(mask[MaskEngaged] && !mask[MaskNever], $sformatf(
            "MASK_STATUS 0x%08h after R(%0d), expected channel %0d and not %0d", mask, FullStep,
            MaskEngaged, MaskNever));

      drain();
      read_counters();
      full_checks(tag, 4 + run_hits + FullBurst, 2 + engaged);
    endtask

    function void full_checks(int tag, int hits, int masked);
      string tokens[$];
      int burst_first = -1;
      int burst_last = -1;
      int burst_before = 0;
      int held = 0;
      int longest = 0;
      int expect_inputs[int];

      foreach (stim_lines[i]) begin
        split(stim_lines[i], tokens);
        if (tokens.size() == 4 && tokens[0] == "HIT" && tokens[2] == "0") begin
          bit [31:0] word = 32'(tokens[3].atohex());
          if (int'(word[17:8]) == FullStep + 1 && int'(word[30:26]) == tag) begin
            if (burst_first < 0) burst_first = tokens[1].atoi();
            burst_last = tokens[1].atoi();
          end
        end
      end

      // A run of hit_ready low that starts after the sealing hit and ends before the last hit
      // of the burst holds hits of step 65 in the FIFO across the seal update of 64
      foreach (ready_run_port[r]) begin
        int first = ready_run_first[r];
        int last = first + ready_run_cycles[r] - 1;
        if (ready_run_port[r] != 0 || first <= burst_first || last >= burst_last) continue;
        held++;
        if (ready_run_cycles[r] > longest) longest = ready_run_cycles[r];
        if (held == 1) begin
          foreach (stim_lines[i]) begin
            split(stim_lines[i], tokens);
            if (tokens.size() == 4 && tokens[0] == "HIT" && tokens[2] == "0" &&
                tokens[1].atoi() >= burst_first && tokens[1].atoi() < first)
              burst_before++;
          end
        end
      end
      $display("FULL %0d runs of hit_ready[0] low inside the burst, longest %0d cycles, the first after %0d burst hits",
               held, longest, burst_before);
      check(burst_first >= 0 && held > 0, "hit_ready[0] never low inside the burst of step 65");

      // Steps 64 and 65 keep only their unmasked channels
      expect_inputs[FullStep] = 1;
      expect_inputs[FullStep + 1] = 2;
      foreach (expect_inputs[g]) begin
        int k = step_index(g);
        if (k < 0) tb_error($sformatf("step %0d did not run", g));
        else check(hooks.step_counts[k][0] == expect_inputs[g], $sformatf(
            "step %0d has %0d input events, expected %0d", g, hooks.step_counts[k][0],
            expect_inputs[g]));
      end

      check(obs_cnt["ACCEPTED"] == hits && obs_cnt["MASKED"] == masked &&
            obs_cnt["BINNED"] == hits - masked, $sformatf(
            "ACCEPTED %0d MASKED %0d BINNED %0d, expected %0d, %0d and %0d",
            obs_cnt["ACCEPTED"], obs_cnt["MASKED"], obs_cnt["BINNED"], hits, masked,
            hits - masked));
      check(obs_cnt["REJ_THRESHOLD"] == 0 && obs_cnt["REJ_TIMESTAMP"] == 0 &&
            obs_cnt["REJ_DUPLICATE"] == 0, $sformatf(
            "REJ_THRESHOLD %0d REJ_TIMESTAMP %0d REJ_DUPLICATE %0d", obs_cnt["REJ_THRESHOLD"],
            obs_cnt["REJ_TIMESTAMP"], obs_cnt["REJ_DUPLICATE"]));
      check(obs_rec.size() == 1, $sformatf("%0d records, expected 1", obs_rec.size()));
      if (obs_rec.size() == 1) begin
        bit [63:0] rec;
        void'($sscanf(obs_rec[0], "%h", rec));
        check(int'(rec[47:36]) == masked, $sformatf(
              "record shows %0d masked hits, expected %0d", rec[47:36], masked));
      end
    endfunction
