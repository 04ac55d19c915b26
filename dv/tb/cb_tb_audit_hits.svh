    // ========================================================================
    // PLANNED HITS
    // ========================================================================
    localparam int AuditPeriod = 96;
    localparam int AuditLength = 4;
    localparam int AuditAmp = 100;
    localparam int AuditEosOffset = 10;
    localparam int AuditReadSpacing = 4;
    localparam int AuditLivePeriod = 72;
    localparam int AuditLiveLatency = 1023;
    localparam int AuditLiveDelay = 1311;  // full-size minimum for 1023, below 22 * 72
    localparam int AuditLiveWindows = 17;
    localparam int AuditMaskOn = 3;
    localparam int AuditStuckSteps = 3;
    localparam int AuditStuckLength = 6;

    typedef struct {
      int port;
      int cycle;  // planned acceptance
      bit [31:0] word;
      int channel;
      int gsn;  // step that bins the hit, -1 for any other outcome
      string outcome;  // counter that must take the hit
    } audit_hit_t;

    audit_hit_t audit_hits[$];
    bit [31:0] audit_base[string];

    string audit_names[9] = '{
        "ACCEPTED",
        "REJ_PARITY",
        "REJ_RANGE",
        "REJ_TIMESTAMP",
        "REJ_DUPLICATE",
        "REJ_THRESHOLD",
        "MASKED",
        "BINNED",
        "STUCK_EVENTS"
    };

    function bit audit_ingest(string name);
      return name == "REJ_PARITY" || name == "REJ_RANGE" || name == "REJ_TIMESTAMP" ||
          name == "REJ_DUPLICATE";
    endfunction

    // Queues a word on a port for the given acceptance cycle. Words of one port must be planned
    // in cycle order.
    function void audit_word(int port, int cycle, bit [31:0] word, string outcome, int gsn = -1);
      audit_hit_t hit;
      hit.port = port;
      hit.cycle = cycle;
      hit.word = word;
      hit.channel = int'(word[25:18]);
      hit.gsn = outcome == "BINNED" ? gsn : -1;
      hit.outcome = outcome;
      foreach (audit_hits[i]) begin
        if (audit_hits[i].port == port && audit_hits[i].cycle >= cycle)
          tb_error($sformatf("port %0d: hit for cycle %0d planned after one for %0d", port, cycle,
                             audit_hits[i].cycle));
      end
      dig[port].push(cycle, word);
      audit_hits.push_back(hit);
    endfunction

    // A hit on one channel of the port, counted from the port's first channel
    function void audit_hit(int port, int cycle, int tag, int port_channel, int ts, int amp,
                            string outcome, int gsn = -1);
      audit_word(port, cycle, hit_word(tag, port * ch_per_port + port_channel, ts, amp), outcome,
                 gsn);
    endfunction

    function bit [31:0] audit_bad_parity(bit [31:0] word);
      word[31] = ~word[31];
      return word;
    endfunction

    task audit_bases();
      foreach (audit_names[i]) begin
        bit [31:0] value;
        apb.get(counter_addr(audit_names[i]), value);
        audit_base[audit_names[i]] = value;
      end
      audit_hits.delete();
    endtask

    function int audit_planned(string name, int last_cycle = 1 << 30);
      int count = 0;
      foreach (audit_hits[i]) begin
        if (audit_hits[i].cycle > last_cycle) continue;
        if (name == "ACCEPTED" || audit_hits[i].outcome == name) count++;
      end
      return count;
    endfunction

    // ========================================================================
    // CHECKS
    // ========================================================================
    // An ingest rejection counts for a read whose first access cycle is c when its hit was
    // accepted by c - 5, so a read five cycles after a hit pins its outcome to its cycle. The
    // read is of the given counter after every hit, or else of each rejected hit's own counter.
    task audit_ingest_reads(string watch = "");
      int last_read = -100;
      audit_hit_t order[$] = audit_hits;
      order.sort() with (item.cycle);
      foreach (order[i]) begin
        int cycle = order[i].cycle + 5;
        bit [31:0] data;
        longint unsigned expected;
        string name = watch != "" ? watch : order[i].outcome;
        if (!audit_ingest(name) || cycle < last_read + AuditReadSpacing) continue;
        expected = audit_base[name] + audit_planned(name, cycle - 5);
        read_at(cycle, counter_addr(name), data);
        if (apb.aborted) return;
        check(data == expected, $sformatf(
              "%s %0d with first access in %0d, expected %0d for the hits accepted by %0d",
              name, data, cycle, expected, cycle - 5));
        last_read = cycle;
      end
    endtask

    function void audit_accept_checks();
      foreach (audit_hits[i]) begin
        string line = $sformatf("HIT %0d %0d %08h", audit_hits[i].cycle, audit_hits[i].port,
                                audit_hits[i].word);
        bit found = 0;
        foreach (stim_lines[j]) if (stim_lines[j] == line) found = 1;
        check(found, $sformatf("hit %08h on port %0d not accepted in cycle %0d",
                               audit_hits[i].word, audit_hits[i].port, audit_hits[i].cycle));
      end
    endfunction

    // With the identity map every binned channel of a step is one input event
    function void audit_input_checks(int first_gsn, int last_gsn);
      for (int g = first_gsn; g <= last_gsn; g++) begin
        bit [255:0] inputs = '0;
        int k = step_index(g);
        foreach (audit_hits[i]) if (audit_hits[i].gsn == g) inputs[audit_hits[i].channel] = 1;
        if (k < 0) begin
          tb_error($sformatf("step %0d did not run", g));
          continue;
        end
        check(!hooks.step_shed[k] && hooks.step_counts[k][0] == $countones(inputs), $sformatf(
              "step %0d ran %0d input events (shed %0d), the planned hits bin %0d", g,
              hooks.step_counts[k][0], hooks.step_shed[k], $countones(inputs)));
      end
    endfunction

    // Counters after a drain against the planned outcomes
    task audit_count_checks(string what, int stuck_events = 0);
      read_counters();
      foreach (audit_names[i]) begin
        string name = audit_names[i];
        longint unsigned expected = audit_base[name] + audit_planned(name);
        if (name == "STUCK_EVENTS") expected = audit_base[name] + stuck_events;
        check(obs_cnt[name] == expected, $sformatf("%s: %s %0d, expected %0d", what, name,
                                                   obs_cnt[name], expected));
      end
      check(obs_cnt["SHED"] == 0 && obs_cnt["RELEASE_MISS"] == 0, $sformatf(
            "%s: SHED %0d RELEASE_MISS %0d", what, obs_cnt["SHED"], obs_cnt["RELEASE_MISS"]));
    endtask

    // Status bits of the port's channels, the port's first channel in bit 0
    task audit_channel_word(bit [15:0] base, int port, output bit [31:0] bits);
      int first = port * ch_per_port;
      bit [31:0] data;
      apb.get(base + 16'(4 * (first / 32)), data);
      bits = data >> (first % 32);
      if (ch_per_port < 32) bits &= (32'(1) << ch_per_port) - 1;
    endtask

    // ========================================================================
    // TIMESTAMPS AT THE EDGES OF A WINDOW
    // ========================================================================
    // Window A is closed by an eos after step 1, and B (full LENGTH) and C follow back to back.
    // A stamp past the closed window's last step names the GSN of the next window's step in
    // progress, so only the last-step rule rejects it.
    task test_audit_stamp_edges();
      int t0a, t0b, t0c;
      int tag_a, tag_b, tag_c;
      int gsn_b = 2;
      int gsn_c = gsn_b + AuditLength;
      bring_up(AuditLength, AuditPeriod);
      pattern = PatQuiet;
      audit_bases();
      next_window = vif.next_cycle + 40;
      tag_a = open_window(t0a, 2);
      timing.eos_in(t0a + period + AuditEosOffset);
      tag_b = open_window(t0b);
      tag_c = open_window(t0c);

      // Step 1 of A is in progress from T0 + P
      audit_hit(0, t0a + 1, tag_a, 0, 0, AuditAmp, "BINNED", 0);
      audit_hit(0, t0a + period - 1, tag_a, 1, 1, AuditAmp, "REJ_TIMESTAMP");
      audit_hit(1, t0a + period, tag_a, 1, 1, AuditAmp, "BINNED", 1);
      audit_hit(0, t0a + period + 30, tag_a, 2, 1, AuditAmp, "BINNED", 1);

      // Stragglers of A inside B's step 0
      audit_hit(0, t0b + 1, tag_a, 3, 1, AuditAmp, "BINNED", 1);
      audit_hit(0, t0b + 6, tag_a, 4, 2, AuditAmp, "REJ_TIMESTAMP");
      audit_hit(0, t0b + 16, tag_b, 5, 0, AuditAmp, "BINNED", gsn_b);
      audit_hit(0, t0b + 21, tag_a, 6, 1, AuditAmp, "REJ_TIMESTAMP");
      audit_hit(1, t0b + 26, tag_a, 6, 1, AuditAmp, "BINNED", 1);
      audit_hit(1, t0b + period + 5, tag_a, 4, 3, AuditAmp, "REJ_TIMESTAMP");

      // Timer seals of steps 1 and 2 of B
      audit_hit(0, t0b + 2 * period + hit_latency - 1, tag_b, 0, 1, AuditAmp, "BINNED", gsn_b + 1);
      audit_hit(1, t0b + 3 * period + hit_latency - 1, tag_b, 1, 2, AuditAmp, "BINNED", gsn_b + 2);
      audit_hit(0, t0b + 3 * period + hit_latency, tag_b, 1, 2, AuditAmp, "REJ_TIMESTAMP");

      // B closed by LENGTH, stamps LENGTH and LENGTH + 1 in steps 0 and 1 of C
      audit_hit(0, t0c + 3, tag_b, 2, 3, AuditAmp, "BINNED", gsn_b + 3);
      audit_hit(0, t0c + 8, tag_b, 3, AuditLength, AuditAmp, "REJ_TIMESTAMP");
      audit_hit(0, t0c + 13, tag_c, 4, 0, AuditAmp, "BINNED", gsn_c);
      audit_hit(1, t0c + period + 5, tag_b, 3, AuditLength + 1, AuditAmp, "REJ_TIMESTAMP");
      audit_hit(0, t0c + period + 10, tag_c, 5, 1, AuditAmp, "BINNED", gsn_c + 1);

      audit_ingest_reads("REJ_TIMESTAMP");
      drain();
      audit_count_checks("stamp edges");
      audit_accept_checks();
      audit_input_checks(0, gsn_c + AuditLength - 1);
      check(obs_rec.size() == 3, $sformatf("%0d records, expected 3", obs_rec.size()));
    endtask

    // ========================================================================
    // SIXTEEN LIVE WINDOWS
    // ========================================================================
    // One-step windows back to back at P = 72 and HIT_LATENCY 1023, so windows 0 to 15 are all
    // live from T0 of window 15 until the seal of window 0. Port 0 then sends one hit for each
    // of them, oldest first, and port 1 one hit of window 1 on each side of its seal.
    task test_audit_sixteen_live();
      int t0[AuditLiveWindows];
      int tag[AuditLiveWindows];
      int seal;
      short_period_bring_up(1, AuditLivePeriod, AuditLiveLatency, AuditLiveDelay);
      pattern = PatQuiet;
      audit_bases();
      next_window = vif.next_cycle + 40;
      for (int w = 0; w < AuditLiveWindows; w++) tag[w] = open_window(t0[w], 1);

      for (int w = 0; w < 16; w++) begin
        seal = t0[w] + period + hit_latency;
        check(t0[15] + 1 + w < seal, $sformatf("window %0d sealed before its hit", w));
        audit_hit(0, t0[15] + 1 + w, tag[w], w % ch_per_port, 0, AuditAmp, "BINNED", w);
      end
      check(t0[16] >= t0[0] + period + hit_latency, "17 windows live together");
      seal = t0[1] + period + hit_latency;
      audit_hit(1, seal - 1, tag[1], 1, 0, AuditAmp, "BINNED", 1);
      audit_hit(1, seal, tag[1], 2, 0, AuditAmp, "REJ_TIMESTAMP");

      audit_ingest_reads("REJ_TIMESTAMP");
      drain();
      audit_count_checks("sixteen live windows");
      audit_accept_checks();
      audit_input_checks(0, AuditLiveWindows - 1);
      check(obs_cnt["WIN_OPENED"] == AuditLiveWindows && obs_cnt["WIN_REFUSED"] == 0, $sformatf(
            "WIN_OPENED %0d WIN_REFUSED %0d, expected %0d and 0", obs_cnt["WIN_OPENED"],
            obs_cnt["WIN_REFUSED"], AuditLiveWindows));
      check(obs_rec.size() == AuditLiveWindows, $sformatf("%0d records, expected %0d",
                                                          obs_rec.size(), AuditLiveWindows));
    endtask

    // ========================================================================
    // CHECK ORDER, DUPLICATES AND A RESET
    // ========================================================================
    // Window R, the first after power-up, leaves a hit in port 0's duplicate memory, a stuck
    // run of two on channel 6, a stuck and auto-masked channel 5 and an auto-masked channel 7
    // of port 1. After a reset the first window is again sequence 0 with R's tag, and none of
    // that state may survive.
    task audit_before_reset(output int tag);
      int t0;
      bit [31:0] bits;
      apb.set(RegMaskCfg, AuditMaskOn | AuditStuckSteps << 16);
      next_window = vif.next_cycle + 40;
      tag = open_window(t0);
      audit_hit(0, t0 + 1, tag, 7, 0, 120, "BINNED", 0);
      audit_hit(1, t0 + 5, tag, 7, 0, AuditAmp, "BINNED", 0);
      for (int s = 0; s < AuditLength; s++) begin
        string outcome = s < AuditStuckSteps ? "BINNED" : "MASKED";
        audit_hit(0, t0 + s * period + 10, tag, 5, s, 66, outcome, s);
        if (s < 2) audit_hit(0, t0 + s * period + 15, tag, 6, s, 77, "BINNED", s);
        if (s > 0) audit_hit(1, t0 + s * period + 10, tag, 7, s, AuditAmp + s, outcome, s);
      end
      wait_records(1);
      wait_cycles(64);
      audit_count_checks("before the reset", 1);
      audit_input_checks(0, AuditLength - 1);
      audit_channel_word(RegStuckStatus, 0, bits);
      check(bits[7:0] == 8'h20, $sformatf("STUCK_STATUS of port 0 0x%02h before the reset",
                                          bits[7:0]));
      audit_channel_word(RegMaskStatus, 0, bits);
      check(bits[7:0] == 8'h20, $sformatf("MASK_STATUS of port 0 0x%02h before the reset",
                                          bits[7:0]));
      audit_channel_word(RegMaskStatus, 1, bits);
      check(bits[7:0] == 8'h80, $sformatf("MASK_STATUS of port 1 0x%02h before the reset",
                                          bits[7:0]));
    endtask

    task test_audit_check_order();
      int t0, t0b;
      int tag, tag_b;
      int first_tag;
      int unused;
      int other = ch_per_port;  // first channel of port 1
      bit [31:0] x_word;
      bit [31:0] word;
      bit [31:0] bits;
      bring_up(AuditLength, AuditPeriod);
      pattern = PatQuiet;
      audit_bases();
      audit_before_reset(first_tag);
      do_reset(3);
      stim_end = 0;
      timing.tag = first_tag;
      bring_up(AuditLength, AuditPeriod);
      apb.set(RegMaskCfg, AuditMaskOn | AuditStuckSteps << 16);
      audit_bases();
      next_window = vif.next_cycle + 40;
      tag = open_window(t0);
      tag_b = open_window(t0b);
      unused = (tag + 9) % 32;
      check(tag == first_tag, $sformatf("first window after the reset has tag %0d, not %0d", tag,
                                        first_tag));

      // R's hit again, in a window with the same sequence number and tag
      audit_hit(0, t0 + 1, tag, 7, 0, 120, "BINNED", 0);

      // The first failing check decides
      word = audit_bad_parity(hit_word(tag, other + 2, 0, 50));
      audit_word(0, t0 + 6, word, "REJ_PARITY");
      audit_word(0, t0 + 11, audit_bad_parity(hit_word(unused, 2, 0, 50)), "REJ_PARITY");
      audit_word(0, t0 + 16, hit_word(unused, other + 2, 0, 50), "REJ_RANGE");
      audit_word(0, t0 + 21, hit_word(tag, other + 3, 3, 50), "REJ_RANGE");

      // The previous hit of the channel that passed checks 1 to 3
      x_word = hit_word(tag, 0, 0, 50);
      audit_word(0, t0 + 26, x_word, "BINNED", 0);
      audit_word(0, t0 + 31, x_word, "REJ_DUPLICATE");
      audit_word(0, t0 + 36, audit_bad_parity(x_word), "REJ_PARITY");
      audit_word(0, t0 + 41, x_word, "REJ_DUPLICATE");
      audit_hit(0, t0 + 46, tag, 0, 0, 60, "BINNED", 0);
      audit_word(0, t0 + 51, x_word, "BINNED", 0);
      audit_hit(0, t0 + 56, tag, 1, 0, 50, "BINNED", 0);
      audit_hit(0, t0 + 61, tag, 2, 0, 50, "BINNED", 0);
      audit_hit(0, t0 + 66, tag, 3, 0, 50, "BINNED", 0);
      audit_word(0, t0 + 71, x_word, "REJ_DUPLICATE");
      audit_hit(0, t0 + 76, tag, 4, 2, 70, "REJ_TIMESTAMP");
      audit_hit(0, t0 + 81, tag, 6, 0, 77, "BINNED", 0);
      audit_hit(1, t0 + 10, tag, 7, 0, AuditAmp, "BINNED", 0);

      // Step 1. The occupancy of R and the stuck run of channel 6 are gone, so neither channel
      // is masked yet.
      audit_hit(0, t0 + period + 5, tag, 0, 1, 50, "BINNED", 1);
      audit_hit(0, t0 + period + 10, tag, 0, 1, 50, "REJ_DUPLICATE");
      audit_hit(0, t0 + period + 15, tag, 6, 1, 77, "BINNED", 1);
      audit_hit(1, t0 + period + 20, tag, 0, 1, 50, "BINNED", 1);
      audit_hit(1, t0 + period + 25, tag, 7, 1, AuditAmp + 1, "BINNED", 1);

      // Step 2
      audit_hit(0, t0 + 2 * period + 5, tag, 4, 2, 70, "BINNED", 2);
      audit_hit(0, t0 + 2 * period + 10, tag, 0, 1, 50, "REJ_TIMESTAMP");
      audit_hit(1, t0 + 2 * period + hit_latency, tag, 0, 1, 50, "REJ_TIMESTAMP");

      // The memory is cleared when the port moves to the next window
      audit_hit(0, t0 + 3 * period + 5, tag, 5, 3, 80, "BINNED", 3);
      audit_hit(0, t0b + 5, tag_b, 3, 0, 90, "BINNED", AuditLength);
      audit_hit(0, t0b + 3 * period + 5, tag_b, 5, 3, 80, "BINNED", AuditLength + 3);

      audit_ingest_reads();
      drain();
      audit_count_checks("after the reset");
      audit_accept_checks();
      audit_input_checks(0, 2 * AuditLength - 1);
      audit_channel_word(RegStuckStatus, 0, bits);
      check(bits == 0, $sformatf("STUCK_STATUS of port 0 0x%0h after the reset", bits));
      for (int p = 0; p < 2; p++) begin
        audit_channel_word(RegMaskStatus, p, bits);
        check(bits == 0, $sformatf("MASK_STATUS of port %0d 0x%0h after the reset", p, bits));
      end
      check(obs_rec.size() == 2, $sformatf("%0d records after the reset, expected 2",
                                           obs_rec.size()));
    endtask

    // ========================================================================
    // CONDITIONER EDGES
    // ========================================================================
    // Channel rows of port 0 (its channels 0 to 7) and port 1 (0 to 3): pedestal, threshold,
    // mapped, enable
    localparam int AuditRows[12][4] = '{
        '{8, 6, 1, 1},
        '{20, 0, 1, 1},
        '{255, 0, 1, 1},
        '{0, 254, 1, 1},
        '{0, 255, 1, 1},
        '{8, 6, 1, 0},
        '{8, 6, 0, 1},
        '{0, 0, 1, 1},
        '{8, 6, 1, 0},
        '{8, 6, 0, 1},
        '{8, 6, 1, 1},
        '{8, 6, 1, 1}
    };

    task audit_channel_rows();
      bit err;
      bit [31:0] words[4] = '{0, 0, 0, 0};
      for (int i = 0; i < 12; i++) begin
        int ch = i < 8 ? i : ch_per_port + i - 8;
        words[0] = channel_word(AuditRows[i][0], AuditRows[i][1], ch, AuditRows[i][2] != 0,
                                AuditRows[i][3] != 0);
        apb.table_write(TblChannel, ch, words, 1, err);
        check(!err, $sformatf("channel %0d table write refused", ch));
      end
    endtask

    task test_audit_conditioner_edges();
      int t0;
      int tag;
      int s;
      bit [31:0] masks;
      wait_init();
      load_channels();
      load_weights();
      audit_channel_rows();
      apb.set(RegMaskCfg, AuditMaskOn);
      apb.set(RegReleaseSteps, 1000);
      bring_up(16, AuditPeriod, 0);
      pattern = PatQuiet;
      audit_bases();
      next_window = vif.next_cycle + 40;
      tag = open_window(t0);

      // One edge per step on port 0, eff = max(amp - pedestal, 0) against the threshold
      audit_hit(0, t0 + 10, tag, 0, 0, 14, "REJ_THRESHOLD");
      audit_hit(0, t0 + period + 10, tag, 0, 1, 15, "BINNED", 1);
      audit_hit(0, t0 + 2 * period + 10, tag, 1, 2, 19, "REJ_THRESHOLD");
      audit_hit(0, t0 + 3 * period + 10, tag, 1, 3, 20, "REJ_THRESHOLD");
      audit_hit(0, t0 + 4 * period + 10, tag, 1, 4, 21, "BINNED", 4);
      audit_hit(0, t0 + 5 * period + 10, tag, 2, 5, 255, "REJ_THRESHOLD");
      audit_hit(0, t0 + 5 * period + 20, tag, 2, 5, 0, "REJ_THRESHOLD");
      audit_hit(0, t0 + 6 * period + 10, tag, 3, 6, 255, "BINNED", 6);
      audit_hit(0, t0 + 7 * period + 10, tag, 3, 7, 254, "REJ_THRESHOLD");
      audit_hit(0, t0 + 8 * period + 10, tag, 4, 8, 255, "REJ_THRESHOLD");
      audit_hit(0, t0 + 9 * period + 10, tag, 7, 9, 1, "BINNED", 9);
      audit_hit(0, t0 + 10 * period + 10, tag, 7, 10, 0, "REJ_THRESHOLD");

      // Disabled and unmapped channels, above and below their threshold
      audit_hit(0, t0 + 11 * period + 10, tag, 5, 11, AuditAmp, "MASKED");
      audit_hit(0, t0 + 11 * period + 15, tag, 5, 11, 3, "MASKED");
      audit_hit(0, t0 + 11 * period + 20, tag, 6, 11, AuditAmp, "MASKED");
      audit_hit(0, t0 + 11 * period + 25, tag, 6, 11, 3, "MASKED");

      // Occupancy on port 1 counts masked hits above the threshold and no hit below it, so the
      // disabled, unmapped and hot channels are auto-masked after step 2 and the quiet one is not
      for (s = 0; s < AuditMaskOn; s++) begin
        audit_hit(1, t0 + s * period + 10, tag, 0, s, AuditAmp + s, "MASKED");
        audit_hit(1, t0 + s * period + 15, tag, 1, s, AuditAmp + s, "MASKED");
        audit_hit(1, t0 + s * period + 20, tag, 2, s, 14, "REJ_THRESHOLD");
        audit_hit(1, t0 + s * period + 25, tag, 3, s, AuditAmp + s, "BINNED", s);
      end
      audit_hit(1, t0 + s * period + 10, tag, 0, s, AuditAmp, "MASKED");
      audit_hit(1, t0 + s * period + 15, tag, 1, s, AuditAmp, "MASKED");
      audit_hit(1, t0 + s * period + 20, tag, 2, s, AuditAmp, "BINNED", s);
      audit_hit(1, t0 + s * period + 25, tag, 3, s, AuditAmp, "MASKED");

      drain();
      audit_count_checks("conditioner edges");
      audit_accept_checks();
      audit_input_checks(0, length - 1);
      audit_channel_word(RegMaskStatus, 1, masks);
      check(masks[3:0] == 4'b1011, $sformatf(
            "MASK_STATUS of port 1 channels 0 to 3: %04b, expected 1011", masks[3:0]));
      audit_channel_word(RegMaskStatus, 0, masks);
      check(masks == 0, $sformatf("MASK_STATUS of port 0: 0x%0h, expected 0", masks));
    endtask

    // ========================================================================
    // STUCK RUNS
    // ========================================================================
    // STUCK_STEPS 3 with auto masks off. Windows A and B of six steps run back to back, and
    // each channel of port 0 has its own pattern of first hits. Channel 4 is disabled.
    localparam int AuditStuckDisabled = 4;

    function void audit_stuck_hit(int t0, int tag, int port_channel, int step, int gsn,
                                  int slot, int amp, int stuck_from);
      int cycle = t0 + step * period + 5 + 10 * port_channel + 4 * slot;
      string outcome = "BINNED";
      if (port_channel == AuditStuckDisabled) outcome = "MASKED";
      else if (stuck_from >= 0 && gsn > stuck_from) outcome = "MASKED";
      else if (amp - 8 <= 6) outcome = "REJ_THRESHOLD";
      audit_hit(0, cycle, tag, port_channel, step, amp, outcome, gsn);
    endfunction

    task test_audit_stuck_runs();
      int t0a, t0b;
      int tag_a, tag_b;
      int gsn_b = AuditStuckLength;
      bit [31:0] stuck_bits;
      bit err;
      bit [31:0] words[4] = '{0, 0, 0, 0};
      wait_init();
      load_channels();
      load_weights();
      words[0] = channel_word(8, 6, AuditStuckDisabled, 1, 0);
      apb.table_write(TblChannel, AuditStuckDisabled, words, 1, err);
      check(!err, "channel table write refused");
      apb.set(RegMaskCfg, AuditStuckSteps << 16);
      bring_up(AuditStuckLength, AuditPeriod, 0);
      pattern = PatQuiet;
      audit_bases();
      next_window = vif.next_cycle + 40;
      tag_a = open_window(t0a);
      tag_b = open_window(t0b);

      for (int s = 0; s < AuditStuckLength; s++) begin
        // 0: the first hit repeats, the second does not. 1: the reverse.
        audit_stuck_hit(t0a, tag_a, 0, s, s, 0, 50, 2);
        audit_stuck_hit(t0a, tag_a, 0, s, s, 1, 60 + s, 2);
        audit_stuck_hit(t0a, tag_a, 1, s, s, 0, 60 + s, -1);
        audit_stuck_hit(t0a, tag_a, 1, s, s, 1, 50, -1);

        // 2: no hit in step 2, so the run starts again and reaches 3 in step 5
        if (s != 2) audit_stuck_hit(t0a, tag_a, 2, s, s, 0, 50, 5);

        // 3: the repeated first hit is below the threshold. 4: disabled.
        audit_stuck_hit(t0a, tag_a, 3, s, s, 0, 10, 2);
        audit_stuck_hit(t0a, tag_a, 3, s, s, 1, 70 + s, 2);
        audit_stuck_hit(t0a, tag_a, 4, s, s, 0, 50, 2);

        // 5: from step 4 of A into step 0 of B. 6: a new amplitude every step.
        if (s >= 4) audit_stuck_hit(t0a, tag_a, 5, s, s, 0, 50, gsn_b);
        audit_stuck_hit(t0a, tag_a, 6, s, s, 0, 50 + s, -1);
      end
      audit_stuck_hit(t0b, tag_b, 2, 0, gsn_b, 0, 51, 5);
      audit_stuck_hit(t0b, tag_b, 5, 0, gsn_b, 0, 50, gsn_b);
      audit_stuck_hit(t0b, tag_b, 1, 1, gsn_b + 1, 0, 90, -1);
      audit_stuck_hit(t0b, tag_b, 5, 1, gsn_b + 1, 0, 52, gsn_b);

      drain();
      audit_count_checks("stuck runs", 5);
      audit_accept_checks();
      audit_input_checks(0, 2 * AuditStuckLength - 1);
      audit_channel_word(RegStuckStatus, 0, stuck_bits);
      check(stuck_bits[7:0] == 8'b0011_1101, $sformatf(
            "STUCK_STATUS of port 0 channels 0 to 7: %08b, expected 00111101", stuck_bits[7:0]));
    endtask

    // ========================================================================
    // MASK RELEASE
    // ========================================================================
    // MASK_ON 3, MASK_OFF 2 and RELEASE_STEPS 5 in one 72-step window. A probe hit below the
    // threshold sets no occupancy and ends MASKED or REJ_THRESHOLD, so it shows the mask state
    // of its step. Channel 0 is occupied in steps 0 to 2 and masked until its count falls to 2
    // when step 0 leaves the 64-step history. Channel 1 is occupied in steps 0, 1 and 63, so its
    // count is 2 again from step 64 and RELEASE_STEPS decides its release.
    localparam int AuditReleaseSteps = 5;
    localparam int AuditReleaseLength = 72;
    localparam int AuditProbeAmp = 10;

    function bit audit_release_hot(int channel, int step);
      return step < 2 || (channel == 0 ? step == 2 : step == 63);
    endfunction

    function bit audit_release_probe(int channel, int step);
      if (channel == 0) return step == 2 || step == 3 || (step >= 63 && step <= 65);
      return step == 63 || step == 64 || step == 68 || step == 69;
    endfunction

    task test_audit_mask_release();
      int t0;
      int tag;
      int masked_from[2] = '{3, 64};
      int masked_to[2] = '{64, 68};
      bit [31:0] masks;
      bring_up(AuditReleaseLength, AuditPeriod);
      pattern = PatQuiet;
      apb.set(RegMaskCfg, AuditMaskOn | 2 << 8);
      apb.set(RegReleaseSteps, AuditReleaseSteps);
      audit_bases();
      next_window = vif.next_cycle + 40;
      tag = open_window(t0);
      for (int s = 0; s < AuditReleaseLength; s++) begin
        for (int c = 0; c < 2; c++) begin
          int start = t0 + s * period + 20 * c;
          bit masked = s >= masked_from[c] && s <= masked_to[c];
          string outcome = masked ? "MASKED" : "REJ_THRESHOLD";
          if (audit_release_hot(c, s)) begin
            audit_hit(0, start + 10, tag, c, s, AuditAmp + s, "BINNED", s);
          end
          if (audit_release_probe(c, s)) begin
            audit_hit(0, start + 15, tag, c, s, AuditProbeAmp, outcome);
          end
        end
      end

      drain();
      audit_count_checks("mask release");
      audit_accept_checks();
      audit_input_checks(0, AuditReleaseLength - 1);
      audit_channel_word(RegMaskStatus, 0, masks);
      check(masks == 0, $sformatf("MASK_STATUS of port 0 0x%0h after the window", masks));
    endtask
