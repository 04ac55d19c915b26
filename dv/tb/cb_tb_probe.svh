    // ========================================================================
    // EOS MEETS A BACKLOG
    // ========================================================================
    localparam int ProbePeriod = 100;
    localparam int ProbeLongDelay = 2000;  // 20 periods, below 22 * P
    localparam int ProbeFirstLength = 4;
    localparam int ProbeLength = 40;
    localparam int ProbeEosStep = 20;  // the long releases of A end in this step of B
    localparam int ProbeEosOffset = 30;
    localparam int ProbeLastLength = 4;
    localparam int ProbeMinBacklog = 2;

    int probe_delay[$];  // RELEASE_DELAY of each window
    int probe_eos[$];  // acting cycle of every eos

    // Nominal release of every GSN, from the windows in order
    function void probe_releases(ref int released[$]);
      released.delete();
      foreach (win_t0[w]) begin
        for (int s = 0; s <= win_last[w]; s++) begin
          int due = win_t0[w] + (s + 1) * win_period[w] + probe_delay[w];
          if (released.size() > 0 && released[$] > due) due = released[$];
          released.push_back(due);
        end
      end
    endfunction

    // Released steps that have not started in the given cycle
    function int probe_backlog(int cycle, ref int released[$]);
      int waiting = 0;
      foreach (released[g]) begin
        int k = step_index(g);
        if (released[g] <= cycle && (k < 0 || hooks.step_start[k] > cycle)) waiting++;
      end
      return waiting;
    endfunction

    function int probe_window(int eos_step = -1, int eos_offset = 0);
      int tag = window(eos_step, 0, eos_offset);
      probe_delay.push_back(release_delay);
      if (eos_step >= 0) probe_eos.push_back(last_t0() + eos_step * period + eos_offset);
      return tag;
    endfunction

    task probe_shadows(int len, int delay);
      wait_window_started();
      set_front_end(len, ProbePeriod, hit_latency, delay);
      commit();
    endtask

    // Window A releases its steps 2000 cycles after their ends, and B, which follows it back to
    // back at the RELEASE_DELAY minimum, has its first steps released together with the last step
    // of A, so both sides of that boundary run in shed mode. The eos of B acts 30 cycles after
    // that release and the eos of C in the first cycle of its step 1, both while released steps
    // wait behind the step in progress. C starts in the cycle B closes and D in the cycle C
    // closes. Recurrence, subtract reset and a readout that counts spikes leave state behind in
    // every layer at each last step.
    task test_eos_meets_backlog();
      int released[$];
      string lines[string];
      int first_gsn = 0;
      int tight = 0;
      int steps = 0;
      bring_up(ProbeFirstLength, ProbePeriod);
      apb.set(RegL2Cfg, layer_cfg('hC0) | 1 << CfgRecurEn);
      apb.set(RegL1Thr, 700);
      apb.set(RegL2Thr, 600);
      set_readout(RuleArgmaxCode, 1);
      apb.set(RegRoThr, 300);
      apb.set(RegReleaseDelay, ProbeLongDelay);
      release_delay = ProbeLongDelay;
      commit();
      shower.noise_permille = 30;
      shower.hot = '{1, num_channels() - 3};
      shower.centre = num_channels() / 2;
      shower.kind = ShowerWide;
      shower.peak = 230;
      void'(probe_window());

      probe_shadows(ProbeLength, release_minimum(hit_latency));
      shower.kind = ShowerLate;
      void'(probe_window(ProbeEosStep, ProbeEosOffset));
      shower.kind = ShowerNarrow;
      void'(probe_window(1, 0));
      probe_shadows(ProbeLastLength, release_minimum(hit_latency));
      shower.kind = ShowerWide;
      void'(probe_window());
      drain();
      if (apb.aborted) return;

      // Both eos met a backlog
      probe_releases(released);
      foreach (probe_eos[i]) begin
        int waiting = probe_backlog(probe_eos[i], released);
        $display("PROBE eos acting in cycle %0d meets %0d released steps waiting", probe_eos[i],
                 waiting);
        check(waiting >= ProbeMinBacklog, $sformatf(
              "eos acting in cycle %0d meets %0d released steps, expected at least %0d",
              probe_eos[i], waiting, ProbeMinBacklog));
      end

      // Records in window order, closed by eos exactly where planned
      check(obs_rec.size() == win_t0.size(), $sformatf("%0d records for %0d windows",
                                                        obs_rec.size(), win_t0.size()));
      foreach (obs_rec[i]) begin
        bit [63:0] rec;
        bit closed = (i == 1 || i == 2);
        void'($sscanf(obs_rec[i], "%h", rec));
        if (i >= win_last.size()) break;
        check(rec[55:48] == 8'(i) && rec[62] == closed && rec[56] && int'(rec[23:16]) ==
              win_last[i], $sformatf(
              "record %0d: window %0d, eos flag %0d, decided %0d, step %0d, expected step %0d",
              i, rec[55:48], rec[62], rec[56], rec[23:16], win_last[i]));
      end

      // Zero state at every last step, and counts that start again in every window
      hooks.assemble(lines);
      foreach (win_last[w]) begin
        string names[3] = '{"L1", "L2", "RO"};
        int last_gsn = first_gsn + win_last[w];
        int k = step_index(last_gsn);
        int next = step_index(last_gsn + 1);
        foreach (names[l]) begin
          string key = $sformatf("MEM %s %0d", names[l], last_gsn);
          string tokens[$];
          bit zero = lines.exists(key);
          if (zero) begin
            split(lines[key], tokens);
            foreach (tokens[t]) if (tokens[t].atohex() != 0) zero = 0;
          end
          check(zero, $sformatf("%s of window %0d not stored as zero in its last step %0d",
                                names[l], w, last_gsn));
        end
        for (int s = 0; s <= win_last[w]; s++) begin
          string key = $sformatf("RO %0d", first_gsn + s);
          string tokens[$];
          if (!lines.exists(key)) continue;
          split(lines[key], tokens);
          foreach (tokens[t]) begin
            check(tokens[t].atohex() <= s + 1, $sformatf(
                  "class %0d counts %0d spikes after step %0d of window %0d", t,
                  tokens[t].atohex(), s, w));
          end
        end
        if (k >= 0 && next >= 0 &&
            hooks.step_start[next] == hooks.step_start[k] + hooks.step_cycles[k])
          tight++;
        steps += win_last[w] + 1;
        first_gsn = last_gsn + 1;
      end
      check(hooks.step_gsn.size() == steps, $sformatf("%0d steps ran, expected %0d",
                                                       hooks.step_gsn.size(), steps));

      // Shedding across the boundary of A and B, and step lengths from the event counts alone
      foreach (hooks.step_gsn[k]) begin
        int counted = 18 + hooks.step_counts[k][0] + hooks.step_counts[k][1] +
            hooks.step_counts[k][2];
        check(hooks.step_cycles[k] == counted, $sformatf(
              "step %0d took %0d cycles for %0d, %0d and %0d events", hooks.step_gsn[k],
              hooks.step_cycles[k], hooks.step_counts[k][0], hooks.step_counts[k][1],
              hooks.step_counts[k][2]));
        if (k > 0) begin
          check(hooks.step_start[k] >= hooks.step_start[k-1] + hooks.step_cycles[k-1], $sformatf(
                "step %0d starts in %0d, before step %0d ends", hooks.step_gsn[k],
                hooks.step_start[k], hooks.step_gsn[k-1]));
        end
        if (hooks.step_gsn[k] == ProbeFirstLength - 1 || hooks.step_gsn[k] == ProbeFirstLength)
        begin
          check(hooks.step_shed[k], $sformatf("step %0d at the boundary of A and B not shed",
                                              hooks.step_gsn[k]));
        end
      end
      $display("PROBE %0d window boundaries with the next step starting in the end cycle", tight);
      check(tight > 0, "no window's first step started in the end cycle of the window before");
      expect_nonzero = '{"BINNED"};
    endtask

    // ========================================================================
    // PORTS IN THE FIRST CYCLES AFTER A RESET
    // ========================================================================
    localparam int ProbeResetChannel = 1;
    localparam int ProbeRecordWait = 160;  // from the last release of window 2 to the reset

    // The window that starts in cycle 128 on the default shadows that reset leaves committed.
    // The eos closes it after step 1.
    function int probe_first_window(output int t0);
      t0 = InitCycles;
      win_t0.push_back(t0);
      win_period.push_back(period);
      win_last.push_back(1);
      next_window = t0 + 2 * period;
      stim_end = next_window + hit_latency;
      timing.eos_in(t0 + period + 5);
      return timing.start_in(t0);
    endfunction

    // One hit of step 0 on every port, valid from now on. The channel table resets to
    // disabled, so every hit ends MASKED.
    function void probe_waiting_hits(int tag);
      for (int p = 0; p < num_ports; p++) begin
        bit [31:0] word = hit_word(tag, p * ch_per_port + ProbeResetChannel, 0, 120 + p);
        dig[p].push(0, word);
        dig[p].presenting = 1;
        vif.hit_valid[p]  = 1'b1;
        vif.hit_data[p]   = word;
      end
    endfunction

    // A reset that finds a hit waiting on every port, which stays valid through the reset and
    // init. The start is queued once the reset has cleared the cycle count.
    task probe_reset(int cycles, output int t0);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      for (int p = 0; p < num_ports; p++) dig[p].flush();
      timing.flush();
      win_t0.delete();
      win_period.delete();
      win_last.delete();
      length = 256;
      period = 96;
      hit_latency = 96;
      release_delay = 384;
      trig_latency = 0;
      probe_waiting_hits(timing.tag);
      wait_cycles(cycles);
      void'(probe_first_window(t0));
      vif.rst_n = 1'b1;
      apb.immediate = 1;
      apb.staging_known = 0;
    endtask

    // The first hit of every port in the log of the running segment
    function void probe_first_accept(string what);
      int first[NumPortsFull];
      string tokens[$];
      for (int p = 0; p < num_ports; p++) first[p] = -1;
      foreach (stim_lines[i]) begin
        split(stim_lines[i], tokens);
        if (tokens[0] == "HIT" && first[tokens[2].atoi()] < 0)
          first[tokens[2].atoi()] = tokens[1].atoi();
      end
      for (int p = 0; p < num_ports; p++) begin
        check(first[p] == InitCycles + 1, $sformatf("%s: first hit of port %0d accepted in %0d",
                                                    what, p, first[p]));
      end
    endfunction

    // TVALID and the trigger stay low until the last step of the new window is released
    task probe_quiet_outputs(int last, string what);
      while (vif.next_cycle < last && !apb.aborted) begin
        @(negedge vif.clk);
        check(!vif.m_axis_tvalid, $sformatf("%s: m_axis_tvalid high in cycle %0d", what,
                                            vif.cycle_now));
        check(!vif.trigger, $sformatf("%s: trigger high in cycle %0d", what, vif.cycle_now));
      end
    endtask

    task probe_open_engine();
      wait_until(8);
      apb.set(RegCtrl, 0);
      check(vif.next_cycle < InitCycles - 1, $sformatf(
            "CTRL written by cycle %0d, too late for a start in cycle %0d", vif.next_cycle,
            InitCycles));
    endtask

    // A second reset of one cycle falls in window 4, while the record of window 2 waits on
    // TREADY and its trigger is pending. After both resets every port must take its
    // waiting hit exactly in cycle 129, and no record or trigger of the run before may appear.
    task test_reset_port_first_cycle();
      int t0;
      int none[$];
      int reset_at;
      probe_waiting_hits(probe_first_window(t0));
      fork
        probe_quiet_outputs(t0 + 2 * period + release_delay, "after power-up");
        probe_open_engine();
      join
      wait_records(1);
      probe_first_accept("after power-up");

      // Showers on every port with a pending record and trigger
      pause_engine();
      wait_paused();
      hit_latency = 200;
      release_delay = release_minimum(hit_latency);
      bring_up(4);
      set_trig_latency(900);
      commit();
      shower.noise_permille = 60;
      showers(6);
      wait_until(win_t0[2] + 4 * period + release_delay);
      sink.hold_until = 1 << 30;
      reset_at = win_t0[2] + 4 * period + release_delay + ProbeRecordWait;
      read_state_before(reset_at, none);
      wait_until(reset_at);
      check(vif.m_axis_tvalid, "no record waits at the reset");
      probe_reset(1, t0);
      sink.hold_until = 0;
      fork
        probe_quiet_outputs(t0 + 2 * period + release_delay, "after the reset");
        probe_open_engine();
      join
      wait_records(1);
      probe_first_accept("after the reset");

      // One shower window compared in full
      pause_engine();
      wait_paused();
      bring_up(4);
      showers(1);
      expect_nonzero = '{"BINNED", "MASKED"};
    endtask
