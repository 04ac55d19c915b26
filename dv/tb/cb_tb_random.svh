    // ========================================================================
    // RANDOM TRAFFIC
    // ========================================================================
    bit random_busy;  // the test is still queueing windows
    bit reader_on;  // background APB reads allowed
    int random_reads;
    int random_extra[4];  // reserved timestamp bits, stale step, unknown tag, late straggler
    int random_stalls;  // TREADY hold stretches
    int random_refused;  // starts met by PAUSE
    bit sink_held;  // TREADY held until the reset
    int random_latency_max;  // longest HIT_LATENCY since the reset

    // Front end, caps, masks and decision settings drawn from the seed
    task random_settings();
      int caps;
      int shed_inputs = 16 + int'($urandom_range(24));
      int shed_spikes1 = 4 + int'($urandom_range(12));
      int shed_spikes2 = 2 + int'($urandom_range(6));
      int rule = int'($urandom_range(3));
      bit spike_mode = $urandom_range(1);
      caps = 18 + shed_inputs + shed_spikes1 + shed_spikes2;
      period = (caps < 72 ? 72 : caps + 1) + int'($urandom_range(48));
      hit_latency = 24 + int'($urandom_range(136));
      random_latency_max = hit_latency;
      release_delay = random_release_delay();
      jitter = int'($urandom_range(hit_latency + 24));
      set_front_end(2 + int'($urandom_range(14)), period, hit_latency, release_delay);
      apb.set(RegShedInputs, shed_inputs);
      apb.set(RegShedSpikes1, shed_spikes1);
      apb.set(RegShedSpikes2, shed_spikes2);
      apb.set(RegL1Thr, 500 + int'($urandom_range(1000)));
      apb.set(RegL2Thr, 500 + int'($urandom_range(1000)));
      set_readout(rule, spike_mode, spike_mode ? 1 + int'($urandom_range(3)) :
                  'h0800 + int'($urandom_range('h1000)));
      if (rule == RuleLogitCode) apb.set(RegTrigLogitThr, int'($urandom_range('h0800)));
      apb.set(RegTrigClassMask, $urandom_range('hFFFF));
      set_trig_latency($urandom_range(1) ? 0 : 16 + int'($urandom_range(400)));
      apb.set(RegMaskCfg, 8 + $urandom_range(40) | (1 + $urandom_range(7)) << 8 |
              (3 + $urandom_range(29)) << 16);
      apb.set(RegReleaseSteps, 8 + $urandom_range(120));
      commit();
      $display("RANDOM length %0d period %0d hit_latency %0d release_delay %0d jitter %0d%s",
               length, period, hit_latency, release_delay, jitter,
               $sformatf(" rule %0d%s", rule, spike_mode ? " spike mode" : ""));
    endtask

    // The HL_eff minimum, taken as if the longest earlier HIT_LATENCY had ended one step before
    function int random_release_delay();
      int latency = hit_latency;
      if (random_latency_max - 3 > latency) latency = random_latency_max - 3;
      if (hit_latency > random_latency_max) random_latency_max = hit_latency;
      return release_minimum(latency) + int'($urandom_range(96));
    endfunction

    // Noise of the digitizers, redrawn after every reset
    function void random_noise();
      shower.noise_permille = 5 + int'($urandom_range(35));
      shower.malformed_permille = 20 + int'($urandom_range(130));
      shower.hot.delete();
      shower.stuck.delete();
      repeat ($urandom_range(3)) shower.hot.push_back(int'($urandom_range(num_channels() - 1)));
      repeat ($urandom_range(2)) shower.stuck.push_back(int'($urandom_range(num_channels() - 1)));
      shower.stuck_amp = 40 + int'($urandom_range(150));
    endfunction

    // The default caps need the default period until the drawn settings are written
    task random_bring_up();
      bring_up(16, 96);
      random_settings();
      random_noise();
      reader_on = 1;
    endtask

    // One malformed word the shower generator does not make
    function bit [31:0] random_malformed(int tag, int step, int port);
      int channel = port * ch_per_port + int'($urandom_range(ch_per_port - 1));
      int amp = 20 + int'($urandom_range(200));
      int kind = int'($urandom_range(2));
      random_extra[kind]++;
      case (kind)
        0: return hit_word(tag, channel, step | (1 + int'($urandom_range(2))) << 8, amp);
        1: return hit_word(tag, channel, step < 2 ? 0 : step - 2, amp);
        default: return hit_word((tag + 16) % 32, channel, step, amp);
      endcase
    endfunction

    // Each port draws its own arrival pattern per step: spread over the allowance, a burst at
    // the step start that leans on hit_ready, or a stream with short hit_valid gaps.
    function void random_queue(ref hit_t hits[$], input int tag, int step, int start, bit dense);
      for (int p = 0; p < num_ports; p++) begin
        bit [31:0] words[$];
        int arrival[$];
        int mode = int'($urandom_range(3));
        int at;
        if (dense && $urandom_range(1)) mode = 2;
        foreach (hits[i]) begin
          if (hits[i].port == p) begin
            bit [31:0] word = hit_word(tag, hits[i].channel, hits[i].ts, hits[i].amp);
            if (hits[i].bad_parity) word[31] = ~word[31];
            words.push_back(word);
          end
        end
        if ($urandom_range(999) < shower.malformed_permille)
          words.push_back(random_malformed(tag, step, p));
        case (mode)
          0, 1: begin
            foreach (words[i]) arrival.push_back(start + int'($urandom_range(period - 1 + jitter)));
            arrival.sort();
          end
          2: foreach (words[i]) arrival.push_back(start + int'($urandom_range(8)));
          default: begin
            at = start + int'($urandom_range(period / 2));
            foreach (words[i]) begin
              arrival.push_back(at);
              at += 1 + int'($urandom_range(3));
            end
          end
        endcase
        foreach (words[i]) dig[p].push(arrival[i], words[i]);
      end
    endfunction

    // One window of the programmed LENGTH with a random shower, noise and overload
    function void random_window();
      shower_e kinds[5] = '{ShowerNarrow, ShowerWide, ShowerDouble, ShowerLate, ShowerNone};
      int t0 = next_window;
      int tag;
      int last = length - 1;
      int dense_first = -1;
      int dense_last = -1;
      int gap = 0;
      if (t0 < vif.next_cycle + 4) t0 = vif.next_cycle + 4;
      tag = timing.start_in(t0);
      shower.kind = kinds[$urandom_range(4)];
      shower.centre = int'($urandom_range(num_channels() - 1));
      shower.peak = 60 + int'($urandom_range(190));
      shower.burst_first = -1;
      shower.burst_last = -1;
      if ($urandom_range(3) == 0) begin
        shower.burst_first = int'($urandom_range(length - 1));
        shower.burst_last = shower.burst_first + int'($urandom_range(3));
        shower.burst_low = int'($urandom_range(num_channels() - 1));
        shower.burst_high = shower.burst_low + int'($urandom_range(60));
      end
      if ($urandom_range(3) == 0) begin
        dense_first = int'($urandom_range(length - 1));
        dense_last  = dense_first + int'($urandom_range(2));
      end
      if ($urandom_range(3) == 0) begin
        last = int'($urandom_range(length - 1));
        timing.eos_in(t0 + last * period + int'($urandom_range(period - 1)));
      end
      for (int s = 0; s <= last; s++) begin
        hit_t hits[$];
        if (s >= dense_first && s <= dense_last) begin
          for (int ch = 0; ch < num_channels(); ch++) begin
            cb_shower_gen::add_hit(hits, s, ch, 150 + int'($urandom_range(100)));
          end
        end else begin
          shower.step_hits(s, length, hits);
        end
        random_queue(hits, tag, s, t0 + s * period, s >= dense_first && s <= dense_last);
      end

      // A straggler after the seal of step 0
      if ($urandom_range(3) == 0) begin
        hit_t hits[$];
        int port = int'($urandom_range(num_ports - 1));
        random_extra[3]++;
        cb_shower_gen::add_hit(hits, 0, port * ch_per_port + 1, 90);
        queue_hits(hits, tag, t0 + period + hit_latency + int'($urandom_range(period)));
      end

      win_t0.push_back(t0);
      win_period.push_back(period);
      win_last.push_back(last);
      if ($urandom_range(2) == 0) gap = int'($urandom_range(3 * period));
      next_window = t0 + (last + 1) * period + gap;
      if (next_window + hit_latency + period > stim_end)
        stim_end = next_window + hit_latency + period;
    endfunction

    // New shadows for the windows after the last one queued
    task random_new_params();
      wait_window_started();
      if ($urandom_range(1)) begin
        hit_latency = 24 + int'($urandom_range(136));
        release_delay = random_release_delay();
      end
      set_front_end(1 + int'($urandom_range(15)), period, hit_latency, release_delay);
      apb.set(RegL1Thr, 500 + int'($urandom_range(1000)));
      set_trig_latency($urandom_range(1) ? 0 : 16 + int'($urandom_range(400)));
      commit();
    endtask

    // TREADY duty and hold stretches change every few hundred cycles
    task random_sink();
      while (random_busy || vif.next_cycle < stim_end + release_delay) begin
        if ($urandom_range(5) == 0 && !sink_held) begin
          sink.hold_until = vif.next_cycle + 200 + int'($urandom_range(1500));
          if ($urandom_range(3) == 0) sink.hold_until += 6000 + int'($urandom_range(14000));
          random_stalls++;
        end
        sink.ready_percent = $urandom_range(3) == 0 ? 100 : 5 + int'($urandom_range(90));
        wait_cycles(100 + int'($urandom_range(300)));
      end
      sink.ready_percent = 100;
      sink.hold_until = 0;
      random_summary();
    endtask

    // Software polling the status and a counter while traffic runs
    task random_reader();
      while (random_busy || vif.next_cycle < stim_end) begin
        bit [31:0] value;
        wait_cycles(150 + int'($urandom_range(500)));
        if (!reader_on) continue;
        apb.get(RegStatus, value);
        apb.get(RegCounters + 16'(4 * $urandom_range(NumCounters - 1)), value);
        random_reads++;
      end
    endtask

    // The reset lands between the start of the last queued window and RELEASE_DELAY after its end
    task random_reset();
      int window_span = (win_last[win_last.size()-1] + 1) * period;
      int words[$];
      wait_until(win_t0[win_t0.size()-1] + int'($urandom_range(window_span + release_delay)));

      // Half the time the reset meets a record that waits on TREADY
      if ($urandom_range(1)) begin
        int waited = 0;
        sink_held = 1;
        sink.hold_until = vif.next_cycle + 30000;
        while (!vif.m_axis_tvalid && waited < 30000) begin
          @(negedge vif.clk);
          waited++;
        end
      end
      reader_on = 0;
      apb.lock.get(1);
      apb.lock.put(1);

      // Counters and the status words of the hot and stuck channels, before the reset and
      // again while init runs
      foreach (shower.hot[i]) words.push_back(shower.hot[i] / 32);
      foreach (shower.stuck[i]) words.push_back(shower.stuck[i] / 32);
      words = words.unique();
      read_engine_state(words);

      // Half the time rst_n falls in the access phase of an APB read
      if ($urandom_range(1)) begin
        fork
          begin
            bit [31:0] value;
            apb.get(RegStatus, value);
          end
        join_none
        @(negedge vif.clk);
        while (!vif.penable) @(negedge vif.clk);
        vif.rst_n = 1'b0;
      end
      $display("RANDOM reset in cycle %0d, m_axis_tvalid %0d, APB access %0d", vif.next_cycle,
               vif.m_axis_tvalid, vif.penable);
      do_reset(1 + int'($urandom_range(9)));
      stim_end = 0;
      sink.hold_until = 0;
      sink_held = 0;

      // Half the time a hit waits in the first cycle after reset
      if ($urandom_range(1)) begin
        bit [31:0] word = hit_word(timing.tag, 5, 0, 120);
        dig[0].push(0, word);
        vif.hit_valid[0]  = 1'b1;
        vif.hit_data[0]   = word;
        dig[0].presenting = 1;
      end

      read_engine_state(words);
    endtask

    // PAUSE set over the start of the last queued window, which is refused
    task random_refusal();
      int t0 = win_t0[win_t0.size()-1];
      if (t0 < vif.next_cycle + 40) return;
      wait_until(t0 - 30);
      pause_engine();
      wait_until(t0 + 2);
      run_engine();
      random_refused++;
    endtask

    task test_random_traffic(bit with_reset);
      int windows = 10 + int'($urandom_range(6));
      int reset_before = with_reset ? 3 + int'($urandom_range(4)) : -1;
      random_busy = 1;
      fork
        random_sink();
        random_reader();
      join_none
      random_bring_up();
      for (int w = 0; w < windows; w++) begin
        if (w == reset_before) begin
          random_reset();
          random_bring_up();
        end else if (w > 0 && $urandom_range(3) == 0) begin
          random_new_params();
        end
        random_window();
        if ($urandom_range(9) == 0) random_refusal();
      end
      random_busy = 0;
    endtask

    function void random_summary();
      string text = "";
      for (int p = 0; p < num_ports; p++) text = {text, $sformatf(" %0d", ready_low_max[p])};
      $display("RANDOM extra words: reserved timestamp %0d, stale %0d, unknown tag %0d, late %0d",
               random_extra[0], random_extra[1], random_extra[2], random_extra[3]);
      $display("RANDOM %0d APB polls, %0d TREADY holds, %0d starts refused by PAUSE",
               random_reads, random_stalls, random_refused);
      $display("RANDOM longest hit_ready low stretch per port:%s", text);
    endfunction
