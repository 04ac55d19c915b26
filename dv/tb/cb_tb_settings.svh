    // ========================================================================
    // MASKING SETTINGS AT THE LIMIT OF FOUR HELD UPDATES
    // ========================================================================
    localparam int SettingsPeriod = 72;
    localparam int SettingsLatency = 1023;
    localparam int SettingsDelay = 1500;
    localparam int SettingsLength = 20;
    localparam int SettingsBurst = 1071;  // first late hit, before the timer seal of step 0
    localparam int SettingsFirstStep = 10;
    localparam int SettingsChanges = 6;
    localparam int SettingsSlots = 4;
    localparam int SettingsStuckProbe = 1;  // same amplitude in every step
    localparam int SettingsMaskProbe = 5;

    // One change for each update of steps 10 to 15, MASK_CFG and RELEASE_STEPS in turn. The
    // change for step 10 masks both probes. The one for step 13 would release them and the one
    // for step 14 would stuck-mask the stuck probe, but the fifth and sixth changes each replace
    // the newest entry, so both probes stay masked until the update of step 15.
    function bit [31:0] settings_value(int change);
      case (change)
        0: return 2 | 64 << 8;
        1: return 100;
        2: return 60 | 64 << 8;
        3: return 3;
        4: return 60 | 64 << 8 | 5 << 16;
        default: return 4;
      endcase
    endfunction

    function bit [15:0] settings_register(int change);
      return change % 2 == 0 ? RegMaskCfg : RegReleaseSteps;
    endfunction

    function int settings_hit_cycle(ref string lines[$], input bit [31:0] word);
      string tokens[$];
      foreach (lines[i]) begin
        split(lines[i], tokens);
        if (tokens[0] == "HIT" && tokens[2] == "0" && tokens[3].atohex() == word)
          return tokens[1].atoi();
      end
      return -1;
    endfunction

    // Counts the changes of port 0 that found four updates certainly held, from the logged hits
    // and writes. An update is applied no earlier than its seal and than the end of the flush
    // before it, which takes one cycle per sample and one for the seal token. Only step 0 is
    // known to carry a sample on every channel, so the other steps count their token alone.
    function int settings_fifth_count(int tag);
      int seal[int];
      int earliest[int];
      int held[$];
      int open_step = 0;
      int fifth = 0;
      bit [31:0] mask_cfg = 48 | 8 << 8 | 32 << 16;
      bit [31:0] release_steps = 128;
      string tokens[$];

      // Seals of port 0 by its own hits
      foreach (stim_lines[i]) begin
        bit [31:0] word;
        int step;
        split(stim_lines[i], tokens);
        if (tokens[0] != "HIT" || tokens[2] != "0") continue;
        word = tokens[3].atohex();
        if (int'(word[30:26]) != tag) continue;
        step = int'(word[17:8]);
        for (int g = open_step; g < step; g++) seal[g] = tokens[1].atoi();
        if (step > open_step) open_step = step;
      end
      for (int g = 0; seal.exists(g); g++) begin
        earliest[g] = seal[g];
        if (g > 0 && earliest[g - 1] + (g == 1 ? ch_per_port : 0) + 1 > earliest[g])
          earliest[g] = earliest[g - 1] + (g == 1 ? ch_per_port : 0) + 1;
      end

      // Each change joins the update of the port's open step in the cycle after it
      foreach (stim_lines[i]) begin
        int cycle;
        int update = -1;
        bit [31:0] value;
        split(stim_lines[i], tokens);
        if (tokens[0] != "APB" || tokens[2] != "W" || tokens[5] != "0") continue;
        if (tokens[3].atohex() != RegMaskCfg && tokens[3].atohex() != RegReleaseSteps) continue;
        cycle = tokens[1].atoi();
        value = tokens[4].atohex();
        if (tokens[3].atohex() == RegMaskCfg) begin
          value &= 32'h00FF_7F7F;
          if (value == mask_cfg) continue;
          mask_cfg = value;
        end else begin
          value &= 32'hFFFF;
          if (value == release_steps) continue;
          release_steps = value;
        end
        foreach (seal[g]) begin
          if (seal[g] > cycle && (update < 0 || g < update)) update = g;
        end
        if (update < 0) continue;

        // Only updates still certainly held in the second cycle after the write count
        for (int k = held.size() - 1; k >= 0; k--) begin
          if (earliest[held[k]] <= cycle + 2) held.delete(k);
        end
        if (held.size() > 0 && held[$] == update) continue;
        if (held.size() >= SettingsSlots) begin
          string steps = "";
          foreach (held[k]) steps = {steps, $sformatf(" %0d", held[k])};
          $display("SETTINGS change of cycle %0d for step %0d finds steps%s held, %s %0d", cycle,
                   update, steps, "the first applied from cycle", earliest[held[0]]);
          held[held.size() - 1] = update;
          fifth++;
        end else begin
          held.push_back(update);
        end
      end
      return fifth;
    endfunction

    // Port 0 hits every channel in step 0 and stays silent until late in step 14. Hits of steps
    // 10 to 15 then come two cycles apart: the first seals steps 0 to 9 at once and each later
    // one seals one step. The flush of step 0 and the nine tokens behind it hold the update of
    // step 10 for at least ChPerPort + 10 cycles, so the changes written between the seals for
    // steps 14 and 15 find the updates of steps 10 to 13 held and each replaces the newest entry.
    // Steps 13 and 14 then keep the settings of step 12. MASK_CFG keeps its reset value until the
    // burst, because a change written earlier would wait for the update of step 0, which may or
    // may not be applied when the later changes arrive.
    task test_settings_queue_limit();
      int t0;
      int tag;
      int burst;
      int fifth;
      bit [31:0] sealing[SettingsChanges];
      hit_latency   = SettingsLatency;
      release_delay = SettingsDelay;
      wait_init();
      apb.set(RegShedInputs, 30);
      apb.set(RegShedSpikes1, 12);
      apb.set(RegShedSpikes2, 6);
      bring_up(SettingsLength, SettingsPeriod);
      tag = open_window(t0);
      burst = t0 + SettingsBurst;

      // Step 0 on every channel of port 0
      for (int ch = 0; ch < ch_per_port; ch++) begin
        dig[0].push(t0 + 2 + ch, hit_word(tag, ch, 0, 30 + ch));
      end

      // Late hits two cycles apart, then on time from step 16
      for (int k = 0; k < SettingsChanges; k++) begin
        int step = SettingsFirstStep + k;
        sealing[k] = hit_word(tag, SettingsStuckProbe, step, 90);
        dig[0].push(burst + 2 * k, sealing[k]);
        dig[0].push(burst + 2 * k + 1, hit_word(tag, SettingsMaskProbe, step, 100 + 3 * k));
      end
      for (int s = SettingsFirstStep + SettingsChanges; s < SettingsLength; s++) begin
        dig[0].push(t0 + s * period + 10, hit_word(tag, SettingsStuckProbe, s, 90));
        dig[0].push(t0 + s * period + 12, hit_word(tag, SettingsMaskProbe, s, 100 + 3 * s));
      end

      // Some traffic on the other ports
      for (int s = 0; s < SettingsLength; s++) begin
        for (int p = 1; p < num_ports; p++) begin
          dig[p].push(t0 + s * period + 20 + p, hit_word(tag, p * ch_per_port + s % 4, s, 70 + s));
        end
      end

      // One change between every two seals
      for (int k = 0; k < SettingsChanges; k++) begin
        write_at(burst + 2 * k + 1, settings_register(k), settings_value(k));
      end

      // Channel state once the updates have settled
      for (int s = SettingsFirstStep + SettingsChanges; s <= SettingsLength + 4; s++) begin
        bit [31:0] state;
        wait_until(t0 + s * period + period / 2);
        apb.get(RegMaskStatus, state);
        apb.get(RegStuckStatus, state);
      end

      // The plan reached the limit twice
      foreach (sealing[k]) begin
        int accepted = settings_hit_cycle(stim_lines, sealing[k]);
        check(accepted == burst + 2 * k, $sformatf(
              "hit of step %0d accepted in cycle %0d, planned for %0d", SettingsFirstStep + k,
              accepted, burst + 2 * k));
      end
      fifth = settings_fifth_count(tag);
      $display("SETTINGS %0d changes found %0d updates held", fifth, SettingsSlots);
      check(fifth == 2, $sformatf("%0d settings changes at the limit, expected 2", fifth));
      expect_nonzero = '{"STUCK_EVENTS", "MASKED"};
    endtask
