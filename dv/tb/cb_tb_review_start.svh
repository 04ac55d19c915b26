    // ========================================================================
    // START, EOS AND WINDOW_OPEN AT THEIR EDGE CYCLES
    // ========================================================================
    localparam int ReviewLength = 3;
    localparam int ReviewGap = 100;  // quiet cycles between unrelated windows
    localparam int ReviewAmp = 100;
    localparam int ReviewChannel = 3;  // channel within its port for the T0 hits

    typedef struct {
      int t0;
      int tag;
      int last;
      bit eos;
      string what;
    } review_window_t;

    review_window_t review_windows[$];
    string review_lines[$];  // stimulus log lines the test must find
    string review_lines_what[$];
    int review_tag;

    function int review_next_tag();
      review_tag = (review_tag + 1) % (1 << TagW);
      return review_tag;
    endfunction

    function void review_log(string line, string what);
      review_lines.push_back(line);
      review_lines_what.push_back(what);
    endfunction

    // Window whose start is decided in t0, with the last step and eos flag its record must show
    function void review_start(int t0, int tag, int last, bit eos, string what,
                               int step_period = period);
      review_window_t entry;
      timing.tag = tag;
      void'(timing.start_in(t0));
      entry.t0 = t0;
      entry.tag = tag;
      entry.last = last;
      entry.eos = eos;
      entry.what = what;
      review_windows.push_back(entry);
      review_log($sformatf("WS %0d %0d", t0 - 1, tag), what);
      if (t0 + (last + 1) * step_period + hit_latency > stim_end)
        stim_end = t0 + (last + 1) * step_period + hit_latency;
    endfunction

    // eos acting in the given cycle
    function void review_eos(int cycle, string what);
      timing.eos_in(cycle);
      review_log($sformatf("EOS %0d", cycle - 1), what);
    endfunction

    function void review_hit(int port, int cycle, bit [31:0] word, string what);
      dig[port].push(cycle, word);
      review_log($sformatf("HIT %0d %0d %08h", cycle, port, word), what);
    endfunction

    // The same word in T0 and in T0 + 1 on the first and the last port
    function void review_hit_pair(int t0, int tag, int amp, string what);
      for (int k = 0; k < 2; k++) begin
        int port = (k == 0) ? 0 : num_ports - 1;
        bit [31:0] word = hit_word(tag, port * ch_per_port + ReviewChannel, 0, amp);
        review_hit(port, t0, word, {what, ", hit in T0"});
        review_hit(port, t0 + 1, word, {what, ", hit in T0 + 1"});
      end
    endfunction

    // Shower hits of the given steps, each from the second cycle of its step to the one before
    // its end
    function void review_showers(int t0, int tag, int steps);
      shower.centre = (shower.centre + 53) % num_channels();
      for (int s = 0; s < steps; s++) begin
        hit_t hits[$];
        shower.step_hits(s, ReviewLength, hits);
        for (int p = 0; p < num_ports; p++) begin
          int offsets[$];
          int count = 0;
          foreach (hits[i]) begin
            if (hits[i].port == p) offsets.push_back(1 + $urandom_range(period - 3));
          end
          offsets.sort();
          foreach (hits[i]) begin
            if (hits[i].port == p) begin
              dig[p].push(t0 + s * period + offsets[count],
                          hit_word(tag, hits[i].channel, hits[i].ts, hits[i].amp));
              count++;
            end
          end
        end
      end
    endfunction

    // STATUS read with its first access in the given cycle
    task review_status(int cycle, bit open, string what);
      bit [31:0] status;
      bit err;
      check(vif.next_cycle <= cycle - 1, $sformatf(
            "%s: STATUS read for cycle %0d scheduled too late", what, cycle));
      wait_until(cycle - 1);
      apb.immediate = 1;
      apb.read(RegStatus, status, err);
      check(!err && vif.cycle_now == cycle + 1, $sformatf(
            "%s: STATUS read for cycle %0d completed in cycle %0d", what, cycle, vif.cycle_now));
      check(status[StatWindowOpen] == open, $sformatf(
            "%s: WINDOW_OPEN %0d with the first access in cycle %0d, expected %0d", what,
            status[StatWindowOpen], cycle, open));
      review_log($sformatf("APB %0d R %04h", cycle + 1, RegStatus), what);
      $display("EDGE %s: STATUS first access %0d, WINDOW_OPEN %0d, expected %0d", what, cycle,
               status[StatWindowOpen], open);
    endtask

    task review_counters(output longint unsigned values[string]);
      string names[4] = '{"ACCEPTED", "REJ_TIMESTAMP", "REJ_DUPLICATE", "BINNED"};
      foreach (names[i]) begin
        bit [31:0] value;
        apb.get(counter_addr(names[i]), value);
        values[names[i]] = value;
      end
    endtask

    // Each pair adds two hits per port, one REJ_TIMESTAMP and one binned
    function void review_counter_checks(longint unsigned counts_before[string],
                                        longint unsigned counts_after[string], string what);
      longint unsigned wanted[string];
      wanted["ACCEPTED"] = 4;
      wanted["REJ_TIMESTAMP"] = 2;
      wanted["REJ_DUPLICATE"] = 0;
      wanted["BINNED"] = 2;
      foreach (wanted[name]) begin
        longint unsigned rise = counts_after[name] - counts_before[name];
        check(rise == wanted[name], $sformatf(
              "%s: %s rose by %0d, expected %0d", what, name, rise, wanted[name]));
      end
      $display("EDGE %s: ACCEPTED +%0d REJ_TIMESTAMP +%0d REJ_DUPLICATE +%0d BINNED +%0d", what,
               counts_after["ACCEPTED"] - counts_before["ACCEPTED"],
               counts_after["REJ_TIMESTAMP"] - counts_before["REJ_TIMESTAMP"],
               counts_after["REJ_DUPLICATE"] - counts_before["REJ_DUPLICATE"],
               counts_after["BINNED"] - counts_before["BINNED"]);
    endfunction

    // ========================================================================
    // CHECKS
    // ========================================================================
    // A log line matches when it equals the wanted text or goes on after a space
    function bit review_logged(string wanted);
      string prefix = {wanted, " "};
      foreach (stim_lines[i]) begin
        string line = {stim_lines[i], " "};
        if (line.len() >= prefix.len() && line.substr(0, prefix.len() - 1) == prefix) return 1;
      end
      return 0;
    endfunction

    function void review_log_checks();
      foreach (review_lines[i]) begin
        check(review_logged(review_lines[i]), $sformatf(
              "%s: '%s' not in the stimulus log", review_lines_what[i], review_lines[i]));
      end
    endfunction

    // Every start is accepted, so record k belongs to window k
    function void review_record_checks();
      check(obs_rec.size() == review_windows.size(), $sformatf(
            "%0d records for %0d windows", obs_rec.size(), review_windows.size()));
      foreach (review_windows[k]) begin
        bit [63:0] rec;
        review_window_t entry = review_windows[k];
        if (k >= obs_rec.size()) break;
        void'($sscanf(obs_rec[k], "%h", rec));
        check(rec[55:48] == 8'(k) && rec[23:16] == 8'(entry.last) && rec[62] == entry.eos &&
              rec[56], $sformatf(
              "%s: record %0d has window %0d, decision step %0d, eos %0d, decided %0d, expected window %0d, step %0d, eos %0d",
              entry.what, k, rec[55:48], rec[23:16], rec[62], rec[56], k, entry.last, entry.eos
              ));
        $display("EDGE %s: record window %0d, last step %0d, bit 62 %0d", entry.what,
                 rec[55:48], rec[23:16], rec[62]);
      end
    endfunction

    function void review_window_counts();
      int steps = 0;
      foreach (review_windows[k]) steps += review_windows[k].last + 1;
      check(obs_cnt["WIN_OPENED"] == review_windows.size() && obs_cnt["WIN_REFUSED"] == 0 &&
            obs_cnt["STEPS"] == steps, $sformatf(
            "WIN_OPENED %0d WIN_REFUSED %0d STEPS %0d, expected %0d, 0 and %0d",
            obs_cnt["WIN_OPENED"], obs_cnt["WIN_REFUSED"], obs_cnt["STEPS"],
            review_windows.size(), steps));
    endfunction

    // ========================================================================
    // HITS IN T0, EOS WITH A START AT T_END(L), WINDOW_OPEN
    // ========================================================================
    // LENGTH 3 at P = 96 on one parameter set. Windows A to D carry no hits but the pairs of C
    // and D, so the counters show the outcome of each pair. A hit with the new tag in T0 finds
    // no window with that tag (C) or the closed window A (D), and either way ends as
    // REJ_TIMESTAMP. The same word one cycle later is binned, so a T0 hit taken by the new
    // window would show up as a duplicate.
    task test_review_start_edges();
      longint unsigned counts_before[string];
      longint unsigned counts_after[string];
      int t_a;
      int t_b;
      int t_c;
      int t_d;
      int t_e;
      int t_f;
      int t_g;
      int t_h;
      int t_i;
      int t_j;
      int t_k;
      int t_l;
      int tag;
      int tag_a;
      bring_up(ReviewLength);
      shower.kind = ShowerNarrow;
      review_counters(counts_before);

      // WINDOW_OPEN around A and B, C back to back with B
      t_a = vif.next_cycle + 16;
      tag_a = review_next_tag();
      review_start(t_a, tag_a, 2, 0, "A");
      t_b = t_a + ReviewLength * period + ReviewGap;
      review_start(t_b, review_next_tag(), 2, 0, "B");
      t_c = t_b + ReviewLength * period;
      tag = review_next_tag();
      review_start(t_c, tag, 2, 0, "C, unused tag");
      review_hit_pair(t_c, tag, ReviewAmp, "C, unused tag");
      review_status(t_a, 0, "A, T0");
      review_status(t_a + ReviewLength * period - 1, 1, "A, T_end(2) - 1");
      review_status(t_b + 1, 1, "B, T0 + 1");
      review_status(t_c, 0, "B, T_end(2), and T0 of C");
      wait_records(3);
      wait_cycles(16);
      review_counters(counts_after);
      review_counter_checks(counts_before, counts_after, "C, unused tag");

      // The tag of A again
      counts_before = counts_after;
      t_d = vif.next_cycle + 16;
      review_start(t_d, tag_a, 2, 0, "D, tag of the closed window A");
      review_hit_pair(t_d, tag_a, ReviewAmp + 1, "D, tag of the closed window A");
      wait_records(4);
      wait_cycles(16);
      review_counters(counts_after);
      review_counter_checks(counts_before, counts_after, "D, tag of the closed window A");

      // eos and start pins in T_end(2) - 1 of E, so F ends after its step 0
      t_e = vif.next_cycle + 16;
      tag = review_next_tag();
      review_start(t_e, tag, 2, 0, "E, ended by LENGTH as eos and F act");
      review_showers(t_e, tag, 3);
      t_f = t_e + ReviewLength * period;
      tag = review_next_tag();
      review_start(t_f, tag, 0, 1, "F, started with the eos at the end of E");
      review_eos(t_f, "F, eos pin with the start pin");
      review_showers(t_f, tag, 1);

      // eos one cycle earlier belongs to G, and H runs its whole length
      t_g = t_f + period + ReviewGap;
      tag = review_next_tag();
      review_start(t_g, tag, 2, 1, "G, eos in its last cycle");
      review_eos(t_g + ReviewLength * period - 1, "G, eos pin one before the start pin");
      review_showers(t_g, tag, 3);
      t_h = t_g + ReviewLength * period;
      tag = review_next_tag();
      review_start(t_h, tag, 2, 0, "H, started after the eos of G");
      review_showers(t_h, tag, 3);

      // I closed by eos in step 0, then eos and start pins again in T_end(0) - 1
      t_i = t_h + ReviewLength * period + ReviewGap;
      tag = review_next_tag();
      review_start(t_i, tag, 0, 1, "I, closed by eos in step 0");
      review_eos(t_i + 10, "I, eos in step 0");
      review_showers(t_i, tag, 1);
      t_j = t_i + period;
      tag = review_next_tag();
      review_start(t_j, tag, 0, 1, "J, started with the eos at the end of I");
      review_eos(t_j, "J, eos pin with the start pin");
      review_showers(t_j, tag, 1);

      // eos acting in T_end(2) of K with no start is dropped, and L runs its whole length
      t_k = t_j + period + ReviewGap;
      tag = review_next_tag();
      review_start(t_k, tag, 2, 0, "K, eos acting at its end");
      review_eos(t_k + ReviewLength * period, "K, eos pin in its last cycle");
      review_showers(t_k, tag, 3);
      t_l = t_k + ReviewLength * period + 20;
      tag = review_next_tag();
      review_start(t_l, tag, 2, 0, "L, after the dropped eos");
      review_showers(t_l, tag, 3);

      review_status(t_f + 1, 1, "F, T0 + 1");
      review_status(t_f + period, 0, "F, T_end(0)");
      review_status(t_g + ReviewLength * period - 1, 1, "G, T_end(2) - 1 with eos acting");
      review_status(t_h + ReviewLength * period, 0, "H, T_end(2)");
      review_status(t_i + period - 1, 1, "I, T_end(0) - 1");
      review_status(t_j + period, 0, "J, T_end(0)");
      review_status(t_k + ReviewLength * period, 0, "K, T_end(2) with eos acting");
      review_status(t_l + 1, 1, "L, T0 + 1");

      drain();
      read_counters();
      review_log_checks();
      review_record_checks();
      review_window_counts();
    endtask

    // ========================================================================
    // PARAMETER ENTRY FREE CYCLE
    // ========================================================================
    // Set X has P = 96 and one step, set Y P = 200 and two steps, both with the reset caps
    // (cost 82). The probe set is Y with SHED_INPUTS 58 (cost 100), so its COMMIT is refused
    // exactly while an entry of X counts as allocated. Each round opens a quiet window on a
    // new entry of X, whose record is pushed in p = T0 + 96 + RELEASE_DELAY + 18 + 3, and a
    // window on a new entry of Y in T1. T1 lies before p, or EntryNewerGap cycles after it,
    // and each round probes the edge max(p, T1).
    localparam int EntryShortPeriod = 96;
    localparam int EntryLongPeriod = 200;
    localparam int EntryLongSteps = 2;
    localparam int EntryResetInputs = 40;
    localparam int EntryProbeInputs = 58;
    localparam int EntryNewerGap = 50;
    localparam int EntryQuietCycles = 18;

    typedef enum int {
      EntryCommit,  // COMMIT of the probe set, setup cycle at the edge plus offset
      EntryRead,  // STATUS read, first access at the edge plus offset
      EntryShadowCommit  // probe shadow written in T1, COMMIT with setup T1 + 1
    } entry_probe_e;

    int entry_pushes[$];  // planned push of each X window
    int entry_x_t0[$];

    task entry_commit_at(int setup, bit refused, string what);
      bit [31:0] status;
      bit err;
      check(vif.next_cycle <= setup, $sformatf(
            "%s: COMMIT for setup cycle %0d scheduled too late", what, setup));
      wait_until(setup);
      apb.immediate = 1;
      apb.write(RegCommit, 1, err);
      check(vif.cycle_now == setup + 1, $sformatf(
            "%s: COMMIT with setup cycle %0d completed in cycle %0d", what, setup,
            vif.cycle_now));
      check(err == refused, $sformatf(
            "%s: COMMIT with setup cycle %0d PSLVERR %0d, expected %0d", what, setup, err,
            refused));
      review_log($sformatf("APB %0d W %04h %08h %0d", setup + 1, RegCommit, 1, refused), what);
      apb.get(RegStatus, status);
      check(status[StatCommitPending] == !refused, $sformatf(
            "%s: COMMIT_PENDING %0d after the COMMIT", what, status[StatCommitPending]));
      $display("ENTRY %s: COMMIT setup %0d, PSLVERR %0d, expected %0d", what, setup, err,
               refused);
    endtask

    task entry_status_at(int cycle, int used, string what);
      bit [31:0] status;
      bit err;
      check(vif.next_cycle <= cycle - 1, $sformatf(
            "%s: STATUS read for cycle %0d scheduled too late", what, cycle));
      wait_until(cycle - 1);
      apb.immediate = 1;
      apb.read(RegStatus, status, err);
      check(!err && vif.cycle_now == cycle + 1, $sformatf(
            "%s: STATUS read for cycle %0d completed in cycle %0d", what, cycle, vif.cycle_now));
      check(int'(status[18:16]) == used, $sformatf(
            "%s: PQ_USED %0d with the first access in cycle %0d, expected %0d", what,
            status[18:16], cycle, used));
      review_log($sformatf("APB %0d R %04h", cycle + 1, RegStatus), what);
      $display("ENTRY %s: STATUS first access %0d, PQ_USED %0d, expected %0d", what, cycle,
               status[18:16], used);
    endtask

    task entry_round(bit newer_late, entry_probe_e probe, int offset, int expected,
                     string what);
      int t0;
      int push;
      int t1;
      int edge_cycle;
      int windows = review_windows.size();

      apb.set(RegWinLength, 1);
      apb.set(RegStepPeriod, EntryShortPeriod);
      commit();
      t0 = vif.next_cycle + 8;
      review_start(t0, review_next_tag(), 0, 0, {what, ", window on X"}, EntryShortPeriod);
      push = t0 + EntryShortPeriod + release_delay + EntryQuietCycles + 3;
      entry_pushes.push_back(push);
      entry_x_t0.push_back(t0);
      t1 = newer_late ? push + EntryNewerGap : t0 + EntryShortPeriod;
      edge_cycle = newer_late ? t1 : push;

      // Y once the start of X has taken its COMMIT
      wait_until(t0 + 2);
      apb.set(RegWinLength, EntryLongSteps);
      apb.set(RegStepPeriod, EntryLongPeriod);
      commit();
      check(vif.next_cycle < t1 - 1, $sformatf(
            "%s: COMMIT of Y done in cycle %0d, start cycle %0d", what, vif.cycle_now, t1));
      review_start(t1, review_next_tag(), EntryLongSteps - 1, 0, {what, ", window on Y"},
                   EntryLongPeriod);

      case (probe)
        EntryCommit: begin
          wait_until(t1 + 2);
          apb.set(RegShedInputs, EntryProbeInputs);
          entry_commit_at(edge_cycle + offset, expected != 0, what);
        end
        EntryRead: begin
          if (newer_late) entry_status_at(push + 1, 1, "PQ_USED in p + 1, X newest");
          else if (offset == 0) entry_status_at(t1, 1, "PQ_USED in T1, X");
          else entry_status_at(t1 + 1, 2, "PQ_USED in T1 + 1, X and Y");
          entry_status_at(edge_cycle + offset, expected, what);
        end
        default: begin
          write_at(t1, RegShedInputs, EntryProbeInputs);
          review_log($sformatf("APB %0d W %04h %08h 0", t1, RegShedInputs, EntryProbeInputs),
                     what);
          entry_commit_at(t1 + 1, expected != 0, what);
        end
      endcase

      // The reset caps again, which also withdraws an accepted probe COMMIT
      apb.set(RegShedInputs, EntryResetInputs);
      wait_records(windows + 2);
      wait_cycles(8);
    endtask

    // The push cycle of each X window from its step, and the record one cycle later on the
    // stream
    function void entry_push_checks();
      int x = 0;
      int gsn = 0;
      foreach (review_windows[k]) begin
        if (review_windows[k].last == 0) begin
          int index = step_index(gsn);
          if (index < 0) begin
            tb_error($sformatf("%s: step %0d did not run", review_windows[k].what, gsn));
          end else begin
            int start = entry_x_t0[x] + EntryShortPeriod + release_delay;
            int push = hooks.step_start[index] + hooks.step_cycles[index] + 3;
            check(hooks.step_start[index] == start &&
                  hooks.step_cycles[index] == EntryQuietCycles && push == entry_pushes[x],
                  $sformatf(
                  "%s: step S %0d D %0d, planned S %0d D %0d with the push in cycle %0d",
                  review_windows[k].what, hooks.step_start[index], hooks.step_cycles[index],
                  start, EntryQuietCycles, entry_pushes[x]));
            if (k < obs_rec_cycle.size())
              check(obs_rec_cycle[k] == entry_pushes[x] + 1, $sformatf(
                    "%s: record taken in cycle %0d, pushed in %0d", review_windows[k].what,
                    obs_rec_cycle[k], entry_pushes[x]));
          end
          x++;
        end
        gsn += review_windows[k].last + 1;
      end
    endfunction

    // Refused and accepted COMMIT, and PQ_USED, on each side of max(p, T1)
    task test_review_entry_free_edges();
      bring_up(1, EntryShortPeriod);

      // T1 before p
      entry_round(0, EntryCommit, 0, 1, "COMMIT decided in p, X allocated");
      entry_round(0, EntryCommit, 1, 0, "COMMIT decided in p + 1, X freed");
      entry_round(0, EntryRead, 0, 2, "PQ_USED in p, X and Y");
      entry_round(0, EntryRead, 1, 1, "PQ_USED in p + 1, Y");

      // T1 after p. A COMMIT decided in T1 sees the shadows that the start takes, so no probe
      // set can tell the two sides of T1 apart there, and PQ_USED stays 1 because Y counts
      // from T1 + 1 as X stops.
      entry_round(1, EntryRead, 0, 1, "PQ_USED in T1, X");
      entry_round(1, EntryRead, 1, 1, "PQ_USED in T1 + 1, Y");
      entry_round(1, EntryShadowCommit, 0, 0, "COMMIT decided in T1 + 1, X freed");

      drain();
      read_counters();
      review_log_checks();
      review_record_checks();
      review_window_counts();
      entry_push_checks();
    endtask
