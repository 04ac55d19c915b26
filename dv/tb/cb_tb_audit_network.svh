    // ========================================================================
    // SEQUENCER, DECISION AND RECORD EDGES
    // ========================================================================
    task run_audit_network_test();
      case (test_name)
        "shed_entry_boundary": test_shed_entry_boundary();
        "trigger_late_edges": test_trigger_late_edges();
        "record_full_push_and_pop": test_record_full_push_and_pop();
        "logit_saturation": test_logit_saturation();
        "masked_hits_saturate": test_masked_hits_saturate();
        "trigger_queue_depth": test_trigger_queue_depth();
        "shed_hits_saturate": test_shed_hits_saturate();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask

    // ========================================================================
    // SCHEDULE
    // ========================================================================
    int net_release[$];  // nominal R by GSN

    // Opens a window at the next free cycle and plans the releases of its steps. The hits are
    // left to the caller.
    function int net_open(output int t0, input int steps, int delay);
      int tag = open_window(t0, steps);
      for (int s = 0; s < steps; s++) begin
        int cycle = t0 + (s + 1) * period + delay;
        if (net_release.size() > 0 && net_release[$] > cycle) cycle = net_release[$];
        net_release.push_back(cycle);
      end
      return tag;
    endfunction

    // Every planned step against the sequencer's report. S = max(R, E of the step before),
    // D = 18 + n_in + n_s1 + n_s2, and the step runs in shed mode exactly when at least eight
    // later steps have R <= S.
    function void net_check_schedule(string what);
      int last_end = 0;
      foreach (net_release[g]) begin
        int k = step_index(g);
        int start;
        int expected;
        int cycles;
        int released = 0;
        if (k < 0) begin
          tb_error($sformatf("%s: the sequencer reported no step %0d", what, g));
          continue;
        end
        start = hooks.step_start[k];
        cycles = 18 + hooks.step_counts[k][0] + hooks.step_counts[k][1] + hooks.step_counts[k][2];
        expected = net_release[g] > last_end ? net_release[g] : last_end;
        for (int j = g + 1; j < net_release.size(); j++) if (net_release[j] <= start) released++;
        check(start == expected, $sformatf(
              "%s: step %0d starts in %0d, expected %0d (R %0d, E before %0d)", what, g, start,
              expected, net_release[g], last_end));
        check(hooks.step_cycles[k] == cycles, $sformatf(
              "%s: step %0d takes %0d cycles with (%0d, %0d, %0d) events, expected %0d", what, g,
              hooks.step_cycles[k], hooks.step_counts[k][0], hooks.step_counts[k][1],
              hooks.step_counts[k][2], cycles));
        check(hooks.step_shed[k] == (released >= 8), $sformatf(
              "%s: step %0d shed flag %0d with %0d later steps released by its start %0d", what, g,
              hooks.step_shed[k], released, start));
        last_end = start + hooks.step_cycles[k];
      end
    endfunction

    function bit [63:0] net_record(int index);
      bit [63:0] rec = '0;
      if (index < obs_rec.size()) void'($sscanf(obs_rec[index], "%h", rec));
      return rec;
    endfunction

    // ========================================================================
    // SHED ENTRY
    // ========================================================================
    localparam int NetFollowSteps = 10;  // window B behind the shed candidate
    localparam int NetLowInputs = 8;  // inputs below the cut, two hits each

    // Hits of the single step of window A. The odd inputs below 16 carry two hits that sum to
    // 15, every other input one hit of 20 to 29, so the cut drops exactly those eight inputs
    // and 16 hits. No two inputs of one layer 1 neuron reach its threshold.
    function void net_shed_hits(int tag, int t0, int inputs);
      int slot[NumPortsFull] = '{default: 2};
      for (int i = 0; i < inputs; i++) begin
        int port = i / ch_per_port;
        int amps[$];
        if (i < 2 * NetLowInputs && i % 2 == 1) amps = '{15, 16};
        else amps = '{28 + i % 10};
        foreach (amps[a]) begin
          dig[port].push(t0 + slot[port], hit_word(tag, i, 0, amps[a]));
          slot[port]++;
        end
      end
    endfunction

    // A has one step at RELEASE_DELAY delay_a, and B follows it back to back at the default
    // delay. The steps of B with T_end + 384 <= R(A) share the release of A, so eight of them
    // are released in S(A) = R(A) with delay_a = 384 + 8P and seven with one cycle less.
    task net_shed_round(int delay_a, int inputs, int cap, bit shed);
      string what = $sformatf("RELEASE_DELAY %0d before %0d", delay_a, release_delay);
      int t0a;
      int t0b;
      int tag;
      int first = obs_rec.size();
      int gsn = net_release.size();
      int seq = win_t0.size();
      int k;
      bit [63:0] rec;

      apb.set(RegWinLength, 1);
      apb.set(RegReleaseDelay, delay_a);
      commit();
      tag = net_open(t0a, 1, delay_a);
      net_shed_hits(tag, t0a, inputs);
      wait_until(t0a + 1);
      apb.set(RegWinLength, NetFollowSteps);
      apb.set(RegReleaseDelay, release_delay);
      commit();
      void'(net_open(t0b, NetFollowSteps, release_delay));
      wait_records(first + 2);
      if (apb.aborted) return;

      // A at its release, shed or not, and B behind it
      k = step_index(gsn);
      check(k >= 0, $sformatf("%s: no report of step %0d", what, gsn));
      if (k >= 0) begin
        check(hooks.step_start[k] == t0a + period + delay_a, $sformatf(
              "%s: A starts in %0d, expected its release %0d", what, hooks.step_start[k],
              t0a + period + delay_a));
        check(hooks.step_shed[k] == shed && hooks.step_counts[k][0] == (shed ? cap : inputs),
              $sformatf("%s: A shed flag %0d with %0d input events, expected %0d and %0d", what,
                        hooks.step_shed[k], hooks.step_counts[k][0], shed, shed ? cap : inputs));
      end
      rec = net_record(first);
      check(int'(rec[55:48]) == seq && rec[60] == shed && int'(rec[35:24]) == (shed ? 16 : 0),
            $sformatf(
            "%s: record of window %0d degraded %0d with %0d shed hits, expected %0d and %0d",
            what, rec[55:48], rec[60], rec[35:24], shed, shed ? 16 : 0));
      rec = net_record(first + 1);
      check(int'(rec[55:48]) == seq + 1 && !rec[60] && rec[35:24] == 0, $sformatf(
            "%s: record of window %0d degraded %0d with %0d shed hits, expected neither", what,
            rec[55:48], rec[60], rec[35:24]));
      $display("SHED %s: A from %0d, shed %0d", what, k >= 0 ? hooks.step_start[k] : -1,
               k >= 0 ? hooks.step_shed[k] : -1);
      next_window = vif.next_cycle + 40;
    endtask

    // Both sizes. The full size sends 48 inputs against the default cap of 40, the small size
    // all 16 against a cap of 8, so the eight odd inputs below 16 are shed in each.
    task test_shed_entry_boundary();
      int inputs = ch_per_port == ChPerPortFull ? 48 : num_channels();
      int cap = inputs - NetLowInputs;
      bit [31:0] value;
      bring_up(1);
      apb.set(RegShedInputs, cap);
      commit();
      net_shed_round(release_delay + 8 * period, inputs, cap, 1);
      net_shed_round(release_delay + 8 * period - 1, inputs, cap, 0);
      net_check_schedule("shed entry");

      apb.get(counter_addr("SHED_STEPS"), value);
      check(value == 1, $sformatf("SHED_STEPS %0d, expected 1", value));
      apb.get(counter_addr("SHED"), value);
      check(value == 2 * NetLowInputs, $sformatf("SHED %0d, expected %0d", value,
                                                 2 * NetLowInputs));
      expect_zero = '{"RELEASE_MISS", "SPIKES_DROPPED", "REJ_TIMESTAMP", "WIN_REFUSED"};
    endtask

    // ========================================================================
    // LATE TRIGGERS
    // ========================================================================
    // A quiet one-step window on an idle sequencer has S = T_end + 384 and D = 18, so its
    // trigger arrives in A = T_end + 405.
    localparam int NetArrival = 405;

    typedef struct {
      int latency;
      bit chained;  // starts in the end cycle of the window before
    } net_trigger_case_t;

    int net_group_late;  // issue cycle of the group's late trigger, or -1
    int net_quiet_from;

    // irq follows TRIG_LATE of the group, which is cleared after the check
    task net_trigger_group_end(int last_issue);
      wait_until(last_issue + 8);
      if (net_group_late >= 0) begin
        expect_irq(net_quiet_from, net_group_late + 1, 0, "TRIG_LATE before its set cycle");
        expect_irq(net_group_late + 2, last_issue + 7, 1, "TRIG_LATE from its set cycle");
        apb.set(RegIrqStatus, 1 << IrqTrigLate);
        net_quiet_from = vif.cycle_now + 1;
      end else begin
        expect_irq(net_quiet_from, last_issue + 7, 0, "TRIG_LATE with no late trigger");
        net_quiet_from = last_issue + 8;
      end
      net_group_late = -1;
    endtask

    // Both sizes. One-step quiet windows decided by argmax, so every window triggers. The
    // single windows put I = due = A, I = A = due + 1 and I = due = A + 1. Each pair starts
    // its second window as the first ends, behind a trigger due 1023 cycles after its step,
    // so the second issues one cycle after the first unless its own due is later. TRIG_LATENCY
    // 0 there is never late although I > due.
    task test_trigger_late_edges();
      net_trigger_case_t cases[11] = '{
          '{NetArrival, 0},
          '{NetArrival - 1, 0},
          '{NetArrival + 1, 0},
          '{1023, 0},
          '{927, 1},
          '{1023, 0},
          '{928, 1},
          '{1023, 0},
          '{0, 1},
          '{1023, 0},
          '{300, 1}
      };
      int issue[$];
      bit late[$];
      int last_issue = -1;
      int last_start = 0;
      int late_count = 0;
      bit [31:0] value;
      fork
        watch_irq();
      join_none
      bring_up(1);
      irq_only(IrqTrigLate, net_quiet_from);
      net_group_late = -1;

      foreach (cases[i]) begin
        int t0;
        int due;
        int arrival;
        int cycle;
        if (cases[i].chained) begin
          wait_until(last_start + 1);
        end else begin
          if (i > 0) net_trigger_group_end(last_issue);
          next_window = vif.next_cycle + 40;
        end
        set_trig_latency(cases[i].latency);
        commit();
        void'(open_window(t0, 1));
        if (cases[i].chained) begin
          check(t0 == last_start + period, $sformatf("case %0d starts in %0d, not %0d", i, t0,
                                                     last_start + period));
        end
        due = t0 + period + cases[i].latency;
        arrival = t0 + period + release_delay + 18 + 3;
        cycle = due > arrival ? due : arrival;
        if (cycle <= last_issue) cycle = last_issue + 1;
        issue.push_back(cycle);
        late.push_back(cases[i].latency != 0 && cycle > due);
        if (late[i]) begin
          net_group_late = cycle;
          late_count++;
        end
        $display("TRIGGER case %0d: latency %0d, due %0d, arrival %0d, issue %0d, late %0d", i,
                 cases[i].latency, due, arrival, cycle, late[i]);
        last_issue = cycle;
        last_start = t0;
      end
      net_trigger_group_end(last_issue);
      wait_records(issue.size());
      if (apb.aborted) return;

      // Pin, records and counters
      check(obs_trig.size() == issue.size(), $sformatf("%0d triggers, expected %0d",
                                                       obs_trig.size(), issue.size()));
      foreach (issue[i]) begin
        bit [63:0] rec = net_record(i);
        if (i < obs_trig.size()) begin
          check(obs_trig[i] == issue[i], $sformatf("trigger %0d in cycle %0d, expected %0d", i,
                                                   obs_trig[i], issue[i]));
        end
        check(int'(rec[55:48]) == i && rec[56] && rec[58] && rec[59] == late[i], $sformatf(
              "record %0d of window %0d: decided %0d, trigger %0d, late %0d, expected late %0d",
              i, rec[55:48], rec[56], rec[58], rec[59], late[i]));
      end
      apb.get(counter_addr("TRIG_LATE"), value);
      check(value == late_count, $sformatf("TRIG_LATE %0d, expected %0d", value, late_count));
      apb.get(counter_addr("TRIGGERS"), value);
      check(value == issue.size(), $sformatf("TRIGGERS %0d, expected %0d", value, issue.size()));
      expect_zero = '{"TRIG_DROPPED", "RELEASE_MISS", "WIN_REFUSED"};
    endtask

    // ========================================================================
    // RECORD FIFO FULL
    // ========================================================================
    localparam int NetStalledWindows = 9;  // the ninth push meets eight records

    // Nine quiet one-step windows back to back behind TREADY low, which rises lead cycles
    // before the ninth push. With lead 0 the head leaves in the push cycle, and the push still
    // finds the FIFO full and is dropped. With lead 1 it is kept. Records then leave one per
    // cycle from the rise.
    task net_fifo_round(int lead);
      string what = $sformatf("TREADY rising %0d cycles before the ninth push", lead);
      int first = obs_rec.size();
      int seq = win_t0.size();
      int kept = lead > 0 ? NetStalledWindows : NetStalledWindows - 1;
      int pushes[$];
      int push;
      int from = net_quiet_from;
      bit [31:0] dropped_before;
      bit [31:0] dropped;

      apb.get(counter_addr("RECORDS_DROPPED"), dropped_before);
      sink.hold_until = 1 << 30;
      next_window = vif.next_cycle + 40;
      for (int w = 0; w < NetStalledWindows; w++) begin
        int t0;
        void'(open_window(t0, 1));
        pushes.push_back(quiet_push(t0, 1));
      end
      push = pushes[$];
      wait_until(push - 4);
      sink.hold_until = push - lead;
      wait_until(push + 12);

      check(obs_rec.size() == first + kept, $sformatf("%s: %0d records, expected %0d", what,
                                                      obs_rec.size() - first, kept));
      for (int k = 0; k < kept && first + k < obs_rec.size(); k++) begin
        bit [63:0] rec = net_record(first + k);
        check(obs_rec_cycle[first+k] == push - lead + k && int'(rec[55:48]) == seq + k,
              $sformatf("%s: record of window %0d taken in %0d, expected window %0d in %0d", what,
                        rec[55:48], obs_rec_cycle[first+k], seq + k, push - lead + k));
      end
      if (lead == 0) begin
        expect_irq(from, push + 1, 0, {what, ", REC_DROP before its set cycle"});
        expect_irq(push + 2, push + 11, 1, {what, ", REC_DROP from its set cycle"});
        apb.set(RegIrqStatus, 1 << IrqRecDrop);
        net_quiet_from = vif.cycle_now + 1;
      end else begin
        expect_irq(from, push + 11, 0, {what, ", no REC_DROP"});
        net_quiet_from = push + 12;
      end
      apb.get(counter_addr("RECORDS_DROPPED"), dropped);
      check(dropped == dropped_before + (lead == 0), $sformatf(
            "%s: RECORDS_DROPPED went from %0d to %0d", what, dropped_before, dropped));
      sink.hold_until = 0;
    endtask

    // Both sizes
    task test_record_full_push_and_pop();
      int t0;
      int push;
      int first;
      fork
        watch_irq();
      join_none
      bring_up(1);
      irq_only(IrqRecDrop, net_quiet_from);
      net_fifo_round(0);
      net_fifo_round(1);

      // A push into an empty FIFO is taken in the next cycle
      first = obs_rec.size();
      next_window = vif.next_cycle + 40;
      void'(open_window(t0, 1));
      push = quiet_push(t0, 1);
      wait_until(push + 8);
      check(obs_rec.size() == first + 1 && obs_rec_cycle[first] == push + 1, $sformatf(
            "record pushed in %0d into an empty FIFO taken in %0d, expected %0d", push,
            obs_rec.size() > first ? obs_rec_cycle[first] : -1, push + 1));
      expect_irq(net_quiet_from, push + 7, 0, "REC_DROP with the FIFO empty");
      expect_nonzero = '{"RECORDS_DROPPED"};
    endtask

    // ========================================================================
    // LOGIT AND CLASS SATURATION
    // ========================================================================
    localparam int NetFireAmp = 108;  // value 100, fires its layer 1 neuron alone

    // W3 rows of layer 2 neurons 0 to 3. Neurons 0 and 1 add +127 to class 1 and -128 to
    // class 0, neurons 2 and 3 the reverse, and neuron 0 also adds +127 to class 2. A spike adds
    // w << 6, so two spikes move a class by 16256 or -16384.
    task net_load_readout_rows();
      int ro_core = num_cores / 2;
      for (int k = 0; k < 4; k++) begin
        bit [31:0] words[4] = '{default: 0};
        bit err;
        words[0][7:0] = k < 2 ? 8'h80 : 8'h7F;
        words[0][15:8] = k < 2 ? 8'h7F : 8'h80;
        if (k == 0) words[0][23:16] = 8'h7F;
        apb.table_write(TblWeight, ro_core * 512 + num_channels() + k, words, 4, err);
        check(!err, $sformatf("readout row of layer 2 neuron %0d refused", k));
      end
    endtask

    // Three steps, each firing the layer 2 neurons of its mask through input 4k, which drives
    // layer 1 neuron 2k and so layer 2 neuron k
    function int net_fire_window(int masks[3]);
      int t0;
      int tag = open_window(t0, 3);
      for (int s = 0; s < 3; s++) begin
        int slot = 2;
        for (int k = 0; k < 4; k++) begin
          if (!masks[s][k]) continue;
          dig[4*k/ch_per_port].push(t0 + s * period + slot, hit_word(tag, 4 * k, s, NetFireAmp));
          slot++;
        end
      end
      next_window += 200;
      return t0;
    endfunction

    // Class values of lanes 0 to 2 in the readout report of a step
    function void net_expect_classes(int gsn, int values[3], string what);
      int k = step_index(gsn);
      string tokens[$];
      if (k < 0 || k >= hooks.ro_rows.size()) begin
        tb_error($sformatf("%s: no readout values of step %0d", what, gsn));
        return;
      end
      split(hooks.ro_rows[k], tokens);
      for (int l = 0; l < 3; l++) begin
        bit [15:0] seen = 16'(tokens[l].atohex());
        check(seen == 16'(values[l]), $sformatf("%s: class %0d of step %0d is %0d, expected %0d",
                                                what, l, gsn, $signed(seen), values[l]));
      end
    endfunction

    // Both sizes. The readout integrates in IF membrane mode, so a class value is the exact
    // sum of its spike contributions, saturated once per compare. Window P drives class 1 to
    // 32767 and class 0 to -32768, N the reverse, so the logit saturates both ways. C adds two
    // spikes of each sign to 32512 in its last step: the exact class 1 value 32384 wins argmax
    // over class 2 (24384), while a sum saturated event by event would leave 16383.
    task test_logit_saturation();
      int fire_pos[3] = '{3, 3, 3};
      int fire_neg[3] = '{12, 12, 12};
      int fire_mix[3] = '{3, 3, 15};
      bit [31:0] logit_rule = layer_cfg(0, 1) | RuleLogitCode << CfgRuleLsb;
      bit [31:0] argmax_rule = layer_cfg(0, 1) | RuleArgmaxCode << CfgRuleLsb;
      bit [15:0] thr[3] = '{16'h7FFF, 16'h8001, 16'h8000};
      bit [15:0] logit[3] = '{16'h7FFF, 16'h8000, 16'h8000};
      bit trig[3] = '{1, 0, 1};
      int t0[4];
      int first = obs_rec.size();

      wait_init();
      if (apb.aborted) return;
      load_channels();
      load_weights();
      net_load_readout_rows();
      set_front_end(3, period, hit_latency, release_delay);
      apb.set(RegRoCfg, logit_rule);
      apb.set(RegTrigLogitThr, thr[0]);
      commit();
      run_engine();
      next_window = vif.next_cycle + 32;

      t0[0] = net_fire_window(fire_pos);
      for (int w = 1; w < 4; w++) begin
        wait_until(t0[w-1] + 1);
        if (w < 3) apb.set(RegTrigLogitThr, thr[w]);
        else apb.set(RegRoCfg, argmax_rule);
        commit();
        if (w == 3) t0[w] = net_fire_window(fire_mix);
        else t0[w] = net_fire_window(fire_neg);
      end
      wait_records(first + 4);
      if (apb.aborted) return;

      // Records at the pins
      for (int w = 0; w < 3; w++) begin
        bit [63:0] rec = net_record(first + w);
        check(rec[15:0] == logit[w] && rec[63] && rec[56] && rec[58] == trig[w] &&
              rec[23:16] == 2, $sformatf(
              "window %0d: logit 0x%04h, flags %0d%0d%0d, step %0d, expected 0x%04h, 11%0d and 2",
              w, rec[15:0], rec[63], rec[56], rec[58], rec[23:16], logit[w], trig[w]));
      end
      begin
        bit [63:0] rec = net_record(first + 3);
        check(rec[15:0] == 1 && !rec[63] && rec[56] && rec[58], $sformatf(
              "window 3: class %0d, logit flag %0d, decided %0d, trigger %0d, expected class 1",
              rec[15:0], rec[63], rec[56], rec[58]));
      end
      wait_cycles(20);
      check(obs_trig.size() == 3, $sformatf("%0d triggers, expected 3", obs_trig.size()));

      // Class values of the last steps, and of P before its saturation
      net_expect_classes(1, '{-32768, 32512, 16256}, "P");
      net_expect_classes(2, '{-32768, 32767, 24384}, "P");
      net_expect_classes(5, '{32767, -32768, 0}, "N");
      net_expect_classes(11, '{-32768, 32384, 24384}, "C");
    endtask

    // ========================================================================
    // MASKED HITS OF A WINDOW
    // ========================================================================
    localparam int NetMaskedRate = 88;  // hits per port and step, below P - 5

    // Every channel is disabled, so every hit ends MASKED. Each port sends its hits at one
    // per cycle from the second cycle of the step, cycling through its channels with a new
    // amplitude on every round, and the first hit of a channel changes its amplitude from step
    // to step, so no hit is a duplicate and no channel becomes stuck.
    function void net_masked_window(int total, int steps);
      int t0;
      int tag = open_window(t0, steps);
      int left = total;
      for (int s = 0; s < steps; s++) begin
        for (int n = 0; n < NetMaskedRate; n++) begin
          for (int p = 0; p < num_ports && left > 0; p++) begin
            int amp = 20 + (n / ch_per_port + s) % 200;
            dig[p].push(t0 + s * period + 2 + n,
                        hit_word(tag, p * ch_per_port + n % ch_per_port, s, amp));
            left--;
          end
        end
      end
    endfunction

    // Both sizes. Windows of 4094, 4095, 4096 and 5000 masked hits, each of the length it
    // needs, must show 4094 and then 4095 in the record, while MASKED counts every hit.
    task test_masked_hits_saturate();
      int totals[4] = '{4094, 4095, 4096, 5000};
      int first;
      int sum = 0;
      bit [31:0] masked;
      for (int ch = 0; ch < 256; ch++) chan_enable[ch] = 0;
      bring_up(1);
      first = obs_rec.size();
      foreach (totals[w]) begin
        int steps = (totals[w] + NetMaskedRate * num_ports - 1) / (NetMaskedRate * num_ports);
        if (w > 0) wait_until(last_t0() + 1);
        apb.set(RegWinLength, steps);
        commit();
        net_masked_window(totals[w], steps);
        next_window += 100;
        sum += totals[w];
      end
      wait_records(first + $size(totals), 40000);
      if (apb.aborted) return;
      foreach (totals[w]) begin
        bit [63:0] rec = net_record(first + w);
        int expected = totals[w] > 4095 ? 4095 : totals[w];
        check(int'(rec[47:36]) == expected && rec[35:24] == 0, $sformatf(
              "window %0d with %0d masked hits shows %0d masked and %0d shed, expected %0d", w,
              totals[w], rec[47:36], rec[35:24], expected));
      end
      wait_cycles(20);
      apb.get(counter_addr("MASKED"), masked);
      check(masked == sum, $sformatf("MASKED %0d, expected %0d", masked, sum));
      expect_zero = '{"BINNED", "REJ_DUPLICATE", "REJ_THRESHOLD", "REJ_TIMESTAMP", "WIN_REFUSED"};
    endtask

    // ========================================================================
    // TRIGGER QUEUE AT ITS DEPTH
    // ========================================================================
    localparam int NetQueueWindows = 40;
    localparam int NetQueuePeriod = 72;

    // Both sizes. Quiet one-step windows run back to back at P = 72, HIT_LATENCY 0, the
    // RELEASE_DELAY minimum and TRIG_LATENCY 1023, so every trigger arrives in
    // T_end + RELEASE_DELAY + 21 and issues at its due cycle T_end + 1023. That keeps 14
    // triggers pending at once at the small size, the limit of the queue, and 10 at full size.
    task test_trigger_queue_depth();
      int issue[$];
      int arrival[$];
      int most = 0;
      int expected_most;
      int first;
      bit [31:0] value;
      short_period_bring_up(1, NetQueuePeriod, 0, release_minimum(0));
      set_trig_latency(1023);
      commit();
      first = obs_rec.size();
      for (int w = 0; w < NetQueueWindows; w++) begin
        int t0;
        void'(open_window(t0, 1));
        arrival.push_back(t0 + period + release_delay + 21);
        issue.push_back(t0 + period + 1023);
      end
      expected_most = (1023 - release_delay - 21) / period + 1;

      // Pending triggers at every arrival, both ends included
      foreach (arrival[i]) begin
        int pending = 0;
        foreach (issue[j]) if (arrival[j] <= arrival[i] && issue[j] >= arrival[i]) pending++;
        if (pending > most) most = pending;
      end
      check(most == expected_most, $sformatf("at most %0d triggers pending, planned %0d", most,
                                             expected_most));
      $display("TRIGGER QUEUE %0d triggers pending at most", most);

      wait_until(issue[$] + 10);
      wait_records(first + NetQueueWindows);
      if (apb.aborted) return;
      check(obs_trig.size() == issue.size(), $sformatf("%0d triggers, expected %0d",
                                                       obs_trig.size(), issue.size()));
      foreach (issue[i]) begin
        bit [63:0] rec = net_record(first + i);
        if (i < obs_trig.size()) begin
          check(obs_trig[i] == issue[i], $sformatf("trigger %0d in cycle %0d, expected %0d", i,
                                                   obs_trig[i], issue[i]));
        end
        check(rec[58] && !rec[59], $sformatf("record %0d: trigger %0d, late %0d, expected 1 and 0",
                                             i, rec[58], rec[59]));
      end
      apb.get(RegIrqStatus, value);
      check(!value[IrqTrigDrop] && !value[IrqTrigLate], $sformatf(
            "IRQ_STATUS 0x%03h shows TRIG_DROP or TRIG_LATE", value));
      expect_zero = '{"TRIG_DROPPED", "TRIG_LATE", "RELEASE_MISS", "WIN_REFUSED"};
    endtask

    // ========================================================================
    // SHED HITS OF A WINDOW
    // ========================================================================
    localparam int NetShedPeriod = 200;
    localparam int NetShedLength = 20;
    localparam int NetShedChannels = 46;  // per port, so 21 steps of a lane fit its pool
    localparam int NetShedPileup = 4;
    localparam int NetShedKept = 40;  // SHED_INPUTS

    // Every port hits its first 46 channels four times per step at one hit per cycle, with
    // amplitudes that change from hit to hit and from step to step
    function void net_pileup_step(int tag, int t0, int step);
      for (int p = 0; p < num_ports; p++) begin
        int slot = t0 + step * NetShedPeriod + 2;
        for (int i = 0; i < NetShedChannels; i++) begin
          for (int k = 0; k < NetShedPileup; k++) begin
            int amp = 15 + k + (i + step) % 4;
            dig[p].push(slot, hit_word(tag, p * ch_per_port + i, step, amp));
            slot++;
          end
        end
      end
    endfunction

    // Full size. Window A of one step at RELEASE_DELAY 4095 and P = 200 is followed back to
    // back by 20 steps at 384, and the first 18 share the release of A, so A and the first
    // steps of B run in shed mode. Layer 1 never fires, so a shed step keeps 40 inputs of
    // four hits and sheds the other 576 of its 736. B sheds well over 4095 hits, which its
    // record must show as 4095.
    task test_shed_hits_saturate();
      int inputs = NetShedChannels * num_ports;
      int hits = inputs * NetShedPileup;
      int shed_a = 0;
      int shed_b = 0;
      int shed_steps = 0;
      int t0;
      int tag;
      int first;
      bit [63:0] rec;
      bit [31:0] value;
      bring_up(1, NetShedPeriod);
      apb.set(RegL1Thr, 32767);
      apb.set(RegShedInputs, NetShedKept);
      apb.set(RegReleaseDelay, 4095);
      commit();
      first = obs_rec.size();
      tag = net_open(t0, 1, 4095);
      net_pileup_step(tag, t0, 0);
      wait_until(t0 + 1);
      apb.set(RegWinLength, NetShedLength);
      apb.set(RegReleaseDelay, release_delay);
      commit();
      tag = net_open(t0, NetShedLength, release_delay);
      for (int s = 0; s < NetShedLength; s++) net_pileup_step(tag, t0, s);
      wait_records(first + 2, 40000);
      if (apb.aborted) return;
      net_check_schedule("shed hits");

      // Kept inputs and shed hits of every step
      foreach (net_release[g]) begin
        int k = step_index(g);
        int kept;
        if (k < 0) continue;
        kept = hooks.step_shed[k] ? NetShedKept : inputs;
        check(hooks.step_counts[k][0] == kept, $sformatf(
              "shed hits: step %0d keeps %0d input events with shed flag %0d, expected %0d", g,
              hooks.step_counts[k][0], hooks.step_shed[k], kept));
        if (!hooks.step_shed[k]) continue;
        shed_steps++;
        if (g == 0) shed_a += hits - NetShedPileup * kept;
        else shed_b += hits - NetShedPileup * kept;
      end
      check(shed_a > 0 && shed_b > 4095, $sformatf(
            "A sheds %0d hits and B %0d, planned above 0 and 4095", shed_a, shed_b));
      $display("SHED HITS A %0d, B %0d in %0d shed steps", shed_a, shed_b, shed_steps);
      rec = net_record(first);
      check(rec[60] && int'(rec[35:24]) == shed_a, $sformatf(
            "record of A: degraded %0d with %0d shed hits, expected %0d", rec[60], rec[35:24],
            shed_a));
      rec = net_record(first + 1);
      check(rec[60] && rec[35:24] == 4095, $sformatf(
            "record of B: degraded %0d with %0d shed hits, expected 4095", rec[60], rec[35:24]));
      wait_cycles(20);
      apb.get(counter_addr("SHED"), value);
      check(value == shed_a + shed_b, $sformatf("SHED %0d, expected %0d", value, shed_a + shed_b));
      apb.get(counter_addr("SHED_STEPS"), value);
      check(value == shed_steps, $sformatf("SHED_STEPS %0d, expected %0d", value, shed_steps));
      expect_zero = '{"RELEASE_MISS", "POOL_STALL", "MASKED", "REJ_DUPLICATE", "REJ_THRESHOLD"};
    endtask
