    // ========================================================================
    // DESIGN REVIEW CASES
    // ========================================================================
    task run_review_test();
      case (test_name)
        "shed_spikes_without_input": test_shed_spikes_without_input();
        "arrival_jitter_shed_twins": test_arrival_jitter_shed_twins();
        "mask_change_at_hit_seal": test_mask_change_at_hit_seal();
        "start_refused_without_set": test_start_refused_without_set();
        "shed_cut_equal_values": test_shed_cut_equal_values();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask

    // ========================================================================
    // SHED STEPS WITH NO INPUT
    // ========================================================================
    localparam int ShedInputsReset = 40;
    localparam int ShedSpikes1Reset = 16;
    localparam int ShedSpikes2Reset = 8;
    localparam int BurstDenseSteps = 3;
    localparam int BurstLength = 80;

    function int shed_cost();
      return 18 + ShedInputsReset + ShedSpikes1Reset + ShedSpikes2Reset;
    endfunction

    // Full-scale weights saturate every membrane in three dense steps, and then the inputs stop.
    // With decay 0xFF and subtract reset both hidden layers keep firing for tens of steps, so
    // only the spike caps can hold a shed step below P.
    task test_shed_spikes_without_input();
      int t0;
      int tag;
      weight_set = WeightStrong;
      bring_up(BurstLength);
      apb.set(RegL1Cfg, layer_cfg('hFF));
      apb.set(RegL2Cfg, layer_cfg('hFF));
      commit();
      tag = open_window(t0);
      for (int s = 0; s < BurstDenseSteps; s++) begin
        hit_t hits[$];
        for (int ch = 0; ch < num_channels(); ch++) cb_shower_gen::add_hit(hits, s, ch, 230);
        queue_hits(hits, tag, t0 + s * period);
      end
      check_ready_bound = 1;
      drain();
      read_counters();
      shed_backlog_checks(t0);
    endtask

    // The lag of a step is S - R with R = T_end + RELEASE_DELAY of the single window
    function void shed_backlog_checks(int t0);
      int lag_before = 0;
      bit shed_before = 0;
      int capped = 0;
      int shed_steps = 0;
      int peak = 0;
      int lag = 0;
      for (int g = 0; g < length; g++) begin
        int k = step_index(g);
        if (k < 0) begin
          tb_error($sformatf("step %0d did not run", g));
          return;
        end
        lag = hooks.step_start[k] - (t0 + (g + 1) * period + release_delay);
        if (lag > peak) peak = lag;
        if (shed_before) begin
          check(lag < lag_before, $sformatf(
                "step %0d starts %0d cycles after its release, %0d for the shed step before",
                g, lag, lag_before));
        end
        if (hooks.step_shed[k]) begin
          shed_steps++;
          check(hooks.step_cycles[k] <= shed_cost() && hooks.step_cycles[k] < period, $sformatf(
                "shed step %0d takes %0d cycles, cost %0d, P %0d", g, hooks.step_cycles[k],
                shed_cost(), period));
          if (hooks.step_counts[k][0] == 0 && hooks.step_counts[k][1] == ShedSpikes1Reset)
            capped++;
        end
        shed_before = hooks.step_shed[k];
        lag_before = lag;
      end
      $display("BACKLOG largest lag %0d cycles, %0d shed steps, %0d with no input and %0d layer 1 spikes, last step lag %0d",
               peak, shed_steps, capped, ShedSpikes1Reset, lag);
      check(capped > 0, "no shed step without input events capped the layer 1 spikes");
      check(lag == 0, $sformatf("last step starts %0d cycles after its release", lag));
      check(obs_cnt["SHED_STEPS"] == shed_steps, $sformatf(
            "SHED_STEPS %0d, %0d shed steps reported", obs_cnt["SHED_STEPS"], shed_steps));
      check(obs_cnt["SPIKES_DROPPED"] > 0, "SPIKES_DROPPED stayed at zero");
      check(obs_cnt["RELEASE_MISS"] == 0 && obs_cnt["POOL_STALL"] == 0, $sformatf(
            "RELEASE_MISS %0d POOL_STALL %0d", obs_cnt["RELEASE_MISS"], obs_cnt["POOL_STALL"]));
    endfunction

    // ========================================================================
    // SHEDDING AGAINST ARRIVAL TIME
    // ========================================================================
    localparam int TwinLatency = 300;
    localparam int TwinWindows = 3;
    localparam int TwinLength = 16;
    localparam int TwinEarly = 8;  // latest arrival after the step end
    localparam int TwinLate = 150;

    int twin_start;
    longint unsigned twin_counters[string];

    // The same hits run twice, the first time early in their steps and after a reset late
    // inside HIT_LATENCY. The shed_cut_equal_nibble traffic keeps the backlog around eight
    // steps, so shed decisions fall at the boundary. Both runs start their windows in the same
    // cycle after reset, so every step, membrane, record, trigger and counter must be equal.
    task test_arrival_jitter_shed_twins();
      hit_latency = TwinLatency;
      release_delay = release_minimum(TwinLatency);
      for (int run = 0; run < 2 && !apb.aborted; run++) begin
        if (run == 1) begin
          do_reset(8);
          stim_end = 0;
        end
        bring_up(TwinLength);
        if (run == 0) twin_start = vif.next_cycle + 100;
        check(vif.next_cycle + 4 < twin_start, $sformatf(
              "bring-up of run %0d ends in cycle %0d, after the first start", run,
              vif.next_cycle));
        next_window = twin_start;
        jitter = (run == 0) ? TwinEarly : TwinLate;
        for (int w = 0; w < TwinWindows; w++) twin_window(w == 0);
        drain();
        read_counters();
        if (run == 0) twin_counters = obs_cnt;
      end
      if (!apb.aborted) twin_compare();
    endtask

    function void twin_window(bit dense_first);
      int t0;
      int tag = open_window(t0);
      for (int s = 0; s < length; s++) begin
        hit_t hits[$];
        cut_step_hits(s, dense_first && s < 3, hits);
        twin_queue(hits, tag, t0 + s * period);
      end
    endfunction

    // No hit in the start cycle, where it could not see its own window
    function void twin_queue(ref hit_t hits[$], input int tag, int start);
      for (int p = 0; p < num_ports; p++) begin
        int offsets[$];
        int count = 0;
        foreach (hits[i]) begin
          if (hits[i].port == p) offsets.push_back(1 + $urandom_range(period - 2 + jitter));
        end
        offsets.sort();
        foreach (hits[i]) begin
          if (hits[i].port == p) begin
            dig[p].push(start + offsets[count],
                        hit_word(tag, hits[i].channel, hits[i].ts, hits[i].amp));
            count++;
          end
        end
      end
    endfunction

    function void twin_compare();
      string early[string];
      string late[string];
      int compared = 0;
      int differ = 0;
      int shed_steps = 0;
      check(segments.size() == 1, $sformatf("%0d segments before the late run", segments.size()));
      if (segments.size() != 1) return;
      segments[0].hooks.assemble(early);
      hooks.assemble(late);
      foreach (early[key]) begin
        compared++;
        if (!late.exists(key) || late[key] != early[key]) begin
          differ++;
          if (differ <= 10) begin
            tb_error($sformatf("%s early '%s', late '%s'", key, early[key],
                               late.exists(key) ? late[key] : "missing"));
          end
        end
      end
      foreach (late[key]) begin
        if (!early.exists(key)) begin
          differ++;
          if (differ <= 10) tb_error($sformatf("%s only in the late run", key));
        end
      end
      foreach (hooks.step_shed[i]) shed_steps += hooks.step_shed[i];
      check(segments[0].rec.size() == obs_rec.size(), $sformatf(
            "%0d records early, %0d late", segments[0].rec.size(), obs_rec.size()));
      foreach (obs_rec[i]) begin
        if (i < segments[0].rec.size())
          check(segments[0].rec[i] == obs_rec[i], $sformatf(
                "record %0d early %s, late %s", i, segments[0].rec[i], obs_rec[i]));
      end
      check(segments[0].trig.size() == obs_trig.size(), $sformatf(
            "%0d triggers early, %0d late", segments[0].trig.size(), obs_trig.size()));
      foreach (obs_trig[i]) begin
        if (i < segments[0].trig.size())
          check(segments[0].trig[i] == obs_trig[i], $sformatf(
                "trigger %0d early in cycle %0d, late in %0d", i, segments[0].trig[i],
                obs_trig[i]));
      end
      foreach (twin_counters[name]) begin
        check(obs_cnt.exists(name) && obs_cnt[name] == twin_counters[name], $sformatf(
              "counter %s %0d early, %0d late", name, twin_counters[name], obs_cnt[name]));
      end
      $display("TWINS %0d step, membrane, spike and readout lines compared, %0d differ, %0d records, %0d triggers, %0d shed steps",
               compared, differ, obs_rec.size(), obs_trig.size(), shed_steps);
      check(compared > 0 && obs_rec.size() == TwinWindows, "nothing to compare");
      check(shed_steps > 0, "no step ran in shed mode");
      check(obs_cnt["REJ_TIMESTAMP"] == 0, $sformatf(
            "REJ_TIMESTAMP %0d, a hit left its allowance", obs_cnt["REJ_TIMESTAMP"]));
    endfunction

    // ========================================================================
    // MASK CHANGE AT A HIT SEAL
    // ========================================================================
    localparam int MaskReleased = 5;  // hot in steps 0 to 3, released by the update of step 64
    localparam int MaskEngaged = 6;  // hot in steps 61 to 64, masked by the same update
    localparam int MaskNever = 7;
    localparam int MaskLength = 70;
    localparam int MaskLatency = 200;
    localparam int MaskBurst = 24;  // hits of step 65, back to back

    // MASK_ON 4 and MASK_OFF 3 with stuck detection off. The update of step 64 drops step 0
    // from the history of channel 5 and adds step 64 to channel 6. Port 0 is quiet between
    // its hot steps, and HIT_LATENCY 200 leaves every seal from step 59 on to its hits, so the
    // first hit of step 65 seals step 64. Every other channel of the port has a sample in step
    // 64, so the burst behind the sealing hit meets the long flush of that step. Every hit of
    // the burst must see the masks of the update (channel 5 binned, channel 6 masked), the
    // sealing hit included.
    task test_mask_change_at_hit_seal();
      int t0;
      int tag;
      int engaged_hits = 0;
      int others = ch_per_port - 3;
      bit [31:0] mask;
      hit_latency = MaskLatency;
      release_delay = release_minimum(MaskLatency);
      bring_up(MaskLength);
      apb.set(RegMaskCfg, 4 | 3 << 8);
      apb.set(RegReleaseSteps, 8);
      tag = open_window(t0);
      for (int s = 0; s < 4; s++) begin
        dig[0].push(t0 + s * period + 10, hit_word(tag, MaskReleased, s, 100 + s));
      end
      for (int s = 61; s < 65; s++) begin
        dig[0].push(t0 + s * period + 10, hit_word(tag, MaskEngaged, s, 120 + s));
      end

      // Below the threshold, so they end MASKED and leave the history as it is
      dig[0].push(t0 + 64 * period + 20, hit_word(tag, MaskReleased, 64, 10));
      dig[0].push(t0 + 64 * period + 22, hit_word(tag, MaskReleased, 64, 11));
      for (int ch = 0; ch < ch_per_port; ch++) begin
        if (ch < MaskReleased || ch > MaskNever)
          dig[0].push(t0 + 64 * period + 24, hit_word(tag, ch, 64, 100));
      end

      for (int i = 0; i < MaskBurst; i++) begin
        int channel = (i % 3 == 0) ? MaskReleased : (i % 3 == 1) ? MaskEngaged : MaskNever;
        if (channel == MaskEngaged) engaged_hits++;
        dig[0].push(t0 + 65 * period + 1 + i, hit_word(tag, channel, 65, 40 + i));
      end
      check_ready_bound = 1;

      wait_until(t0 + 64 * period + 60);
      apb.get(RegMaskStatus, mask);
      check(mask[MaskReleased] && !mask[MaskEngaged] && !mask[MaskNever], $sformatf(
            "MASK_STATUS 0x%08h in step 64, expected only channel %0d", mask, MaskReleased));
      wait_until(t0 + 66 * period + 50);
      apb.get(RegMaskStatus, mask);
      check(!mask[MaskReleased] && mask[MaskEngaged] && !mask[MaskNever], $sformatf(
            "MASK_STATUS 0x%08h in step 66, expected only channel %0d", mask, MaskEngaged));

      drain();
      read_counters();
      check(obs_cnt["ACCEPTED"] == 10 + others + MaskBurst, $sformatf(
            "ACCEPTED %0d, expected %0d", obs_cnt["ACCEPTED"], 10 + others + MaskBurst));
      check(obs_cnt["MASKED"] == 2 + engaged_hits, $sformatf(
            "MASKED %0d, expected %0d", obs_cnt["MASKED"], 2 + engaged_hits));
      check(obs_cnt["BINNED"] == 8 + others + MaskBurst - engaged_hits, $sformatf(
            "BINNED %0d, expected %0d", obs_cnt["BINNED"], 8 + others + MaskBurst - engaged_hits));
      check(obs_cnt["REJ_THRESHOLD"] == 0 && obs_cnt["REJ_TIMESTAMP"] == 0, $sformatf(
            "REJ_THRESHOLD %0d REJ_TIMESTAMP %0d", obs_cnt["REJ_THRESHOLD"],
            obs_cnt["REJ_TIMESTAMP"]));
    endtask

    // ========================================================================
    // START WITH NO PARAMETER SET
    // ========================================================================
    // After reset the commit is pending and the queue is empty. The shadow writes withdraw that
    // commit, so the first start has no set to run on and must be refused.
    task test_start_refused_without_set();
      bit [31:0] status;
      wait_init();
      if (apb.aborted) return;
      load_channels();
      load_weights();
      set_front_end(4, 96, hit_latency, release_delay);
      run_engine();
      apb.get(RegStatus, status);
      check(!status[StatCommitPending] && status[18:16] == 0, $sformatf(
            "STATUS 0x%08h before the first start, expected no commit pending and PQ_USED 0",
            status));

      shower.kind = ShowerNarrow;
      shower.centre = 60;
      next_window = vif.next_cycle + 32;
      void'(window());
      wait_until(last_t0() + 4);
      apb.get(RegStatus, status);
      check(!status[StatWindowOpen] && status[18:16] == 0, $sformatf(
            "STATUS 0x%08h after the start, expected no window and PQ_USED 0", status));
      apb.read_expect(RegIrqStatus, 1 << IrqWinRefused, 1 << IrqWinRefused,
                      .what("after the start with no set"));

      commit();
      shower.centre = 140;
      void'(window());
      drain();
      read_counters();
      check(obs_cnt["WIN_REFUSED"] == 1 && obs_cnt["WIN_OPENED"] == 1, $sformatf(
            "WIN_REFUSED %0d WIN_OPENED %0d, expected 1 each", obs_cnt["WIN_REFUSED"],
            obs_cnt["WIN_OPENED"]));
      check(obs_rec.size() == 1, $sformatf("%0d records, expected 1", obs_rec.size()));
    endtask

    // ========================================================================
    // SHED CUT AMONG EQUAL VALUES
    // ========================================================================
    localparam int TieValue = 70;  // one input of this value fires its neuron alone
    localparam int TieLane0 = 44;  // neuron 22
    localparam int TieLane0Next = 46;  // neuron 23
    localparam int TieLane1 = 84;  // neurons 42 and 43
    localparam int TieLane1Next = 86;

    // 39 inputs of the shed steps rank above the cut, so the 40th event is one of a tie at
    // value 70. Even GSNs tie input 44 of lane 0 with inputs 84 and 86 of lane 1, odd GSNs tie
    // inputs 44 and 46 of lane 0 and put input 84 one below. Input 44 must be kept in both.
    function void tie_step_hits(int step, int gsn, bit dense, ref hit_t hits[$]);
      if (dense) begin
        for (int ch = 0; ch < num_channels(); ch++) cb_shower_gen::add_hit(hits, step, ch, 230);
        return;
      end
      for (int ch = 0; ch < 16; ch++) cb_shower_gen::add_hit(hits, step, ch, 8 + 100);
      for (int ch = 200; ch < 223; ch++) cb_shower_gen::add_hit(hits, step, ch, 8 + 192);
      cb_shower_gen::add_hit(hits, step, TieLane0, 8 + TieValue);
      if (gsn % 2 == 0) begin
        cb_shower_gen::add_hit(hits, step, TieLane1, 8 + TieValue);
        cb_shower_gen::add_hit(hits, step, TieLane1Next, 8 + TieValue);
      end else begin
        cb_shower_gen::add_hit(hits, step, TieLane0Next, 8 + TieValue);
        cb_shower_gen::add_hit(hits, step, TieLane1, 8 + TieValue - 1);
      end
    endfunction

    // Zero reset, so a neuron fires in a step only from that step's kept inputs. Masking and
    // stuck detection are off, because the same channels fire in every step.
    task test_shed_cut_equal_values();
      bring_up(16);
      apb.set(RegL1Cfg, layer_cfg('hC0, 0, 1));
      apb.set(RegMaskCfg, 0);
      commit();
      for (int w = 0; w < 2; w++) begin
        int t0;
        int tag = open_window(t0);
        for (int s = 0; s < length; s++) begin
          hit_t hits[$];
          tie_step_hits(s, w * length + s, w == 0 && s < 3, hits);
          twin_queue(hits, tag, t0 + s * period);
        end
      end
      drain();
      tie_checks();
    endtask

    function void tie_checks();
      string lines[string];
      int cut[2] = '{0, 0};
      hooks.assemble(lines);
      foreach (hooks.step_gsn[i]) begin
        int g = hooks.step_gsn[i];
        string key = $sformatf("SPK L1 %0d", g);
        bit [127:0] spikes = '0;
        if (g < 3 || !hooks.step_shed[i]) continue;
        check(hooks.step_counts[i][0] == ShedInputsReset, $sformatf(
              "shed step %0d kept %0d inputs", g, hooks.step_counts[i][0]));
        if (!lines.exists(key)) begin
          tb_error($sformatf("no layer 1 spikes for step %0d", g));
          continue;
        end
        void'($sscanf(lines[key], "%h", spikes));
        cut[g%2]++;
        check(spikes[TieLane0/2] && !spikes[TieLane0Next/2] && !spikes[TieLane1/2] &&
              !spikes[TieLane1Next/2], $sformatf(
              "shed step %0d spikes %s, only input %0d of the tie may be kept", g, lines[key],
              TieLane0));
      end
      $display("TIES %0d shed steps with the tie across lanes, %0d within lane 0", cut[0], cut[1]);
      check(cut[0] > 0 && cut[1] > 0, "no shed step cut a tie of each kind");
    endfunction
