    // ========================================================================
    // HIT_READY BOUND
    // ========================================================================
    localparam int ReadyHistory = 24;  // passing hits searched for the step gap k

    // GSN of an accepted word that passes the parity, range and timestamp checks, or -1.
    // Windows are taken in start order with the steps the test queued, so no start may be
    // refused and no window may close early.
    function int passing_gsn(int cycle, int port, bit [31:0] word, ref int start[$],
                             ref int tags[$], ref int base[$]);
      int tag = int'(word[30:26]);
      int channel = int'(word[25:18]);
      int stamp = int'(word[17:8]);
      int w = -1;
      if (^word) return -1;
      if (channel >= num_channels() || channel / ch_per_port != port) return -1;
      foreach (start[i]) if (tags[i] == tag && start[i] < cycle && i < win_last.size()) w = i;
      if (w < 0 || stamp > win_last[w]) return -1;
      if (cycle < start[w] + stamp * win_period[w]) return -1;
      return base[w] + stamp;
    endfunction

    // Every run of hit_ready low against T_ready = ChPerPort + 8 + 3 * max(0, k - 2). The step
    // gap k of a run is taken as the largest GSN step between consecutive passing hits among the
    // port's last ReadyHistory before the run, which covers the FIFO and the hit the conditioner
    // took last. Hits older than the port's newest are left out, because ingest rejects them.
    function void check_ready_runs();
      int start[$];
      int tags[$];
      int base[$];
      int hit_gsn[NumPortsFull][$];
      int hit_cycle[NumPortsFull][$];
      int newest[NumPortsFull];
      int longest[NumPortsFull];
      int longest_bound[NumPortsFull];
      int runs[NumPortsFull];
      int over = 0;
      int steps = 0;
      string tokens[$];

      foreach (win_last[w]) begin
        base.push_back(steps);
        steps += win_last[w] + 1;
      end
      for (int p = 0; p < NumPortsFull; p++) begin
        newest[p] = -1;
        longest[p] = 0;
        longest_bound[p] = 0;
        runs[p] = 0;
      end
      foreach (stim_lines[i]) begin
        split(stim_lines[i], tokens);
        if (tokens.size() == 3 && tokens[0] == "WS") begin
          start.push_back(tokens[1].atoi());
          tags.push_back(tokens[2].atoi());
        end else if (tokens.size() == 4 && tokens[0] == "HIT") begin
          int cycle = tokens[1].atoi();
          int port = tokens[2].atoi();
          int gsn = passing_gsn(cycle, port, 32'(tokens[3].atohex()), start, tags, base);
          if (gsn < 0 || gsn < newest[port]) continue;
          newest[port] = gsn;
          hit_gsn[port].push_back(gsn);
          hit_cycle[port].push_back(cycle);
        end
      end
      check(start.size() == win_last.size(), $sformatf(
            "%0d window starts for %0d queued windows", start.size(), win_last.size()));

      foreach (ready_run_port[r]) begin
        int p = ready_run_port[r];
        int first = ready_run_first[r];
        int cycles = ready_run_cycles[r];
        int last_before = -1;
        int low = 0;
        int high = hit_cycle[p].size() - 1;
        int k = 0;
        int bound;

        // Last passing hit accepted before the run
        while (low <= high) begin
          int middle = (low + high) / 2;
          if (hit_cycle[p][middle] < first) begin
            last_before = middle;
            low = middle + 1;
          end else high = middle - 1;
        end
        for (int i = last_before; i > 0 && i > last_before - ReadyHistory; i--) begin
          if (hit_gsn[p][i] - hit_gsn[p][i-1] > k) k = hit_gsn[p][i] - hit_gsn[p][i-1];
        end

        bound = ch_per_port + 8 + 3 * (k > 2 ? k - 2 : 0);
        runs[p]++;
        if (cycles > longest[p]) begin
          longest[p] = cycles;
          longest_bound[p] = bound;
        end
        if (cycles > bound) begin
          over++;
          tb_error($sformatf(
                   "hit_ready[%0d] low for %0d cycles from cycle %0d, above T_ready %0d (k %0d)",
                   p, cycles, first, bound, k));
        end
      end
      for (int p = 0; p < num_ports; p++) begin
        $display("READY port %0d: %0d runs of hit_ready low, longest %0d cycles (T_ready %0d)", p,
                 runs[p], longest[p], longest_bound[p]);
      end
      $display("READY %0d runs above T_ready", over);
    endfunction

    // ========================================================================
    // PORT SKEW
    // ========================================================================
    localparam int SkewPeriod = 72;
    localparam int SkewLatency = 1023;
    localparam int SkewLength = 16;
    localparam int SkewWindows = 5;
    localparam int SkewQuietFirst = 6;  // GSN of the quiet port's first silent step
    localparam int SkewQuietSteps = 48;
    localparam int SkewMargin = 100;  // latest arrival before the timer seal of a late port
    localparam int SkewGapStep = 1;  // port 0's full step before its gap, in every window
    localparam int SkewMaxGap = 5;
    localparam int SkewSmallLength = 5;  // shortest LENGTH of port_skew_random at small size

    int skew_prompt_high[NumPortsFull];  // arrival delay after the hit's own cycle, per port
    int skew_late_percent[NumPortsFull];  // share of hits with a late delay
    int skew_late_low[NumPortsFull];
    int skew_late_high[NumPortsFull];
    int skew_quiet_port = -1;
    int skew_quiet_first;
    int skew_quiet_last;
    bit skew_full[int];  // GSNs in which port 0 first hits every channel
    bit skew_skip[int];  // GSNs in which port 0 sends none of its hits

    // Each hit gets its own cycle in the step and a delay drawn for its port. A port's words
    // keep their order, so a word never leaves before the one queued ahead of it.
    function void skew_queue(ref hit_t hits[$], input int tag, int gsn, int start);
      for (int p = 0; p < num_ports; p++) begin
        bit [31:0] words[$];
        int arrival[$];
        bit burst = $urandom_range(3) == 0 && skew_late_percent[p] < 100;
        if (p == skew_quiet_port && gsn >= skew_quiet_first && gsn <= skew_quiet_last) continue;
        foreach (hits[i]) begin
          if (hits[i].port == p) begin
            bit [31:0] word = hit_word(tag, hits[i].channel, hits[i].ts, hits[i].amp);
            if (hits[i].bad_parity) word[31] = ~word[31];
            words.push_back(word);
          end
        end
        foreach (words[i]) begin
          int delay = int'($urandom_range(skew_prompt_high[p]));
          int offset = burst ? int'($urandom_range(4)) : int'($urandom_range(period - 1));
          if (int'($urandom_range(99)) < skew_late_percent[p]) begin
            delay = skew_late_low[p] + int'($urandom_range(skew_late_high[p] - skew_late_low[p]));
          end
          arrival.push_back(start + offset + delay);
        end
        arrival.sort();
        if (p == 0 && skew_skip.exists(gsn)) continue;
        foreach (words[i]) dig[p].push(arrival[i], words[i]);
      end
    endfunction

    // One window of showers and noise through skew_queue, with an optional dense step
    function int skew_window(int first_gsn, int dense_at = -1);
      shower_e kinds[4] = '{ShowerNarrow, ShowerWide, ShowerDouble, ShowerLate};
      int t0;
      int tag = open_window(t0);
      shower.kind = kinds[$urandom_range(3)];
      shower.centre = int'($urandom_range(num_channels() - 1));
      shower.peak = 80 + int'($urandom_range(170));
      for (int s = 0; s < length; s++) begin
        hit_t hits[$];
        if (s == dense_at) begin
          for (int ch = 0; ch < num_channels(); ch++) begin
            cb_shower_gen::add_hit(hits, s, ch, 150 + int'($urandom_range(100)));
          end
        end else begin
          shower.step_hits(s, length, hits);
        end
        if (skew_full.exists(first_gsn + s)) begin
          port_rounds(0, tag, s, first_gsn + s, t0 + s * period + 1);
        end
        skew_queue(hits, tag, first_gsn + s, t0 + s * period);
      end
      return first_gsn + length;
    endfunction

    // Port 0 hits every channel of full_gsn, skips the steps after it and hits every channel
    // again from the second cycle of full_gsn + gap. That hit seals the full step and the empty
    // ones at once, so the rest of the burst fills the FIFO.
    function void skew_gap(int full_gsn, int gap);
      skew_full[full_gsn] = 1;
      for (int g = full_gsn + 1; g < full_gsn + gap; g++) skew_skip[g] = 1;
      skew_full[full_gsn + gap] = 1;
    endfunction

    // HIT_LATENCY 1023 and P = 72. The last port has no hit from GSN 6 to 53, across three
    // window boundaries, so the timer seals those steps on it about 14 steps after the other
    // ports have sealed them with their own hits. The busy ports send their hits within the
    // step, spread or as a burst that leans on hit_ready.
    task test_port_skew_quiet();
      int gsn = 0;
      short_period_bring_up(SkewLength, SkewPeriod, SkewLatency, release_minimum(SkewLatency));
      set_readout(RuleFirstCode, 0);
      commit();
      shower.noise_permille = 30;
      skew_quiet_port = num_ports - 1;
      skew_quiet_first = SkewQuietFirst;
      skew_quiet_last = SkewQuietFirst + SkewQuietSteps - 1;
      for (int p = 0; p < num_ports; p++) begin
        skew_prompt_high[p] = 2;
        skew_late_percent[p] = 0;
      end
      for (int w = 0; w < SkewWindows; w++) skew_gap(w * length + SkewGapStep, 2 + w % 4);
      for (int w = 0; w < SkewWindows; w++) gsn = skew_window(gsn);
      check_ready_bound = 1;
      ready_fall_port = 0;
      expect_nonzero = '{"BINNED", "TRIGGERS"};
    endtask

    // Random front end with HIT_LATENCY of 300 to 1023. Port 0 sends every hit within two
    // cycles of its own cycle and the last port 100 to 164 cycles before the timer seal. Port 1
    // spreads its hits over the allowance, and port 2 sends most within 24 cycles and a fifth
    // late.
    task test_port_skew_random();
      int gsn = 0;
      int windows = 6 + int'($urandom_range(4));
      int minimum;
      int gap;
      int window_length;
      int rule = int'($urandom_range(3));
      bit spike_mode = $urandom_range(1);
      hit_latency = 300 + int'($urandom_range(SkewLatency - 300));
      minimum = release_minimum(hit_latency);
      period = SkewPeriod + int'($urandom_range(48));
      while (minimum > 22 * period) period++;
      release_delay = minimum + int'($urandom_range(64));
      if (release_delay > 22 * period) release_delay = 22 * period;

      // At the small size a burst behind one empty step fills the FIFO for only two cycles, so
      // LENGTH 4 is raised to 5 there to leave room for two empty steps. The draw stays where
      // it was, so every other seed keeps its stimulus.
      window_length = 4 + int'($urandom_range(12));
      if (ch_per_port < ChPerPortFull && window_length < SkewSmallLength) begin
        window_length = SkewSmallLength;
      end
      short_period_bring_up(window_length, period, hit_latency, release_delay);
      apb.set(RegL1Thr, 500 + int'($urandom_range(1000)));
      apb.set(RegL2Thr, 500 + int'($urandom_range(1000)));
      set_readout(rule, spike_mode, spike_mode ? 1 + int'($urandom_range(3)) :
                  'h0800 + int'($urandom_range('h1000)));
      // A trigger can only be on time with a latency beyond the release of its step
      trig_latency = release_delay + 96;
      if (trig_latency < 1023) trig_latency += int'($urandom_range(1023 - trig_latency));
      set_trig_latency($urandom_range(1) || trig_latency > 1023 ? 0 : trig_latency);
      commit();

      shower.noise_permille = 10 + int'($urandom_range(30));
      shower.malformed_permille = 20 + int'($urandom_range(60));
      repeat ($urandom_range(2)) shower.hot.push_back(int'($urandom_range(num_channels() - 1)));
      for (int p = 0; p < num_ports; p++) begin
        skew_prompt_high[p] = 2;
        skew_late_percent[p] = 0;
        skew_late_low[p] = hit_latency - SkewMargin - 64;
        skew_late_high[p] = hit_latency - SkewMargin;
        if (p == num_ports - 1) skew_late_percent[p] = 100;
        else if (p % 2 == 1) begin
          skew_late_percent[p] = 100;
          skew_late_low[p] = 0;
        end else if (p > 0) begin
          skew_prompt_high[p] = 24;
          skew_late_percent[p] = 20;
        end
      end
      $display("SKEW length %0d period %0d hit_latency %0d release_delay %0d", length, period,
               hit_latency, release_delay);
      $display("SKEW trig_latency %0d rule %0d%s", trig_latency, rule,
               spike_mode ? " spike mode" : "");
      // The full step of port 0 must still be sealed by its burst, not by the timer
      gap = (hit_latency - 2) / period + 1;
      if (gap > SkewMaxGap) gap = SkewMaxGap;
      if (gap > length - 1 - SkewGapStep) gap = length - 1 - SkewGapStep;
      for (int w = 0; w < windows && gap >= 2; w++) skew_gap(w * length + SkewGapStep, gap);
      for (int w = 0; w < windows; w++) begin
        gsn = skew_window(gsn, $urandom_range(3) == 0 ? int'($urandom_range(length - 1)) : -1);
      end
      check_ready_bound = 1;
      ready_fall_port = 0;
      expect_nonzero = '{"BINNED"};
    endtask

    // ========================================================================
    // POOL READ
    // ========================================================================
    typedef enum int {
      PoolDense,  // every input
      PoolOnePerLane,  // exactly one event in every lane
      PoolOneLane,  // one event in one lane, the others empty
      PoolEmpty,  // no event
      PoolTies,  // one equal value in every lane, so the merge goes by lane
      PoolFew,  // up to six events in some lanes
      PoolCounts  // the per-lane counts of pool_count
    } pool_step_e;

    pool_step_e pool_plan[$];  // kind of every GSN the test queued
    int pool_count[NumPortsFull][$];  // events per lane of every PoolCounts step
    int pool_lane_events[NumPortsFull][$];  // events of every GSN per lane, as sent

    function int lane_size();
      return num_channels() / num_ports;
    endfunction

    // Events on count distinct inputs of one lane, with values from low to high
    function void lane_events(ref hit_t hits[$], input int step, int lane, int count, int low,
                              int high);
      int order[$];
      for (int i = 0; i < lane_size(); i++) order.push_back(i);
      order.shuffle();
      for (int i = 0; i < count && i < order.size(); i++) begin
        int value = low + int'($urandom_range(high - low));
        cb_shower_gen::add_hit(hits, step, lane * lane_size() + order[i], 8 + value);
      end
    endfunction

    // Hits of one planned step. The channel table takes 8 off as pedestal and keeps values
    // above 6, and the identity map puts channel i on input i, so every hit is one event.
    function void pool_step_hits(pool_step_e kind, int gsn, int step, ref hit_t hits[$]);
      int lane = int'($urandom_range(num_ports - 1));
      int value = 10 + int'($urandom_range(200));
      case (kind)
        PoolDense: begin
          for (int ch = 0; ch < num_channels(); ch++) begin
            cb_shower_gen::add_hit(hits, step, ch, 150 + int'($urandom_range(100)));
          end
        end
        PoolOnePerLane: begin
          for (int l = 0; l < num_ports; l++) lane_events(hits, step, l, 1, 10, 210);
        end
        PoolOneLane: lane_events(hits, step, lane, 1, 10, 210);
        PoolTies: begin
          for (int l = 0; l < num_ports; l++) lane_events(hits, step, l, 1, value, value);
        end
        PoolFew: begin
          for (int l = 0; l < num_ports; l++) begin
            if ($urandom_range(2) != 0) begin
              lane_events(hits, step, l, 1 + int'($urandom_range(5)), 10, 210);
            end
          end
        end
        PoolCounts: begin
          for (int l = 0; l < num_ports; l++) begin
            lane_events(hits, step, l, pool_count[l][gsn], 10, 90);
          end
        end
        default: ;
      endcase
    endfunction


    // One window whose steps follow the plan from GSN first_gsn on
    function void pool_window(int first_gsn);
      int t0;
      int tag = open_window(t0);
      for (int s = 0; s < length; s++) begin
        hit_t hits[$];
        pool_step_hits(pool_plan[first_gsn+s], first_gsn + s, s, hits);
        for (int l = 0; l < num_ports; l++) begin
          int events = 0;
          foreach (hits[i]) if (hits[i].channel / lane_size() == l) events++;
          pool_lane_events[l].push_back(events);
        end
        queue_hits(hits, tag, t0 + s * period);
      end
    endfunction

    localparam int PoolLatency = 96;
    localparam int PoolDelay = 384;

    // Without decay in the spike layers each step stands alone, so the steps after a dense
    // step are short. Masks and stuck detection are off, so every hit becomes an event.
    task pool_settings();
      apb.set(RegL1Cfg, layer_cfg('h00));
      apb.set(RegL2Cfg, layer_cfg('h00));
      set_readout(RuleFirstCode, 0, 'h0200);
      apb.set(RegMaskCfg, 0);
      commit();
    endtask

    // Shed caps only at P = 72
    task pool_bring_up(int len, int step_period);
      short_period_bring_up(len, step_period, PoolLatency, PoolDelay,
                            .caps(step_period == SkewPeriod));
      pool_settings();
    endtask

    // Windows alternate between the minimum RELEASE_DELAY and six periods more, so the first
    // six steps of every window at the minimum are released with the last step of the window
    // before. They start in the cycle the step before them ends, with their descriptors already
    // queued. Windows are queued one at a time, so each one takes its own committed delay.
    localparam int PoolEarlySteps = 6;

    task pool_windows();
      int low_delay = release_minimum(hit_latency);
      for (int w = 0; w < pool_plan.size() / length; w++) begin
        if (w > 0) wait_window_started();
        set_front_end(length, period, hit_latency,
                      w % 2 == 0 ? low_delay + PoolEarlySteps * period : low_delay);
        commit();
        pool_window(w * length);
      end
    endtask

    // At full size a dense step in the middle of every window at the minimum delay also fills
    // the backlog. The seven steps behind it and the later releases of the next window let the
    // backlog drain, so no step is shed.
    localparam int PoolB2bLength = 15;
    localparam int PoolB2bWindows = 10;

    task test_pool_read_back_to_back();
      pool_step_e kinds[5] = '{PoolOnePerLane, PoolEmpty, PoolOneLane, PoolTies, PoolFew};
      pool_bring_up(PoolB2bLength, SkewPeriod);
      for (int w = 0; w < PoolB2bWindows; w++) begin
        pool_step_e kind = w % 2 == 1 ? kinds[(w / 2) % 5] : kinds[$urandom_range(4)];
        for (int s = 0; s < length; s++) begin
          pool_plan.push_back(w % 2 == 1 && s == length / 2 ? PoolDense : kind);
        end
      end
      pool_windows();
      check_ready_bound = 1;
      expect_nonzero = '{"BINNED", "TRIGGERS"};
    endtask

    // Every lane passes at least three times its 1024 pool entries, with counts that differ
    // from step to step and lane to lane. A dense step every 12 steps and the early releases
    // backlog the sequencer across the pool ends. Argmax decides every window, so every window
    // triggers.
    localparam int PoolWrapPeriod = 200;
    localparam int PoolWrapLength = 16;

    task test_pool_read_wrap();
      int least = 0;
      int totals[NumPortsFull];
      pool_bring_up(PoolWrapLength, num_channels() < 64 ? SkewPeriod : PoolWrapPeriod);
      set_readout(RuleArgmaxCode, 0);
      commit();
      for (int l = 0; l < num_ports; l++) totals[l] = 0;
      // Counts differ from step to step and lane to lane, so the lanes pass their pool ends at
      // different steps
      while (least < 3 * PoolDepth || pool_plan.size() % length != 0) begin
        int g = pool_plan.size();
        pool_plan.push_back(g % 12 == 11 ? PoolDense : PoolCounts);
        least = 1 << 30;
        for (int l = 0; l < num_ports; l++) begin
          pool_count[l].push_back(lane_size() / 8 + int'($urandom_range(lane_size() * 3 / 8)));
          totals[l] += pool_plan[g] == PoolDense ? lane_size() : pool_count[l][g];
          if (totals[l] < least) least = totals[l];
        end
      end
      pool_windows();
      check_ready_bound = 1;
      expect_nonzero = '{"BINNED", "TRIGGERS"};
    endtask

    // Steps of each kind that started in the cycle the step before them ended
    function void check_back_to_back(int least);
      int joined[int];
      int planned[int];
      foreach (pool_plan[g]) planned[int'(pool_plan[g])] = 1;
      foreach (planned[kind]) joined[kind] = 0;
      for (int i = 1; i < hooks.step_gsn.size(); i++) begin
        int gsn = hooks.step_gsn[i];
        if (hooks.step_gsn[i-1] != gsn - 1 || gsn >= pool_plan.size()) continue;
        if (hooks.step_start[i] == hooks.step_start[i-1] + hooks.step_cycles[i-1])
          joined[int'(pool_plan[gsn])]++;
      end
      foreach (joined[kind]) begin
        pool_step_e named = pool_step_e'(kind);
        $display("POOL %0d steps of kind %s back to back", joined[kind], named.name());
        check(kind == int'(PoolDense) || joined[kind] >= least, $sformatf(
              "%0d steps of kind %s ran back to back, fewer than %0d", joined[kind], named.name(),
              least));
      end
      check(obs_cnt["SHED_STEPS"] == 0 && obs_cnt["POOL_STALL"] == 0, $sformatf(
            "SHED_STEPS %0d POOL_STALL %0d", obs_cnt["SHED_STEPS"], obs_cnt["POOL_STALL"]));
    endfunction

    // Events through each lane, and the steps that would cross the pool end of a ring filled
    // from entry 0 after reset. The crossings are printed only, because the specification does
    // not place a step's events in the pool.
    function void check_pool_wrap(ref string obs_lines[string]);
      for (int l = 0; l < num_ports; l++) begin
        int total = 0;
        int crossings = 0;
        int joined = 0;
        foreach (pool_lane_events[l][g]) begin
          int earlier = total;
          total += pool_lane_events[l][g];
          if (earlier / PoolDepth != (total - 1) / PoolDepth && pool_lane_events[l][g] > 1) begin
            int i = step_index(g);
            crossings++;
            if (i > 0 && hooks.step_start[i] == hooks.step_start[i-1] + hooks.step_cycles[i-1])
              joined++;
          end
        end
        $display("POOL lane %0d: %0d events, %0d steps across a pool end, %0d back to back", l,
                 total, crossings, joined);
        check(total >= 3 * PoolDepth, $sformatf(
              "lane %0d took %0d events, fewer than three pools", l, total));
      end
      check(obs_cnt["POOL_STALL"] == 0, $sformatf("POOL_STALL %0d", obs_cnt["POOL_STALL"]));
    endfunction
