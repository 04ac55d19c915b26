// Test environment and directed top-level tests.
package cb_tb_tests_pkg;
  import cb_pkg::*;
  import cb_tb_pkg::*;

  typedef enum int {
    PatShower,  // shower generator with noise
    PatNominal,  // 48 inputs, 16 layer 1 spikes, 8 layer 2 spikes per step
    PatQuiet  // no hits
  } pattern_e;

  typedef enum int {
    WeightTemplate,  // input i to neuron i/2, layer 2 neuron j/2, class m/4
    WeightStrong  // full-scale positive weights, drives membranes into saturation
  } weight_set_e;

  typedef bit [15:0] addr_queue_t[$];

  class cb_tb_env;
    virtual cb_tb_pins_if vif;
    cb_apb_host apb;
    cb_digitizer dig[NumPortsFull];
    cb_timing_model timing;
    cb_axis_sink sink;
    cb_shower_gen shower;

    string test_name = "reg_reset_values";
    int seed = 1;
    int pass = 1;
    string stim_path = "stim.log";
    string expect_path = "expect.log";
    string obs_path = "observed.log";
    string load_path = "";

    // Front-end and decision values written to the shadows
    int length = 256;
    int period = 96;
    int hit_latency = 96;
    int release_delay = 384;
    int trig_latency = 0;
    int jitter = 48;  // latest hit arrival after its step end

    // Stimulus
    pattern_e pattern = PatShower;
    int dense_step = -1;  // step of each window sent at full scale on every channel
    weight_set_e weight_set = WeightTemplate;
    int next_window = 0;
    int stim_end = 0;
    int win_t0[$];
    int win_period[$];
    int win_last[$];

    // Measurements
    bit measure_nominal;
    bit measure_dense;
    bit measure_trigger;
    int flips_logged;
    string expect_nonzero[$];  // counters the scenario must exercise
    string expect_zero[$];  // counters the scenario must leave at zero
    bit expect_poisoned;  // every record after the first flip carries the poisoned flag
    bit measure_ready;
    int ready_limit = 8;  // longest hit_ready low stretch after init, in cycles
    int ready_low_run[NumPortsFull];
    int ready_low_max[NumPortsFull];
    int ready_run_port[$];  // every finished run of hit_ready low
    int ready_run_first[$];
    int ready_run_cycles[$];
    bit check_ready_bound;  // every run must stay within T_ready of its own k
    int ready_fall_port = -1;  // port whose hit_ready the stimulus must drop

    // Results the model does not predict
    bit [63:0] rec_ignore[int];
    bit cnt_ignore[string];

    bit expect_clear_limit;  // the model must find a stuck clear at the slot limit
    int clear_limits;

    function new(virtual cb_tb_pins_if vif);
      this.vif = vif;
      apb = new(vif);
      for (int p = 0; p < NumPortsFull; p++) dig[p] = new(vif, p);
      timing = new(vif);
      sink   = new(vif);
      shower = new();
    endfunction

    // ========================================================================
    // CLOCK AND RESET
    // ========================================================================
    task wait_cycles(int count);
      repeat (count) @(negedge vif.clk);
    endtask

    task wait_until(int cycle);
      while (vif.next_cycle < cycle) @(negedge vif.clk);
    endtask

    // At a falling edge hit_ready holds the value sampled in the coming cycle
    task watch_ready();
      forever begin
        @(negedge vif.clk);
        for (int p = 0; p < num_ports; p++) begin
          if (!vif.rst_n || vif.next_cycle <= InitCycles || vif.hit_ready[p]) begin
            if (ready_low_run[p] > 0 && vif.rst_n) begin
              ready_run_port.push_back(p);
              ready_run_first.push_back(vif.next_cycle - ready_low_run[p]);
              ready_run_cycles.push_back(ready_low_run[p]);
            end
            ready_low_run[p] = 0;
          end else begin
            ready_low_run[p]++;
            if (ready_low_run[p] > ready_low_max[p]) ready_low_max[p] = ready_low_run[p];
          end
        end
      end
    endtask

    // Ends at the falling edge before cycle 0, so the caller can drive cycle 0.
    task do_reset(int cycles);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      for (int p = 0; p < num_ports; p++) dig[p].flush();
      timing.flush();
      win_t0.delete();
      win_period.delete();
      win_last.delete();
      wait_cycles(cycles);
      vif.rst_n = 1'b1;
      apb.immediate = 1;
      apb.staging_known = 0;
    endtask

    task wait_init();
      bit [31:0] status;
      int polls = 0;
      do begin
        apb.get(RegStatus, status);
        polls++;
      end while (status[StatInitBusy] && polls < 100 && !apb.aborted);
      check(!status[StatInitBusy], "INIT_BUSY still set");
      if (vif.next_cycle < InitCycles + 2) wait_until(InitCycles + 2);
    endtask

    // ========================================================================
    // TABLES AND WEIGHTS
    // ========================================================================
    function bit [31:0] channel_word(int pedestal, int threshold, int input_idx, bit mapped,
                                     bit enable);
      return 32'(pedestal) | 32'(threshold) << 8 | 32'(input_idx) << 16 | 32'(mapped) << 24 |
          32'(enable) << 25;
    endfunction

    int chan_input [256];  // pooling map the tests load
    bit chan_enable[256];

    function void identity_map();
      for (int ch = 0; ch < 256; ch++) begin
        chan_input[ch]  = ch;
        chan_enable[ch] = 1;
      end
    endfunction

    task load_channels();
      bit err;
      bit [31:0] words[4];
      for (int ch = 0; ch < num_channels(); ch++) begin
        words[0] = channel_word(8, 6, chan_input[ch], chan_enable[ch], chan_enable[ch]);
        apb.table_write(TblChannel, ch, words, 1, err);
        check(!err, $sformatf("channel %0d table write refused", ch));
        if (apb.aborted) return;
      end
    endtask

    function int weight(int core, int row, int lane);
      int neuron = core * core_lanes + lane;
      int l1_neurons = num_cores * core_lanes;
      int l2_neurons = l1_neurons / 2;
      int l2_cores = num_cores / 2;
      if (row < num_channels()) begin
        if (weight_set == WeightStrong) return 127;
        return (neuron == row / 2) ? 64 : 0;
      end
      if (core < l2_cores) begin
        if (row < num_channels() + l1_neurons) begin
          if (weight_set == WeightStrong) return 127;
          return (neuron == (row - num_channels()) / 2) ? 16 : 0;
        end
        return (neuron == row - num_channels() - l1_neurons) ? 8 : 0;
      end
      if (core == l2_cores && row < num_channels() + l2_neurons) begin
        if (weight_set == WeightStrong) return 127;
        return (lane == (row - num_channels()) / 4) ? 16 : -4;
      end
      return 0;
    endfunction

    task load_weights();
      bit err;
      bit [31:0] words[4];
      for (int core = 0; core < num_cores; core++) begin
        for (int row = 0; row < syn_rows(core); row++) begin
          for (int w = 0; w < 4; w++) begin
            for (int b = 0; b < 4; b++) words[w][8*b+:8] = 8'(weight(core, row, 4 * w + b));
          end
          apb.table_write(TblWeight, core * 512 + row, words, 4, err);
          check(!err, $sformatf("weight row %0d of core %0d refused", row, core));
          if (apb.aborted) return;
        end
      end
    endtask

    task apply_load_file(string path);
      int writes;
      int errors;
      apb.load_file(path, writes, errors);
      check(errors == 0, $sformatf("%0d of %0d writes of %s refused", errors, writes, path));
    endtask

    // ========================================================================
    // PARAMETERS
    // ========================================================================
    function bit [31:0] layer_cfg(int decay, bit if_mode = 0, bit reset_zero = 0, bit per_decay = 0,
                                  bit per_thr = 0);
      return 32'(decay) | 32'(if_mode) << CfgIf | 32'(reset_zero) << CfgResetZero |
          32'(per_decay) << CfgPerNeuronDecay | 32'(per_thr) << CfgPerNeuronThr;
    endfunction

    task set_front_end(int len, int step_period, int latency, int delay);
      length = len;
      period = step_period;
      hit_latency = latency;
      release_delay = delay;
      apb.set(RegWinLength, len);
      apb.set(RegStepPeriod, step_period);
      apb.set(RegHitLatency, latency);
      apb.set(RegReleaseDelay, delay);
    endtask

    task set_readout(int rule, bit spike_mode, int class_thr = 'h1000);
      apb.set(RegRoCfg, layer_cfg('hC0
              ) | 32'(spike_mode) << CfgSpikeMode | 32'(rule) << CfgRuleLsb);
      apb.set(RegClassThr, 32'(class_thr) & 32'hFFFF);
    endtask

    task set_trig_latency(int latency);
      trig_latency = latency;
      apb.set(RegTrigLatency, latency);
    endtask

    task commit();
      apb.set(RegCommit, 1);
    endtask

    task run_engine();
      apb.set(RegCtrl, 0);
    endtask

    task pause_engine();
      apb.set(RegCtrl, 1 << CtrlPause);
    endtask

    // Reset values of the shadows, init wait, tables, weights, then the given front end
    task bring_up(int len = 16, int step_period = 96, bit load_model = 1);
      wait_init();
      if (apb.aborted) return;
      if (load_model) begin
        load_channels();
        load_weights();
        if (load_path != "") apply_load_file(load_path);
      end
      set_front_end(len, step_period, hit_latency, release_delay);
      commit();
      run_engine();
      next_window = vif.next_cycle + 32;
    endtask

    // ========================================================================
    // WINDOWS
    // ========================================================================
    function void nominal_hits(int step, ref hit_t hits[$]);
      for (int i = 0; i < 32; i++) cb_shower_gen::add_hit(hits, step, i, 8 + 100);
      for (int i = 0; i < 16; i++) cb_shower_gen::add_hit(hits, step, 128 + 2 * i, 8 + 10);
    endfunction

    function void step_hits(int step, int len, ref hit_t hits[$]);
      if (step == dense_step) begin
        for (int ch = 0; ch < num_channels(); ch++) cb_shower_gen::add_hit(hits, step, ch, 230);
        return;
      end
      case (pattern)
        PatNominal: nominal_hits(step, hits);
        PatQuiet: ;
        default: shower.step_hits(step, len, hits);
      endcase
    endfunction

    // Opens one window of the programmed LENGTH at the next free cycle and queues its hits.
    // Returns the window tag. Here and in every test t0 is the start cycle, one after the pin.
    function int window(int eos_step = -1, int gap = 0, int eos_offset = 10);
      int t0 = next_window;
      int tag;
      int last = length - 1;
      if (t0 < vif.next_cycle + 4) t0 = vif.next_cycle + 4;
      tag = timing.start_in(t0);
      if (eos_step >= 0 && eos_step < length) begin
        last = eos_step;
        timing.eos_in(t0 + eos_step * period + eos_offset);
      end
      for (int s = 0; s <= last; s++) begin
        hit_t hits[$];
        step_hits(s, length, hits);
        queue_hits(hits, tag, t0 + s * period);
      end
      win_t0.push_back(t0);
      win_period.push_back(period);
      win_last.push_back(last);
      next_window = t0 + (last + 1) * period + gap;
      if (next_window + hit_latency > stim_end) stim_end = next_window + hit_latency;
      return tag;
    endfunction

    // Shadows written after this belong to the next window
    task wait_window_started();
      if (win_t0.size() > 0) wait_until(win_t0[win_t0.size()-1] + 1);
    endtask

    // Arrival times are drawn per port and sorted, so each port stays in time order. Start is
    // the first cycle of the hits' step. A hit of step 0 that draws the start cycle is sent one
    // cycle later, because its window takes hits only from T0 + 1.
    function void queue_hits(ref hit_t hits[$], input int tag, int start);
      for (int p = 0; p < num_ports; p++) begin
        int offsets[$];
        int count = 0;
        foreach (hits[i]) if (hits[i].port == p) count++;
        for (int i = 0; i < count; i++) offsets.push_back($urandom_range(period - 1 + jitter));
        offsets.sort();
        count = 0;
        foreach (hits[i]) begin
          if (hits[i].port == p) begin
            bit [31:0] word = hit_word(tag, hits[i].channel, hits[i].ts, hits[i].amp);
            int first = (hits[i].step == 0) ? start + 1 : start;
            int arrival = start + offsets[count];
            if (hits[i].bad_parity) word[31] = ~word[31];
            dig[p].push(arrival < first ? first : arrival, word);
            count++;
          end
        end
      end
    endfunction

    function bit stimulus_idle();
      for (int p = 0; p < num_ports; p++) if (!dig[p].idle()) return 0;
      return timing.idle();
    endfunction

    // Waits for every queued hit, the last seal and an idle engine.
    task drain();
      bit [31:0] status;
      int quiet = 0;
      int polls = 0;
      while (!stimulus_idle()) @(negedge vif.clk);
      wait_until(stim_end + release_delay + 64);
      while (quiet < 4 && polls < 400 && !apb.aborted) begin
        apb.get(RegStatus, status);
        if (!status[StatWindowOpen] && !status[StatSeqBusy] && status[13:8] == 0) quiet++;
        else quiet = 0;
        polls++;
        wait_cycles(64);
      end
      check(quiet >= 4, "engine not idle at the end of the test");
      // Pending triggers wait at most TRIG_LATENCY
      wait_cycles(1100);
      while (vif.m_axis_tvalid && vif.m_axis_tready) @(negedge vif.clk);
    endtask

    // ========================================================================
    // CHECKS AT THE END
    // ========================================================================
    task read_counters();
      obs_cnt.delete();
      for (int i = 0; i < NumCounters; i++) begin
        bit [31:0] value;
        bit err;
        apb.read(RegCounters + 16'(4 * i), value, err);
        check(!err, $sformatf("counter %s read ended in PSLVERR", CounterName[i]));
        obs_cnt[CounterName[i]] = value;
      end
    endtask

    function void check_conservation();
      longint unsigned out_sum;
      int hits_logged = 0;
      string tokens[$];
      out_sum = obs_cnt["BINNED"] + obs_cnt["MASKED"] + obs_cnt["REJ_PARITY"] +
          obs_cnt["REJ_RANGE"] + obs_cnt["REJ_TIMESTAMP"] + obs_cnt["REJ_DUPLICATE"] +
          obs_cnt["REJ_THRESHOLD"] + obs_cnt["SHED"];
      check(obs_cnt["ACCEPTED"] == out_sum, $sformatf(
            "hit conservation: ACCEPTED %0d, BINNED+MASKED+REJ_*+SHED %0d",
            obs_cnt["ACCEPTED"],
            out_sum
            ));
      foreach (stim_lines[i]) if (stim_lines[i].substr(0, 3) == "HIT ") hits_logged++;
      check(obs_cnt["ACCEPTED"] == hits_logged, $sformatf(
            "ACCEPTED %0d, handshakes %0d", obs_cnt["ACCEPTED"], hits_logged));
      $display("CONSERVATION accepted %0d binned %0d masked %0d rejected %0d shed %0d",
               obs_cnt["ACCEPTED"], obs_cnt["BINNED"], obs_cnt["MASKED"],
               out_sum - obs_cnt["BINNED"] - obs_cnt["MASKED"] - obs_cnt["SHED"], obs_cnt["SHED"]);
    endfunction

    function void measure_targets();
      int nominal_max = -1;
      int nominal_exact = -1;
      int dense_max = -1;
      int shed_steps = 0;
      for (int i = 0; i < hooks.step_gsn.size(); i++) begin
        int d = hooks.step_cycles[i];
        int n_in = hooks.step_counts[i][0];
        int n_s1 = hooks.step_counts[i][1];
        int n_s2 = hooks.step_counts[i][2];
        if (hooks.step_shed[i]) shed_steps++;
        if (n_in <= 48 && n_s1 <= 16 && n_s2 <= 8 && d > nominal_max) nominal_max = d;
        if (n_in == 48 && n_s1 == 16 && n_s2 == 8) nominal_exact = d;
        if (d > dense_max) dense_max = d;
      end
      if (measure_nominal) begin
        $display("TARGET step cycles at (48, 16, 8): %0d, largest at or below it: %0d, limit 96",
                 nominal_exact, nominal_max);
        check(nominal_exact >= 0, "no step reached (48, 16, 8)");
        check(nominal_max <= 96, "nominal step budget of 96 cycles missed");
      end
      if (measure_dense) begin
        $display("TARGET dense step cycles: %0d, limit 512, shed steps %0d", dense_max, shed_steps);
        check(dense_max >= 0 && dense_max <= 512, "dense step budget of 512 cycles missed");
        check(shed_steps == 0, "a single dense step amid nominal traffic was shed");
      end
      if (measure_trigger) measure_trigger_delay();
      if (measure_ready) begin
        string text = "";
        for (int p = 0; p < num_ports; p++) begin
          text = {text, $sformatf(" port %0d %0d", p, ready_low_max[p])};
          check(ready_low_max[p] <= ready_limit, $sformatf(
                "hit_ready[%0d] low for %0d cycles in a row", p, ready_low_max[p]));
        end
        $display("TARGET longest hit_ready low stretch after init:%s cycles, limit %0d", text,
                 ready_limit);
      end
      foreach (expect_nonzero[i]) begin
        check(obs_cnt.exists(expect_nonzero[i]) && obs_cnt[expect_nonzero[i]] != 0, $sformatf(
              "counter %s stayed at zero", expect_nonzero[i]));
      end
      foreach (expect_zero[i]) begin
        string name = expect_zero[i];
        if (!obs_cnt.exists(name)) tb_error($sformatf("counter %s not read", name));
        else check(obs_cnt[name] == 0, $sformatf("counter %s at %0d", name, obs_cnt[name]));
      end
      if (expect_poisoned) begin
        check(obs_rec.size() > 0, "no record after the weight error");
        foreach (obs_rec[i]) begin
          bit [63:0] rec;
          void'($sscanf(obs_rec[i], "%h", rec));
          check(rec[61], $sformatf("record %0d not poisoned after a double-bit weight error", i));
        end
      end
    endfunction

    // Early decisions pair with triggers in window order. The delay runs from the end of the
    // decision step at the sequencer (E = S + D), and GSNs count the steps of every window.
    function void measure_trigger_delay();
      int trig_index = 0;
      int worst = -1;
      int first_gsn[$];
      int gsn = 0;
      foreach (win_last[w]) begin
        first_gsn.push_back(gsn);
        gsn += win_last[w] + 1;
      end
      foreach (obs_rec[i]) begin
        bit [63:0] rec;
        int seq;
        void'($sscanf(obs_rec[i], "%h", rec));
        seq = int'(rec[55:48]);
        if (!rec[58]) continue;
        if (trig_index < obs_trig.size() && rec[57] && seq < first_gsn.size()) begin
          int decision_gsn = first_gsn[seq] + int'(rec[23:16]);
          foreach (hooks.step_gsn[k]) begin
            if (hooks.step_gsn[k] == decision_gsn) begin
              int delay = obs_trig[trig_index] - (hooks.step_start[k] + hooks.step_cycles[k]);
              if (delay > worst) worst = delay;
            end
          end
        end
        trig_index++;
      end
      $display("TARGET first-to-threshold trigger delay after the step: %0d cycles, limit 12",
               worst);
      check(worst >= 0, "no early trigger to measure");
      check(worst <= 12, "first-to-threshold trigger delay of 12 cycles missed");
    endfunction

    task finish(bit skip_drain = 0);
      string obs_lines[string];
      string out[$];
      string stim_all[$];
      cb_scoreboard board;
      int errors;

      if (!skip_drain && !apb.aborted) drain();
      if (!apb.aborted) begin
        read_counters();
        check_conservation();
      end
      stim($sformatf("END %0d", vif.cycle_now));
      all_stim(stim_all);
      void'(write_lines(stim_path, stim_all));

      hooks.assemble(obs_lines);
      foreach (obs_lines[k]) out.push_back({k, " ", obs_lines[k]});
      foreach (obs_rec[i]) out.push_back($sformatf("REC %0d %s", i, obs_rec[i]));
      foreach (obs_trig[i]) out.push_back($sformatf("TRIG %0d", obs_trig[i]));
      foreach (obs_cnt[name]) out.push_back($sformatf("CNT %s %0d", name, obs_cnt[name]));
      void'(write_lines(obs_path, out));
      measure_targets();
      if (check_ready_bound) check_ready_runs();
      if (!apb.aborted) end_checks(obs_lines);

      errors = tb_errors;
      if (pass == 2) begin
        // Segments ended by a reset, then the final one
        foreach (segments[k]) begin
          string seg_lines[string];
          board = new();
          board.label = $sformatf("segment %0d: ", k);
          segments[k].hooks.assemble(seg_lines);
          void'(board.load(expect_path, k, segments.size()));
          board.compare(seg_lines, segments[k].rec, segments[k].rec_cycle, segments[k].trig,
                        segments[k].stim, 0);
          board.summary();
          $display("SCOREBOARD segment %0d: %0d items compared, %0d mismatches, %0d records, %0d triggers",
                   k, board.compared, board.errors, segments[k].rec.size(), segments[k].trig.size());
          errors += board.errors;
          clear_limits += board.limits;
        end
        board = new();
        board.rec_ignore = rec_ignore;
        board.cnt_ignore = cnt_ignore;
        void'(board.load(expect_path, segments.size(), segments.size()));
        board.compare(obs_lines, obs_rec, obs_rec_cycle, obs_trig, stim_lines, 1);
        board.summary();
        $display("SCOREBOARD %0d items compared, %0d mismatches", board.compared, board.errors);
        errors += board.errors;
        clear_limits += board.limits;
        if (expect_clear_limit) begin
          $display("LIMIT %0d stuck clears merged at the slot limit", clear_limits);
          if (clear_limits == 0) begin
            $display("ERROR: no stuck clear reached the slot limit");
            errors++;
          end
        end
      end
      $display("CHECKS %0d testbench errors", tb_errors);
      if (errors == 0) $display("RESULT PASS %s", test_name);
      else $display("RESULT FAIL %s", test_name);
      $finish;
    endtask

    // ========================================================================
    // SYNAPSE BIT FLIPS
    // ========================================================================
    // The two 64-bit macros of a core are taken in name order as half rows 0 and 1; the
    // 16-bit macro holds the check bits of half 0 in 7:0 and of half 1 in 15:8.
    function bit flip_weight_bit(int core, int bit_index, int row);
      string key_core = $sformatf("g_core[%0d].", core);
      cb_mem_handle halves[$];
      cb_mem_handle checks[$];
      foreach (mem_probes[k]) begin
        bit in_core = 0;
        for (int i = 0; i + key_core.len() <= k.len(); i++) begin
          if (k.substr(i, i + key_core.len() - 1) == key_core) in_core = 1;
        end
        if (!in_core || mem_probes[k].depth() < 256) continue;
        if (flips_logged == 0)
          $display("SYNAPSE RAM %s (%0dx%0d)", k, mem_probes[k].depth(), mem_probes[k].width());
        if (mem_probes[k].width() == 64) halves.push_back(mem_probes[k]);
        else if (mem_probes[k].width() == 16) checks.push_back(mem_probes[k]);
      end
      if (halves.size() != 2 || checks.size() != 1 || halves[0] == null) begin
        tb_error($sformatf(
                 "synapse macros of core %0d not found (%0d data, %0d check)",
                 core,
                 halves.size(),
                 checks.size()
                 ));
        return 0;
      end
      flips_logged++;

      // Reads issued after the current cycle see the flipped bit
      stim($sformatf("FLIP %0d %0d %0d %0d", vif.cycle_now, core, bit_index, row));
      if (bit_index < 64) halves[0].flip(row, bit_index);
      else if (bit_index < 72) checks[0].flip(row, bit_index - 64);
      else if (bit_index < 136) halves[1].flip(row, bit_index - 72);
      else checks[0].flip(row, bit_index - 136 + 8);
      return 1;
    endfunction

    // ========================================================================
    // MAIN
    // ========================================================================
    task main();
      void'($value$plusargs("test=%s", test_name));
      void'($value$plusargs("seed=%d", seed));
      void'($value$plusargs("pass=%d", pass));
      void'($value$plusargs("stim=%s", stim_path));
      void'($value$plusargs("expect=%s", expect_path));
      void'($value$plusargs("obs=%s", obs_path));
      void'($value$plusargs("load=%s", load_path));
      void'($urandom(seed));
      $display("TEST %s seed %0d pass %0d", test_name, seed, pass);

      vif.rst_n = 1'b0;
      vif.hit_valid = '0;
      vif.hit_data = '0;
      vif.window_start = 1'b0;
      vif.window_tag = '0;
      vif.eos = 1'b0;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
      vif.m_axis_tready = 1'b1;
      identity_map();

      for (int p = 0; p < num_ports; p++) begin
        automatic int port = p;
        fork
          dig[port].run();
        join_none
      end
      fork
        timing.run();
        sink.run();
        watch_ready();
      join_none

      do_reset(8);
      run_test();
      finish();
    endtask

    task run_test();
      case (test_name)
        "reg_reset_values": test_reg_reset_values();
        "reg_access": test_reg_access();
        "reg_pslverr": test_reg_pslverr();
        "load_paused_vs_running": test_load_paused_vs_running();
        "ws_during_weight_load": test_ws_during_weight_load();
        "rule_argmax_membrane": test_rule(RuleArgmaxCode, 0);
        "rule_argmax_spike": test_rule(RuleArgmaxCode, 1);
        "rule_first_membrane": test_rule(RuleFirstCode, 0);
        "rule_first_spike": test_rule(RuleFirstCode, 1);
        "rule_thr_argmax_membrane": test_rule(RuleThrArgmaxCode, 0);
        "rule_thr_argmax_spike": test_rule(RuleThrArgmaxCode, 1);
        "rule_logit_membrane": test_rule(RuleLogitCode, 0);
        "rule_logit_spike": test_rule(RuleLogitCode, 1);
        "reset_subtract": test_reset_mode(0);
        "reset_zero": test_reset_mode(1);
        "if_mode": test_if_mode();
        "per_neuron_params": test_per_neuron_params();
        "scalar_params": test_scalar_params();
        "recurrence_on": test_recurrence(1);
        "recurrence_off": test_recurrence(0);
        "eos_early": test_eos_early();
        "eos_backlogged": test_eos_backlogged();
        "back_to_back_stragglers": test_back_to_back();
        "one_step_unchanged_params": test_one_step_windows(0);
        "one_step_rewritten_params": test_one_step_windows(1);
        "reject_reasons": test_reject_reasons();
        "pileup": test_pileup();
        "pool_cross_group": test_pool_cross_group();
        "pool_one_lane": test_pool_one_lane();
        "arrival_jitter_early": test_arrival_jitter(8);
        "arrival_jitter_late": test_arrival_jitter(80);
        "step_budget_nominal": test_step_budget_nominal();
        "dense_step_no_shed": test_dense_step();
        "burst_shed_boundary": test_burst_shed();
        "stuck_eight_masked": test_stuck_eight();
        "mask_release_burst": test_mask_release_burst();
        "saturated_subtract": test_saturated_subtract();
        "weight_flip_ded": test_weight_flip();
        "trig_latency_align": test_trig_latency();
        "trig_late": test_trig_late();
        "trig_latency_zero": test_trig_latency_zero();
        "axi_backpressure": test_axi_backpressure();
        "record_fifo_full": test_record_fifo_full();
        "reset_mid_traffic": test_reset_mid_traffic();
        "tag_survives_reset": test_tag_survives_reset();
        "reset_after_write_back": test_reset_after_write_back();
        "random_showers": test_random_showers();
        "trained_showers": test_trained_showers();
        "lane_intake_four_ports": test_lane_intake();
        "three_live_windows": test_three_live_windows();
        "paused_waits_for_record": test_paused_waits_for_record();
        "param_entry_shared_then_freed": test_param_entry_freeing();
        "param_set_split_by_start": test_param_set_split();
        "shed_cut_equal_nibble": test_shed_cut_equal_nibble();
        "back_to_back_straggler_pairs": test_back_to_back_pairs();
        "mask_change_fifo_full": test_mask_change_fifo_full();
        "occupancy_short_windows": test_occupancy_short_windows();
        "membrane_parity_poison": test_membrane_parity();
        "start_meets_apb_and_eos": test_start_meets_apb_and_eos();
        "param_queue_full_refusal": test_param_queue_full_refusal();
        "start_pairs_and_eos": test_start_pairs_and_eos();
        "start_meets_writes": test_start_meets_writes();
        "start_meets_queue_free": test_start_meets_queue_free();
        "start_at_init_end": test_start_at_init_end();
        "stuck_clear_meets_seal": test_stuck_clear_meets_seal();
        "stuck_clear_queue_limit": test_stuck_clear_queue_limit();
        "settings_queue_limit": test_settings_queue_limit();
        "mask_on_zero_hot": test_mask_on_zero_hot();
        "load_meets_scrub": test_load_meets_scrub();
        "trigger_chain_short_windows": test_trigger_chain_short_windows();
        "read_edges": test_read_edges();
        "pool_stall_overload": test_pool_stall_overload();
        "lane_hold_late_port":
        test_lane_hold(HoldLatePeriod, HoldLateLatency, HoldLateDelay, 0);
        "lane_hold_short_period": test_lane_hold(HoldShortPeriod, hit_latency, release_delay, 1);
        "lane_hold_longest_latency":
        test_lane_hold(HoldShortPeriod, HoldLongestLatency, HoldLongestDelay, 0);
        "port_skew_quiet": test_port_skew_quiet();
        "port_skew_random": test_port_skew_random();
        "pool_read_back_to_back": test_pool_read_back_to_back();
        "pool_read_wrap": test_pool_read_wrap();
        "gsn_wrap": test_gsn_wrap();
        "skew_latency_drop": test_skew_latency_drop(0);
        "skew_latency_drop_below": test_skew_latency_drop(1);
        "skew_latency_rise_miss": test_skew_latency_rise_miss();
        "skew_quiet_port_longest_latency": test_skew_quiet_port();
        "batch_seal_dense_steps": test_batch_seal();
        "batch_seal_latency_zero": test_batch_seal_latency_zero();
        "pool_stall_queue_full": test_pool_stall_queue_full();
        "reset_queue_one_cycle": test_reset_queue_one_cycle();
        "hold_sparse_backlog": test_hold_sparse_backlog();
        "hold_one_set_backlog": test_hold_one_set_backlog();
        "hold_small_drop": test_hold_small_drop();
        "hold_drop_late_end": test_hold_drop_late_end();
        "credit_dense_72": test_credit(72, 1, 0);
        "credit_dense_72_below": test_credit(72, 1, -1);
        "credit_dense_73": test_credit(73, 1, 0);
        "credit_dense_73_below": test_credit(73, 1, -1);
        "credit_lanes_288": test_credit(288, 0, 0);
        "credit_lanes_288_below": test_credit(288, 0, -1);
        "credit_long_batch_72": test_credit(72, 1, 0, 1);
        "credit_chain_72": test_credit(72, 1, 0, 0, 1);
        "credit_chain_72_below": test_credit(72, 1, -1, 0, 1);
        "credit_chain_72_margin": test_credit(72, 1, -CreditMarginSafe, 0, 1, 1);
        "credit_lanes_288_margin": test_credit(288, 0, -CreditMarginSafe, 0, 0, 1);
        "seal_rate_early_port": test_seal_rate();
        "dense_port_fifo_at_seal": test_dense_port_fifo();
        "random_traffic": test_random_traffic(0);
        "random_traffic_reset": test_random_traffic(1);
        "irq_set_cycles": test_irq_set_cycles();
        "step_budget_decision_cycle": test_step_budget_decision_cycle();
        "shed_entry_boundary", "trigger_late_edges", "record_full_push_and_pop", "logit_saturation",
            "masked_hits_saturate", "trigger_queue_depth", "shed_hits_saturate":
        run_audit_network_test();
        "membrane_flip_windows": test_membrane_flip_windows();
        "membrane_flip_traffic": test_membrane_flip_traffic();
        "scrub_walk_bound": test_scrub_walk_bound();
        "scrub_multi_core_events": test_scrub_multi_core_events();
        "membrane_flip_between_compares": test_membrane_flip_between_compares();
        "membrane_two_flips_one_step": test_membrane_two_flips_one_step();
        "weight_halves_counted": test_weight_halves_counted();
        "weight_halves_all_layers": test_weight_halves_all_layers();
        "ecc_both_halves_case": test_ecc_both_halves_case();
        "commit_caps_mixed_periods": test_commit_caps_mixed_periods();
        "random_config": test_config_random();
        "regmap_walk": test_regmap_walk();
        "regmap_commit_strobe": test_regmap_commit_strobe();
        "review_start_edges": test_review_start_edges();
        "review_entry_free_edges": test_review_entry_free_edges();
        "review_param_queue_lag": test_review_param_queue_lag();
        "review_sustained_burst": test_review_sustained_burst();
        "stuck_clear_meets_new_stuck": test_stuck_clear_meets_new_stuck();
        "mask_write_meets_seal": test_mask_write_meets_seal();
        "start_meets_tag_seal": test_start_meets_tag_seal();
        "reset_meets_last_pins": test_reset_meets_last_pins();
        "reset_meets_trigger_and_write": test_reset_meets_trigger_and_write();
        "eos_meets_backlog": test_eos_meets_backlog();
        "reset_port_first_cycle": test_reset_port_first_cycle();
        "scrub_stop_boundary": test_scrub_stop_boundary();
        "tbl_read_double_half": test_tbl_read_double_half();
        "small_row_upper_half": test_small_row_upper_half();
        "tbl_cmd_whole_word": test_tbl_cmd_whole_word();
        "mask_release_same_update": test_mask_release_same_update();
        "read_setup_in_reset": test_read_setup_in_reset();
        "counter_visible_cycles": test_counter_visible_cycles();
        "mask_age_saturation": test_mask_age_saturation();
        "record_push_meets_pop": test_record_push_meets_pop();
        "paused_after_last_record": test_paused_after_last_record();
        "irq_clear_meets_set": test_irq_clear_meets_set();
        "scrub_write_back_held": test_scrub_write_back_held();
        "scrub_mixed_row_kept": test_scrub_mixed_row_kept();
        "tbl_read_clears_staging": test_tbl_read_clears_staging();
        "audit_stamp_edges": test_audit_stamp_edges();
        "audit_sixteen_live": test_audit_sixteen_live();
        "audit_check_order": test_audit_check_order();
        "audit_conditioner_edges": test_audit_conditioner_edges();
        "audit_stuck_runs": test_audit_stuck_runs();
        "audit_mask_release": test_audit_mask_release();
        default: run_review_test();
      endcase
    endtask

    // ========================================================================
    // REGISTERS
    // ========================================================================
    task test_reg_reset_values();
      bit [15:0] shadow_addr[$] = '{
          RegWinLength,
          RegStepPeriod,
          RegHitLatency,
          RegReleaseDelay,
          RegL1Cfg,
          RegL1Thr,
          RegL2Cfg,
          RegL2Thr,
          RegRoCfg,
          RegRoThr,
          RegClassThr,
          RegTrigClassMask,
          RegTrigLogitThr,
          RegTrigLatency,
          RegShedInputs,
          RegShedSpikes1,
          RegShedSpikes2,
          RegMaskCfg,
          RegReleaseSteps,
          RegStepBudget,
          RegIrqStatus,
          RegIrqEnable
      };
      bit [31:0] shadow_reset[$] = '{
          256,
          96,
          96,
          384,
          'hC0,
          1024,
          'hC0,
          1024,
          'hC0,
          1024,
          'h1000,
          'hFFFF,
          0,
          0,
          40,
          16,
          8,
          48 | 8 << 8 | 32 << 16,
          128,
          96,
          0,
          0
      };

      // Registers answer in the first cycle after reset
      apb.read_expect(RegId, 32'hCB5E_0100, .what("in cycle 0"));
      apb.read_expect(RegStatus, 32'h0000_0018, 32'h0007_0019, .what("during init"));
      wait_init();
      apb.read_expect(RegId, 32'hCB5E_0100);
      apb.read_expect(RegCtrl, 32'h1);
      apb.read_expect(RegStatus, 32'h0000_0011);
      apb.read_expect(RegCommit, 32'h0);
      foreach (shadow_addr[i]) apb.read_expect(shadow_addr[i], shadow_reset[i]);
      for (int i = 0; i < NumCounters; i++) apb.read_expect(RegCounters + 16'(4 * i), 0);
      for (int k = 0; k < 8; k++) begin
        apb.read_expect(RegMaskStatus + 16'(4 * k), 0);
        apb.read_expect(RegStuckStatus + 16'(4 * k), 0);
      end
      apb.read_expect(RegTblCmd, 32'h0);
      check(!vif.irq, "irq high after reset");
    endtask

    // Writable registers other than CTRL, in address order
    function addr_queue_t config_registers();
      return '{
          RegWinLength,
          RegStepPeriod,
          RegHitLatency,
          RegReleaseDelay,
          RegL1Cfg,
          RegL1Thr,
          RegL2Cfg,
          RegL2Thr,
          RegRoCfg,
          RegRoThr,
          RegClassThr,
          RegTrigClassMask,
          RegTrigLogitThr,
          RegTrigLatency,
          RegShedInputs,
          RegShedSpikes1,
          RegShedSpikes2,
          RegMaskCfg,
          RegReleaseSteps,
          RegStepBudget,
          RegIrqEnable,
          RegTblIndex
      };
    endfunction

    task test_reg_access();
      bit [15:0] addr[$] = config_registers();
      bit [31:0] value[$] = '{
          200,
          700,
          513,
          2049,
          'h0F5A,
          32767,
          'h1A5A,
          3,
          'h7FA5,
          12345,
          'h8001,
          'h5A5A,
          'hFFF0,
          1023,
          24,
          20,
          10,
          40 | 5 << 8 | 12 << 16,
          'hBEEF,
          'h1234,
          'hFFF,
          'h2_0ABC
      };
      wait_init();
      foreach (addr[i]) begin
        apb.write_expect(addr[i], value[i], 0);
        apb.read_expect(addr[i], value[i], .what("read back"));
      end
      for (int w = 0; w < 4; w++) begin
        apb.write_expect(RegTblData0 + 16'(4 * w), 32'hA5A5_0000 | w, 0);
        apb.read_expect(RegTblData0 + 16'(4 * w), 32'hA5A5_0000 | w);
      end

      // CTRL fields
      apb.write_expect(RegCtrl, 32'h3, 0);
      apb.read_expect(RegCtrl, 32'h3);
      apb.write_expect(RegCtrl, 32'h1, 0);

      // Write-only reads as zero
      apb.write_expect(RegShedInputs, 40, 0);
      apb.write_expect(RegShedSpikes1, 16, 0);
      apb.write_expect(RegShedSpikes2, 8, 0);
      apb.write_expect(RegStepPeriod, 96, 0);
      apb.write_expect(RegCommit, 1, 0);
      apb.read_expect(RegCommit, 0);
      apb.read_expect(RegStatus, 1 << StatCommitPending, 1 << StatCommitPending);

      // W1C status: a refused window sets WIN_REFUSED while paused
      apb.write_expect(RegIrqEnable, 1 << IrqWinRefused, 0);
      void'(timing.window_start(vif.next_cycle + 4));
      wait_cycles(8);
      apb.read_expect(RegIrqStatus, 1 << IrqWinRefused, 1 << IrqWinRefused);
      check(vif.irq, "irq low with WIN_REFUSED enabled and set");
      apb.write_expect(RegIrqStatus, 1 << IrqWinRefused, 0);
      apb.read_expect(RegIrqStatus, 0, 1 << IrqWinRefused);
      wait_cycles(2);
      check(!vif.irq, "irq high after W1C");
      apb.read_expect(counter_addr("WIN_REFUSED"), 1);
    endtask

    task test_reg_pslverr();
      bit [31:0] rdata;
      bit err;
      wait_init();

      // Unmapped addresses and partial strobes
      apb.read_expect(16'h0FC, 0, 0, 1, "unmapped");
      apb.write_expect(16'h058, 1, 1, "unmapped");
      apb.write_expect(16'h400, 1, 1, "unmapped");
      apb.xfer(1, RegCtrl, 32'h0, 4'h3, rdata, err);
      check(err, "CTRL write with PSTRB 0x3 accepted");
      apb.read_expect(RegCtrl, 32'h1, .what("after partial-strobe write"));

      // Read-only registers
      apb.write_expect(RegId, 0, 1, "ID");
      apb.write_expect(RegStatus, 0, 1, "STATUS");
      apb.write_expect(counter_addr("ACCEPTED"), 5, 1, "counter");
      apb.write_expect(RegMaskStatus, 1, 1, "MASK_STATUS");
      apb.read_expect(counter_addr("ACCEPTED"), 0);

      // Shadow ranges
      apb.write_expect(RegWinLength, 0, 1, "length 0");
      apb.write_expect(RegWinLength, 257, 1, "length 257");
      apb.write_expect(RegStepPeriod, 71, 1, "period 71");
      apb.write_expect(RegStepPeriod, 1024, 1, "period 1024");
      apb.write_expect(RegHitLatency, 1024, 1, "latency 1024");
      apb.write_expect(RegReleaseDelay, 4096, 1, "release delay 4096");
      apb.write_expect(RegL1Thr, 0, 1, "threshold 0");
      apb.write_expect(RegL2Thr, 0, 1, "threshold 0");
      apb.write_expect(RegRoThr, 0, 1, "threshold 0");
      apb.write_expect(RegTrigLatency, 1024, 1, "trigger latency 1024");
      apb.read_expect(RegWinLength, 256);
      apb.read_expect(RegStepPeriod, 96);
      apb.read_expect(RegHitLatency, 96);
      apb.read_expect(RegReleaseDelay, 384);
      apb.read_expect(RegL1Thr, 1024);
      apb.read_expect(RegTrigLatency, 0);
      apb.write_expect(RegWinLength, 1, 0, "length 1");
      apb.write_expect(RegStepPeriod, 72, 0, "period 72");

      // Shed caps against the step period at COMMIT
      apb.write_expect(RegCommit, 1, 1, "caps 40+16+8+18 = 82 at period 72");
      apb.write_expect(RegStepPeriod, 96, 0);
      apb.write_expect(RegCommit, 1, 0, "defaults");
      apb.write_expect(RegShedInputs, 60, 0);
      apb.write_expect(RegCommit, 1, 1, "caps 60+16+8+18 = 102");
      apb.write_expect(RegShedInputs, 54, 0);
      apb.write_expect(RegCommit, 1, 1, "caps 54+16+8+18 = 96");
      apb.write_expect(RegShedInputs, 53, 0);
      apb.write_expect(RegCommit, 1, 0, "caps 53+16+8+18 = 95");

      // Table indices
      table_expect(TblWeight, 5 * 512 + 300, 1, "weight row past core 5");
      table_expect(TblWeight, 4 * 512 + 320, 1, "weight row past core 4");
      table_expect(TblWeight, syn_rows(0) - 1, 0, "last row of core 0");
      table_expect(TblChannel, 256, 1, "channel 256");
      table_expect(TblNeuron, 0 * 256 + 128, 1, "layer 1 neuron 128");
      table_expect(TblNeuron, 3 * 256, 1, "layer 3");

      // A fifth channel on one input
      for (int ch = 0; ch < 4; ch++) begin
        table_expect(TblChannel, ch, 0, "map to the last input", num_channels() - 1);
      end
      table_expect(TblChannel, 4, 1, "fifth channel on the last input", num_channels() - 1);
      check_channel_word(4, -1);
      table_expect(TblChannel, 3, 0, "move channel 3 away", 3);
      table_expect(TblChannel, 4, 0, "fourth channel on the last input", num_channels() - 1);

      // Table writes need PAUSED
      run_engine();
      table_expect(TblChannel, 10, 1, "while running", 10);
      pause_engine();
      table_expect(TblChannel, 10, 0, "paused again", 10);
    endtask

    task table_expect(int table_sel, int index, bit expect_err, string what, int input_idx = -1);
      bit [31:0] words[4];
      bit err;
      if (input_idx >= 0) words[0] = channel_word(8, 6, input_idx, 1, 1);
      else words = '{32'h0102_0304, 0, 0, 0};
      apb.table_write(table_sel, index, words, (table_sel == TblWeight) ? 4 : 1, err);
      check(err == expect_err, $sformatf(
            "table %0d index %0d (%s): PSLVERR %0d, expected %0d",
            table_sel,
            index,
            what,
            err,
            expect_err
            ));
    endtask

    // Reads a channel word back; -1 expects the refused write to have left no mapping
    task check_channel_word(int ch, int input_idx);
      bit [31:0] words[4];
      bit err;
      apb.table_read(TblChannel, ch, words, err);
      check(!err, "channel read refused");
      if (input_idx < 0) begin
        check(!(words[0][ChMappedBit] && words[0][23:16] == 8'(num_channels() - 1)), $sformatf(
              "refused map write took effect on channel %0d", ch));
      end else begin
        check(words[0][23:16] == input_idx, $sformatf(
              "channel %0d maps to %0d, expected %0d", ch, words[0][23:16], input_idx));
      end
    endtask

    // ========================================================================
    // MODEL LOAD
    // ========================================================================
    task test_load_paused_vs_running();
      bit [31:0] words[4];
      bit [31:0] back[4];
      bit err;
      bring_up(8);

      // Refused while a window is open, even with PAUSE set again
      void'(window());
      wait_until(win_t0[0] + 2 * period);
      pause_engine();
      words = '{32'h1111_1111, 32'h2222_2222, 32'h3333_3333, 32'h4444_4444};
      apb.table_write(TblWeight, 1 * 512 + 7, words, 4, err);
      check(err, "weight write accepted with a window open");
      apb.read_expect(RegStatus, 0, 1 << StatPaused, .what("PAUSED with a window open"));
      drain();

      // Accepted when paused
      apb.read_expect(RegStatus, 1 << StatPaused, 1 << StatPaused, .what("PAUSED at rest"));
      apb.table_read(TblWeight, 1 * 512 + 7, back, err);
      check(back != words, "refused weight write took effect");
      apb.table_write(TblWeight, 1 * 512 + 7, words, 4, err);
      check(!err, "weight write refused while paused");
      apb.table_read(TblWeight, 1 * 512 + 7, back, err);
      check(back == words, "weight row does not read back");

      // The new row is used by the next window
      run_engine();
      shower.centre = 7;
      void'(window());
    endtask

    // The window_start lands between weight rows and must be refused
    task test_ws_during_weight_load();
      wait_init();
      load_channels();
      fork
        load_weights();
        begin
          wait_cycles(3000);
          next_window = 0;
          void'(window());
        end
      join
      apb.read_expect(RegIrqStatus, 1 << IrqWinRefused, 1 << IrqWinRefused, .what("refused"));
      apb.set(RegIrqStatus, 1 << IrqWinRefused);
      set_front_end(8, 96, hit_latency, release_delay);
      commit();
      run_engine();
      void'(window());
      expect_nonzero = '{"WIN_REFUSED"};
    endtask

    // ========================================================================
    // DECISION RULES AND NEURON MODES
    // ========================================================================
    task showers(int count);
      shower_e kinds[4] = '{ShowerNarrow, ShowerWide, ShowerDouble, ShowerLate};
      for (int w = 0; w < count; w++) begin
        shower.kind   = kinds[w%4];
        shower.centre = 10 + (w * 53 + int'($urandom_range(30))) % 230;
        shower.peak   = 120 + int'($urandom_range(120));
        void'(window());
      end
    endtask

    task test_rule(int rule, bit spike_mode);
      bring_up(16);
      set_readout(rule, spike_mode, spike_mode ? 3 : 'h1000);
      if (rule == RuleLogitCode) apb.set(RegTrigLogitThr, 16'h0400);
      if (rule != RuleArgmaxCode) apb.set(RegTrigClassMask, 16'h0F0F);
      commit();
      showers(6);
      measure_trigger = (rule == RuleFirstCode && !spike_mode);
    endtask

    task test_reset_mode(bit zero);
      bring_up(16);
      apb.set(RegL1Cfg, layer_cfg('hC0, 0, zero));
      apb.set(RegL2Cfg, layer_cfg('hE0, 0, zero));
      apb.set(RegRoCfg, layer_cfg('hC0, 0, zero) | 1 << CfgSpikeMode);
      apb.set(RegL1Thr, 700);
      commit();
      showers(4);
    endtask

    task test_if_mode();
      bring_up(16);
      apb.set(RegL1Cfg, layer_cfg('h00, 1));
      apb.set(RegL2Cfg, layer_cfg('h00, 1));
      apb.set(RegRoCfg, layer_cfg('h00, 1));
      apb.set(RegL1Thr, 3000);
      commit();
      showers(4);
    endtask

    task test_per_neuron_params();
      bring_up(16);
      pause_engine();
      apply_load_file("dv/tests/cases/neuron_params.load");
      apb.set(RegL1Cfg, layer_cfg('hC0, 0, 0, 1, 1));
      apb.set(RegL2Cfg, layer_cfg('hC0, 0, 0, 1, 0));
      apb.set(RegRoCfg, layer_cfg('hC0, 0, 0, 0, 1) | 1 << CfgSpikeMode);
      commit();
      run_engine();
      showers(4);
    endtask

    task test_scalar_params();
      int decay[4] = '{'h40, 'h80, 'hF0, 'hFF};
      int thr  [4] = '{1, 512, 4096, 32767};
      bring_up(12);
      for (int w = 0; w < 4; w++) begin
        wait_window_started();
        apb.set(RegL1Cfg, layer_cfg(decay[w]));
        apb.set(RegL1Thr, thr[w]);
        apb.set(RegL2Cfg, layer_cfg(decay[3-w]));
        apb.set(RegL2Thr, (thr[3-w] == 32767) ? 2048 : thr[3-w]);
        apb.set(RegRoCfg, layer_cfg(decay[(w+1)%4]));
        commit();
        showers(1);
      end
    endtask

    task test_recurrence(bit enable);
      bring_up(16);
      apb.set(RegL2Cfg, layer_cfg('hC0) | 32'(enable) << CfgRecurEn);
      apb.set(RegL2Thr, 900);
      commit();
      showers(4);
    endtask

    // ========================================================================
    // WINDOWS AND END OF SEQUENCE
    // ========================================================================
    task test_eos_early();
      bring_up(32);
      shower.kind = ShowerNarrow;
      void'(window(5));
      void'(window(0, 0, 95));  // eos in the last cycle of step 0
      void'(window(31));
      void'(window());
    endtask

    // A dense step builds a backlog, then eos closes the window while its steps still wait
    task test_eos_backlogged();
      bring_up(32);
      dense_step = 2;
      void'(window(4));
      dense_step = -1;
      void'(window(1));
      void'(window(3));
    endtask

    task test_back_to_back();
      bring_up(8);
      jitter = hit_latency - 16;
      showers(3);
      wait_window_started();
      set_front_end(1, 96, hit_latency, release_delay);
      commit();
      shower.kind = ShowerWide;
      for (int w = 0; w < 6; w++) void'(window());
      wait_window_started();
      set_front_end(3, 96, hit_latency, release_delay);
      commit();
      showers(3);
      expect_zero = '{"REJ_TIMESTAMP", "REJ_DUPLICATE"};
    endtask

    // One dense step puts the sequencer behind, then one-step windows follow back to back
    task test_one_step_windows(bit rewrite);
      bring_up(4);
      dense_step = 1;
      void'(window());
      dense_step = -1;
      wait_window_started();
      set_front_end(1, 96, hit_latency, release_delay);
      commit();
      for (int w = 0; w < 12; w++) begin
        if (rewrite && w > 0) begin
          wait_window_started();
          apb.set(RegL1Thr, 600 + 100 * w);
          commit();
        end
        shower.centre = 20 * w;
        void'(window());
      end
    endtask

    // ========================================================================
    // HIT PATH
    // ========================================================================
    task test_reject_reasons();
      hit_t hits[$];
      int   tag;
      bring_up(8);
      pause_engine();
      chan_enable[70] = 0;
      load_channels();
      run_engine();
      shower.malformed_permille = 400;
      shower.noise_permille = 60;
      shower.hot = '{70};
      tag = window();

      // A hit after the seal of its step, and one for a tag never opened
      cb_shower_gen::add_hit(hits, 0, 5, 100);
      queue_hits(hits, tag, win_t0[0] + 8 * period + hit_latency + 20);
      hits.delete();
      cb_shower_gen::add_hit(hits, 0, 130, 100);
      queue_hits(hits, (tag + 9) % 32, win_t0[0] + 8 * period + hit_latency + 40);
      stim_end += 200;
      expect_nonzero = '{
          "REJ_PARITY",
          "REJ_RANGE",
          "REJ_TIMESTAMP",
          "REJ_DUPLICATE",
          "REJ_THRESHOLD",
          "MASKED"
      };
    endtask

    // Pile-ups in steps 3 to 5 of every window on every port, among showers. The groups of step
    // 3 start in its first cycle, those of step 5 end in the last cycles before its seal, and
    // those of step 4 do both. A port whose step ends at its seal starts the next step late.
    task test_pileup();
      shower_e kinds[2] = '{ShowerNarrow, ShowerWide};
      bring_up(12);
      for (int w = 0; w < 2; w++) begin
        shower.kind   = kinds[w];
        shower.centre = 10 + (w * 53 + int'($urandom_range(30))) % 230;
        shower.peak   = 120 + int'($urandom_range(120));
        pileup_window();
      end
      expect_zero = '{"REJ_TIMESTAMP", "REJ_DUPLICATE", "MASKED"};
      expect_nonzero = '{"BINNED", "REJ_THRESHOLD"};
      if (pass == 2) check_pileups();
    endtask

    localparam int PileGroups = 10;  // per port and step, fewer at the small size
    localparam int PileFirstStep = 3;
    localparam int PileEdge = 16;  // cycles at the start of a step and before its seal
    localparam int PileMargin = 4;  // between the other hits of a step and its last groups

    typedef enum int {
      PileHead,
      PileSpan,
      PileTail
    } pile_role_e;

    typedef struct {
      int gsn;
      int channel;
      int port;
      pile_role_e role;
      int hits;
      int sum;
      int start;
      int step_end;
      int seal;
    } pile_plan_t;

    pile_plan_t pile_plans[$];

    // Sums 154, 256, 255, 740, 15, 284, 230, 259, 1972 and 3944 at pedestal 8 and threshold 6.
    // The 12 of group 5 stays below the threshold. A repeated amplitude never follows itself,
    // because it would be a duplicate.
    function void pile_amplitudes(int group, ref int amps[$]);
      amps.delete();
      case (group)
        0: amps = '{108, 62};
        1: amps = '{135, 137};
        2: amps = '{88, 93, 98};
        3: amps = '{255, 254, 255};
        4: amps = '{15, 16};
        5: amps = '{200, 12, 100};
        6: amps = '{70, 71, 72, 49};
        7: amps = '{138, 137};
        default: for (int i = 0; i < (group == 8 ? 8 : 16); i++) amps.push_back(255 - i % 2);
      endcase
    endfunction

    // Hits first to last of each group in rounds of one hit per group. The groups start in the
    // first round, or end in the last one with align_end.
    function void pile_rounds(int step, int channels[$], int first, int last, bit align_end,
                              ref hit_t hits[$]);
      int amps[$];
      int count[$];
      int rounds = 0;
      foreach (channels[k]) begin
        pile_amplitudes(k, amps);
        count.push_back((last < amps.size() ? last + 1 : amps.size()) - first);
        if (count[k] > rounds) rounds = count[k];
      end
      for (int r = 0; r < rounds; r++) begin
        foreach (channels[k]) begin
          int i = first + r - (align_end ? rounds - count[k] : 0);
          pile_amplitudes(k, amps);
          if (i >= first && i < first + count[k])
            cb_shower_gen::add_hit(hits, step, channels[k], amps[i]);
        end
      end
    endfunction

    // One hit in every slot of an equal share of first to last, so the hits never queue
    function void pile_spread(ref hit_t hits[$], input int tag, int first, int last);
      int span = last - first + 1;
      foreach (hits[i]) begin
        int slot = span / hits.size();
        int arrival = first + i * span / hits.size();
        if (slot > 1) arrival += int'($urandom_range(slot - 1));
        dig[hits[i].port].push(arrival, hit_word(tag, hits[i].channel, hits[i].ts, hits[i].amp));
      end
    endfunction

    function void pile_send(ref hit_t hits[$], input int tag, int first);
      foreach (hits[i]) begin
        dig[hits[i].port].push(first, hit_word(tag, hits[i].channel, hits[i].ts, hits[i].amp));
      end
    endfunction

    // Opens one window of the programmed LENGTH and queues each port's hits in time order
    function void pileup_window();
      int t0 = next_window;
      int tag;
      int first_gsn = 0;
      int groups = (ch_per_port - 2 < PileGroups) ? ch_per_port - 2 : PileGroups;
      int cursor[NumPortsFull];
      if (t0 < vif.next_cycle + 4) t0 = vif.next_cycle + 4;
      tag = timing.start_in(t0);
      foreach (win_last[w]) first_gsn += win_last[w] + 1;
      for (int p = 0; p < num_ports; p++) cursor[p] = t0 + 1;

      for (int s = 0; s < length; s++) begin
        int start = t0 + s * period + (s == 0);
        int step_end = t0 + (s + 1) * period;
        int seal = step_end + hit_latency;
        int role = s - PileFirstStep;
        hit_t shower_hits[$];
        shower.step_hits(s, length, shower_hits);
        for (int p = 0; p < num_ports; p++) begin
          hit_t head[$];
          hit_t middle[$];
          hit_t tail[$];
          int channels[$];
          int first = (cursor[p] > start) ? cursor[p] : start;
          int last;

          // Groups and their plans
          if (role >= PileHead && role <= PileTail) begin
            for (int k = 0; k < groups; k++) begin
              int amps[$];
              pile_plan_t plan;
              int base = 5 * win_t0.size() + 2 * role + p;
              channels.push_back(p * ch_per_port + (base + 3 * k) % ch_per_port);
              pile_amplitudes(k, amps);
              plan = '{first_gsn + s, channels[k], p, pile_role_e'(role), 0, 0, first,
                       step_end, seal};
              foreach (amps[i]) begin
                int eff = (amps[i] > 8) ? amps[i] - 8 : 0;
                if (eff > 6) begin
                  plan.hits++;
                  plan.sum += eff;
                end
              end
              pile_plans.push_back(plan);
            end
          end
          case (role)
            PileHead: pile_rounds(s, channels, 0, 255, 0, head);
            PileSpan: begin
              pile_rounds(s, channels, 0, 0, 0, head);
              pile_rounds(s, channels, 1, 255, 1, tail);
            end
            PileTail: pile_rounds(s, channels, 0, 255, 1, tail);
            default: ;
          endcase
          foreach (shower_hits[i]) begin
            if (shower_hits[i].port == p && !(shower_hits[i].channel inside {channels}))
              middle.push_back(shower_hits[i]);
          end

          // Arrival
          pile_send(head, tag, first);
          first += head.size();
          if (tail.size() > 0) last = seal - tail.size() - PileMargin - 1;
          else last = (step_end - 1 > first + period / 2) ? step_end - 1 : first + period / 2;
          if (middle.size() > 0) pile_spread(middle, tag, first, last);
          pile_send(tail, tag, seal - tail.size());
          cursor[p] = (tail.size() > 0) ? seal : last + 1;
        end
      end

      win_t0.push_back(t0);
      win_period.push_back(period);
      win_last.push_back(length - 1);
      next_window = t0 + length * period;
      if (next_window + hit_latency > stim_end) stim_end = next_window + hit_latency;
    endfunction

    // Every planned group against the model's PILEUP line of its channel and step, which gives
    // the survivors, their unsaturated sum and the cycles of the first and last survivor
    function void check_pileups();
      int fd;
      string line;
      int partial = 0;
      int found_hits[string];
      int found_sum[string];
      int found_first[string];
      int found_last[string];
      int below[NumPortsFull][3];
      int above[NumPortsFull][3];
      int checked = 0;
      int saturated = 0;
      fd = $fopen(expect_path, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot read %s", expect_path));
        return;
      end
      while ($fgets(line, fd) > 0) begin
        string tokens[$];
        split(line, tokens);
        if (tokens.size() == 0) continue;
        if (tokens[0] inside {"SKIP", "CNTRANGE"}) partial++;
        if (tokens[0] == "PILEUP" && tokens.size() == 7) begin
          string key = {tokens[1], " ", tokens[2]};
          found_hits[key]  = tokens[3].atoi();
          found_sum[key]   = tokens[4].atoi();
          found_first[key] = tokens[5].atoi();
          found_last[key]  = tokens[6].atoi();
        end
      end
      $fclose(fd);
      check(partial == 0, "the model checks the run only in part");
      check(found_hits.size() == pile_plans.size(), $sformatf(
            "the model finds %0d pile-ups, %0d planned", found_hits.size(), pile_plans.size()));

      foreach (pile_plans[i]) begin
        pile_plan_t plan = pile_plans[i];
        string key = $sformatf("%0d %0d", plan.gsn, plan.channel);
        string where = $sformatf("channel %0d in GSN %0d", plan.channel, plan.gsn);
        bit early;
        bit late;
        bit placed;
        if (!found_hits.exists(key)) begin
          tb_error($sformatf("no pile-up of %s", where));
          continue;
        end
        checked++;
        check(found_hits[key] == plan.hits && found_sum[key] == plan.sum, $sformatf(
              "%s sums %0d hits to %0d, planned %0d to %0d", where, found_hits[key],
              found_sum[key], plan.hits, plan.sum));
        early = found_first[key] >= plan.start && found_first[key] < plan.start + PileEdge;
        late = found_last[key] >= plan.seal - PileEdge && found_last[key] < plan.seal;
        case (plan.role)
          PileHead: placed = early && found_last[key] < plan.step_end;
          PileSpan: placed = early && late;
          default: placed = late && found_first[key] >= plan.step_end;
        endcase
        check(placed, $sformatf("%s taken from cycle %0d to %0d, step from %0d, seal %0d", where,
                                found_first[key], found_last[key], plan.start, plan.seal));
        if (found_sum[key] > 255) begin
          above[plan.port][plan.role]++;
          saturated++;
        end else below[plan.port][plan.role]++;
      end

      // Several channels of each kind on every port at every place in the step
      for (int p = 0; p < num_ports; p++) begin
        for (int r = PileHead; r <= PileTail; r++) begin
          pile_role_e role = pile_role_e'(r);
          check(below[p][r] >= 2 && above[p][r] >= 2, $sformatf(
                "port %0d, %s: %0d sums up to 255 and %0d above", p, role.name(), below[p][r],
                above[p][r]));
        end
      end
      $display("PILE-UP %0d of %0d planned sums found, %0d of them saturated", checked,
               pile_plans.size(), saturated);
    endfunction

    task test_pool_cross_group();
      for (int ch = 62; ch < 66; ch++) chan_input[ch] = 62;
      chan_input[66] = 63;
      chan_input[67] = 65;
      bring_up(12);
      shower.kind   = ShowerNarrow;
      shower.centre = 64;
      void'(window());
      dense_step = 3;
      void'(window());
    endtask

    task test_pool_one_lane();
      for (int ch = 0; ch < 256; ch++) chan_input[ch] = ch / 4;
      bring_up(10);
      dense_step = 4;
      showers(2);
    endtask

    // Same hits, different arrival inside the allowance, and the runner compares the outputs of
    // the two runs. A timestamp rejection in either run would make them differ for a reason
    // other than the arrival order, so none is allowed.
    task test_arrival_jitter(int late_cycles);
      int hit_seed = 77;
      bring_up(12);
      jitter = late_cycles;
      for (int w = 0; w < 3; w++) begin
        hit_t hits[$];
        int t0 = next_window;
        int tag;
        if (t0 < vif.next_cycle + 4) t0 = vif.next_cycle + 4;
        tag = timing.start_in(t0);
        shower.kind = (w == 1) ? ShowerWide : ShowerNarrow;
        shower.centre = 40 + 70 * w;
        for (int s = 0; s < 12; s++) begin
          hits.delete();
          void'($urandom(hit_seed + 100 * w + s));
          shower.step_hits(s, 12, hits);
          void'($urandom(late_cycles * 1000 + 100 * w + s));
          queue_hits(hits, tag, t0 + s * period);
        end
        win_t0.push_back(t0);
        win_period.push_back(period);
        win_last.push_back(11);
        next_window = t0 + 12 * period;
        stim_end = next_window + hit_latency;
      end
      expect_zero = '{"REJ_TIMESTAMP"};
    endtask

    // ========================================================================
    // STEP BUDGET AND OVERLOAD
    // ========================================================================
    task test_step_budget_nominal();
      bring_up(12);
      pattern = PatNominal;
      void'(window());
      measure_nominal = 1;
    endtask

    // Zero reset keeps the dense step from leaving the layers firing in the steps after it
    task test_dense_step();
      bring_up(24);
      apb.set(RegL1Cfg, layer_cfg('hC0, 0, 1));
      apb.set(RegL2Cfg, layer_cfg('hC0, 0, 1));
      commit();
      pattern = PatNominal;
      dense_step = 5;
      void'(window());
      measure_nominal = 1;
      measure_dense   = 1;
    endtask

    // Two dense windows back to back shed across their boundary, then nominal traffic
    task test_burst_shed();
      bring_up(16);
      shower.kind = ShowerDense;
      shower.peak = 200;
      shower.noise_permille = 0;
      void'(window());
      void'(window());
      pattern = PatNominal;
      void'(window());
      expect_nonzero = '{"SHED_STEPS", "SHED"};
    endtask

    // ========================================================================
    // NOISE CONDITIONER
    // ========================================================================
    task test_stuck_eight();
      int stuck_channels [8] = '{3, 7, 11, 12, 19, 23, 28, 31};
      int onset;
      int masked_at = -1;
      bring_up(12);
      foreach (stuck_channels[i]) shower.stuck.push_back(stuck_channels[i]);
      shower.kind   = ShowerNarrow;
      shower.centre = 180;
      for (int w = 0; w < 7; w++) void'(window());
      onset = win_t0[0];

      // Masks polled once per step
      for (int s = 0; s < 84 && masked_at < 0 && !apb.aborted; s++) begin
        bit [31:0] auto_mask;
        bit [31:0] stuck_mask;
        bit all_masked = 1;
        wait_until(onset + s * period + period / 2);
        apb.get(RegMaskStatus, auto_mask);
        apb.get(RegStuckStatus, stuck_mask);
        foreach (stuck_channels[i]) begin
          if (!(auto_mask[stuck_channels[i]] | stuck_mask[stuck_channels[i]])) all_masked = 0;
        end
        if (all_masked) masked_at = s;
      end
      $display("TARGET steps until eight stuck channels are masked: %0d, limit 64", masked_at);
      check(masked_at >= 0 && masked_at <= 64, "eight stuck channels not masked within 64 steps");
      expect_nonzero = '{"STUCK_EVENTS", "MASKED"};
    endtask

    // Hot channels are masked, go quiet, and are released while a burst runs next to them
    task test_mask_release_burst();
      bring_up(20);
      apb.set(RegMaskCfg, 16 | 4 << 8 | 200 << 16);
      apb.set(RegReleaseSteps, 24);
      shower.hot = '{40, 41, 42, 43};
      shower.kind = ShowerNarrow;
      shower.centre = 200;
      void'(window());
      void'(window());
      shower.hot.delete();
      shower.noise_permille = 5;
      void'(window());
      void'(window());
      shower.burst_first = 0;
      shower.burst_last  = 19;
      shower.burst_low   = 30;
      shower.burst_high  = 60;
      void'(window());
      shower.burst_first = -1;
      void'(window());
      expect_nonzero = '{"MASKED"};
    endtask

    task test_saturated_subtract();
      weight_set = WeightStrong;
      bring_up(10);
      apb.set(RegL1Cfg, layer_cfg('hFF));
      apb.set(RegL1Thr, 32767);
      apb.set(RegL2Thr, 32767);
      commit();
      shower.kind = ShowerWide;
      shower.peak = 250;
      void'(window());
      wait_window_started();
      apb.set(RegL1Thr, 1);
      apb.set(RegL2Thr, 1);
      apb.set(RegRoCfg, layer_cfg('hC0) | 1 << CfgSpikeMode);
      apb.set(RegRoThr, 1);
      commit();
      void'(window());
    endtask

    // ========================================================================
    // WEIGHT ERRORS
    // ========================================================================
    task test_weight_flip();
      bring_up(12);
      shower.hot = '{20, 90};
      shower.kind = ShowerNarrow;
      shower.centre = 150;
      void'(window());
      void'(window());
      wait_until(win_t0[0] + 5 * period + 20);

      // Two bits of one half row of input 20 in core 0, one bit of input 90 in core 2
      void'(flip_weight_bit(0, 3, 20));
      void'(flip_weight_bit(0, 17, 20));
      void'(flip_weight_bit(2, 100, 90));
      expect_poisoned = 1;
      expect_nonzero  = '{"DED", "SEC_CORRECTED"};
    endtask

    // ========================================================================
    // TRIGGER
    // ========================================================================
    task test_trig_latency();
      int latency[4] = '{0, 40, 350, 1000};
      bring_up(8);
      set_readout(RuleFirstCode, 0, 'h0800);
      shower.kind = ShowerNarrow;
      shower.peak = 240;
      for (int w = 0; w < 4; w++) begin
        wait_window_started();
        set_trig_latency(latency[w]);
        commit();
        shower.centre = 30 + 60 * w;
        void'(window(-1, 1100));
      end
    endtask

    task test_trig_late();
      bring_up(8);
      set_readout(RuleArgmaxCode, 0);
      set_trig_latency(12);
      commit();
      showers(3);
      expect_nonzero = '{"TRIG_LATE"};
    endtask

    task test_trig_latency_zero();
      bring_up(8);
      set_readout(RuleFirstCode, 0, 'h0800);
      set_trig_latency(0);
      commit();
      shower.kind = ShowerNarrow;
      shower.peak = 240;
      for (int w = 0; w < 4; w++) begin
        shower.centre = 25 + 55 * w;
        void'(window());
      end
      measure_trigger = 1;
    endtask

    // ========================================================================
    // RECORD OUTPUT
    // ========================================================================
    task test_axi_backpressure();
      bring_up(4);
      sink.ready_percent = 25;
      showers(8);
      wait_until(next_window + release_delay + 2000);
      sink.ready_percent = 100;
    endtask

    task test_record_fifo_full();
      bring_up(1);
      sink.hold_until = 1 << 30;
      showers(12);
      wait_until(next_window + release_delay + 2000);
      apb.read_expect(RegIrqStatus, 1 << IrqRecDrop, 1 << IrqRecDrop, .what("record dropped"));
      sink.hold_until = 0;
      expect_nonzero  = '{"RECORDS_DROPPED"};
    endtask

    // ========================================================================
    // RESET
    // ========================================================================
    localparam int StateReadCycles = 3 * (NumCounters + 1) + 8;  // counters and IRQ_STATUS

    // Every counter, IRQ_STATUS and the given MASK_STATUS and STUCK_STATUS words. Read from cycle
    // 0 while init runs, up to 42 of them end before init does, so the first STATUS poll after
    // them falls on the cycle it would have without them.
    task read_engine_state(int words[$]);
      bit [31:0] value;
      for (int i = 0; i < NumCounters; i++) apb.get(RegCounters + 16'(4 * i), value);
      apb.get(RegIrqStatus, value);
      foreach (words[k]) begin
        apb.get(RegMaskStatus + 16'(4 * words[k]), value);
        apb.get(RegStuckStatus + 16'(4 * words[k]), value);
      end
    endtask

    // Live registers and shadows after a reset
    task read_reset_registers();
      bit [15:0] regs[$] = config_registers();
      bit [31:0] value;
      regs.push_front(RegStatus);
      regs.push_front(RegCtrl);
      foreach (regs[i]) apb.get(regs[i], value);
    endtask

    // State reads that end before the given cycle, so a reset planned for it stays there
    task read_state_before(int cycle, int words[$]);
      wait_until(cycle - StateReadCycles - 6 * words.size());
      read_engine_state(words);
      check(vif.next_cycle < cycle, $sformatf("state reads end in cycle %0d, planned before %0d",
                                              vif.next_cycle, cycle));
    endtask

    // Windows of four steps with a trigger latency above the release delay. The reset falls in
    // window 4, after the records and triggers of windows 0 and 1, while the record of window 2
    // waits on TREADY and its trigger is still pending. Both are lost. Hot and stuck channels
    // are masked before the reset, and several settings differ from their reset values.
    task test_reset_mid_traffic();
      int open_tag;
      int words[$];
      int none[$];
      bit [31:0] value;
      bring_up(4);
      apb.set(RegMaskCfg, 6 | 2 << 8 | 3 << 16);
      apb.set(RegReleaseSteps, 40);
      apb.set(RegStepBudget, 200);
      apb.set(RegIrqEnable, 'h7FF);
      apb.set(RegL1Thr, 900);
      set_trig_latency(600);
      commit();
      shower.hot = '{num_channels() - 3};
      shower.stuck = '{2, num_channels() / 2 + 1};
      showers(5);
      open_tag = (timing.tag + (1 << TagW) - 1) % (1 << TagW);
      wait_until(win_t0[2] + 4 * period + release_delay);
      sink.hold_until = 1 << 30;
      read_state_before(win_t0[2] + 4 * period + trig_latency - 20, none);
      wait_until(win_t0[2] + 4 * period + trig_latency - 20);
      check(vif.m_axis_tvalid, "no record waits at the reset");
      apb.get(counter_addr("TRIGGERS"), value);
      apb.get(RegStuckStatus, value);
      apb.get(RegMaskStatus + 16'(4 * ((num_channels() - 3) / 32)), value);
      do_reset(5);
      sink.hold_until = 0;

      // Access and a hit of the window that was open in the first cycle after reset
      dig[0].push(0, hit_word(open_tag, 5, 0, 120));
      vif.hit_valid[0]  = 1'b1;
      vif.hit_data[0]   = hit_word(open_tag, 5, 0, 120);
      dig[0].presenting = 1;
      apb.read_expect(RegId, 32'hCB5E_0100, .what("in cycle 0"));
      for (int k = 0; k < (num_channels() + 31) / 32; k++) words.push_back(k);
      read_engine_state(words);
      read_reset_registers();
      sink.ready_percent = 100;
      stim_end = 0;

      // The tag of the window open at the reset is free again
      shower.hot.delete();
      shower.stuck.delete();
      bring_up(4);
      timing.tag = open_tag;
      showers(2);
      expect_nonzero = '{"BINNED", "REJ_TIMESTAMP"};
    endtask

    // The timing system keeps counting tags through a reset of the engine
    task test_tag_survives_reset();
      bring_up(8);
      showers(3);
      wait_until(win_t0[2] + 3 * period);
      check(timing.pulses % 2 == 1, $sformatf(
            "reset after %0d window_start pulses, an odd count is needed", timing.pulses));
      do_reset(3);
      stim_end = 0;
      bring_up(8);
      check(timing.tag != 0, "tag restarted at zero");
      showers(2);
      expect_nonzero = '{"BINNED"};
    endtask

    // Two windows of four steps at TRIG_LATENCY 0, so the trigger of window 1 issues in E + 3 of
    // its last step. The reset falls in E + 6, found from that trigger, which leaves the readout
    // write-back in E + 5 as the last cycle before it. Every step of both windows, the record
    // in E + 4 and both triggers must match the model.
    task test_reset_after_write_back();
      int none[$];
      int last_gsn = 2 * 4 - 1;
      int issue;
      int model_start;
      int model_cycles;
      bring_up(4);
      shower.kind = ShowerWide;
      shower.centre = num_channels() / 2;
      shower.peak = 200;
      repeat (2) void'(window());
      read_state_before(win_t0[1] + 4 * period + release_delay, none);
      while (obs_trig.size() < 2 && vif.next_cycle < win_t0[1] + 4 * period + 4 * release_delay)
        @(negedge vif.clk);
      check(obs_trig.size() == 2, $sformatf("%0d triggers before the reset, expected 2",
                                            obs_trig.size()));
      if (obs_trig.size() < 2) return;
      issue = obs_trig[1];
      wait_until(issue + 2);
      check(vif.next_cycle == issue + 2, $sformatf(
            "the reset cannot fall in cycle %0d, the next free cycle is %0d", issue + 3,
            vif.next_cycle + 1));
      do_reset(4);

      // The sequencer's own report and the model must both end the step in I - 3
      if (!$test$plusargs("ports_only")) begin
        cb_hook_collector ended = segments[segments.size()-1].hooks;
        int k = ended.step_gsn.size() - 1;
        check(k >= 0 && ended.step_gsn[k] == last_gsn &&
              ended.step_start[k] + ended.step_cycles[k] == issue - 3, $sformatf(
              "the last step reported before the reset is not GSN %0d ending in %0d", last_gsn,
              issue - 3));
      end
      if (pass == 2) begin
        check(model_step(last_gsn, model_start, model_cycles) &&
              model_start + model_cycles == issue - 3, $sformatf(
              "the model's segment 0 does not end step %0d in %0d", last_gsn, issue - 3));
      end

      stim_end = 0;
      bring_up(4);
      void'(window());
      expect_nonzero = '{"BINNED"};
    endtask

    // ========================================================================
    // RANDOM
    // ========================================================================
    task test_random_showers();
      bring_up(16);
      shower.malformed_permille = 50;
      shower.hot = '{int'($urandom_range(255))};
      jitter = int'($urandom_range(hit_latency - 16));
      for (int w = 0; w < 6; w++) begin
        int len = 1 + int'($urandom_range(15));
        if (len != length) begin
          wait_window_started();
          set_front_end(len, 96, hit_latency, release_delay);
          commit();
        end
        showers(1);
      end
    endtask

    // ========================================================================
    // TRAINED MODEL
    // ========================================================================
    // The load file brings its own tables, weights and shadows
    task test_trained_showers();
      bit [31:0] value;
      string path;
      path = "dv/tests/cases/shower_model.txt";
      if (load_path != "") path = load_path;
      wait_init();
      apply_load_file(path);
      apb.get(RegWinLength, value);
      length = int'(value);
      apb.get(RegStepPeriod, value);
      period = int'(value);
      apb.get(RegHitLatency, value);
      hit_latency = int'(value);
      apb.get(RegReleaseDelay, value);
      release_delay = int'(value);
      commit();
      run_engine();
      shower.noise_permille = 10;
      showers(8);
    endtask

    // ========================================================================
    // CORNER CASES
    // ========================================================================
    // Opens a window at the next free cycle and leaves its hits to the caller
    function int open_window(output int t0, input int steps = length);
      t0 = next_window;
      if (t0 < vif.next_cycle + 4) t0 = vif.next_cycle + 4;
      win_t0.push_back(t0);
      win_period.push_back(period);
      win_last.push_back(steps - 1);
      next_window = t0 + steps * period;
      if (next_window + hit_latency > stim_end) stim_end = next_window + hit_latency;
      return timing.start_in(t0);
    endfunction

    function int step_index(int gsn);
      foreach (hooks.step_gsn[i]) if (hooks.step_gsn[i] == gsn) return i;
      return -1;
    endfunction

    task wait_records(int count, int limit = 20000);
      int waited = 0;
      while (obs_rec.size() < count && waited < limit) begin
        @(negedge vif.clk);
        waited++;
      end
      check(obs_rec.size() >= count, $sformatf("record %0d not delivered", count - 1));
    endtask

    task expect_pq_used(int used, string what);
      bit [31:0] status;
      apb.get(RegStatus, status);
      check(int'(status[18:16]) == used, $sformatf(
            "PQ_USED %0d %s, expected %0d", status[18:16], what, used));
    endtask

    // Lane 0 takes all four ports: input i gathers channel i of every port
    task test_lane_intake();
      for (int p = 0; p < num_ports; p++) begin
        for (int i = 0; i < 48; i++) chan_input[p*ch_per_port+i] = i;
      end
      bring_up(24);

      // Without decay each step stands alone. Inputs 0 to 31 (four hits of 10) fire layer 1
      // neurons 0 to 15 and inputs 32 to 47 (four hits of 7) stay below threshold, so every
      // step is (48, 16, 8).
      apb.set(RegL1Cfg, layer_cfg('h00));
      commit();
      intake_window();
      measure_nominal = 1;
      measure_ready   = 1;
    endtask

    // 48 hits per port and step, one every other cycle
    function void intake_window();
      int t0;
      int tag = open_window(t0);
      for (int s = 0; s < length; s++) begin
        for (int p = 0; p < num_ports; p++) begin
          int order[$];
          for (int i = 0; i < 48; i++) order.push_back(i);
          order.shuffle();
          foreach (order[k]) begin
            int amp = (order[k] < 32) ? 18 : 15;
            dig[p].push(t0 + s * period + 1 + 2 * k + p % 2,
                        hit_word(tag, p * ch_per_port + order[k], s, amp));
          end
        end
      end
    endfunction

    int straggler_t0;
    bit [31:0] straggler_word;

    // One-step windows A, B and C back to back with HIT_LATENCY above the period. A straggler
    // of A reaches port 0 at T0(A) + 200 while C's first hits arrive on the other ports.
    task test_three_live_windows();
      int t0[3];
      int tags[3];
      hit_latency   = 150;
      release_delay = 448;
      bring_up(1);
      for (int w = 0; w < 3; w++) tags[w] = open_window(t0[w]);
      straggler_t0 = t0[0];

      // Prompt hits of A and B
      for (int k = 0; k < 8; k++) begin
        dig[0].push(t0[0] + 4 + 6 * k, hit_word(tags[0], 8 + k, 0, 100 + 12 * k));
        dig[1].push(t0[0] + 10 + 6 * k, hit_word(tags[0], 70 + k, 0, 150));
        dig[2].push(t0[1] + 6 + 6 * k, hit_word(tags[1], 140 + k, 0, 160));
      end
      for (int k = 0; k < 12; k++) begin
        dig[1].push(t0[1] + 4 + 5 * k, hit_word(tags[1], 90 + k, 0, 120 + 8 * k));
      end

      // Port 0 carries the straggler, then B, then C, as ports deliver in window order
      straggler_word = hit_word(tags[0], 20, 0, 170);
      dig[0].push(t0[0] + 200, straggler_word);
      for (int k = 0; k < 4; k++) begin
        dig[0].push(t0[0] + 204 + 4 * k, hit_word(tags[1], 30 + k, 0, 140));
      end
      for (int k = 0; k < 8; k++) begin
        dig[0].push(t0[0] + 224 + 3 * k, hit_word(tags[2], 40 + k, 0, 150));
      end

      // C from its second cycle on, since a hit in T0 cannot see its own window yet
      for (int k = 0; k < 16; k++) begin
        dig[3].push(t0[2] + 2 + 2 * k, hit_word(tags[2], 200 + k, 0, 90 + 8 * k));
      end
      for (int k = 0; k < 8; k++) begin
        dig[2].push(t0[2] + 4 + 3 * k, hit_word(tags[2], 160 + k, 0, 130));
        dig[1].push(t0[2] + 6 + 3 * k, hit_word(tags[2], 110 + k, 0, 110));
      end
    endtask

    // Table commands are refused after the window has ended until its record is out
    task test_paused_waits_for_record();
      int weight_index = 1 * 512 + 40;  // input 40 in core 1, neuron 20 on lane 4
      bit [31:0] original[4] = '{0, 32'h0000_0040, 0, 0};
      bit [31:0] words[4] = '{0, 32'h0000_7F00, 0, 0};
      bit [31:0] channel[4] = '{0, 0, 0, 0};
      bit [31:0] back[4];
      bit err;
      bring_up(1);
      shower.kind   = ShowerNarrow;
      shower.centre = 40;
      shower.peak   = 200;
      void'(window());
      wait_window_started();
      pause_engine();

      // Window over in real time, its only step still waiting for release
      wait_until(win_t0[0] + period + 8);
      apb.read_expect(RegStatus, 0, 1 << StatPaused | 1 << StatWindowOpen,
                      .what("window over, record pending"));
      apb.table_write(TblWeight, weight_index, words, 4, err);
      check(err, "weight write accepted before the record");
      channel[0] = channel_word(8, 6, 41, 1, 0);
      apb.table_write(TblChannel, 41, channel, 1, err);
      check(err, "channel write accepted before the record");
      check(step_index(0) < 0 && obs_rec.size() == 0,
            "the step ended before both writes were tried");

      // Accepted once the record is out, and the refused writes left nothing behind
      wait_records(1);
      wait_cycles(2);
      apb.read_expect(RegStatus, 1 << StatPaused, 1 << StatPaused, .what("after the record"));
      apb.table_read(TblWeight, weight_index, back, err);
      check(back == original, "refused weight write took effect");
      apb.table_read(TblChannel, 41, back, err);
      check(back[0][25:0] == channel_word(8, 6, 41, 1, 1) & 32'h03FF_FFFF,
            "refused channel write took effect");
      apb.table_write(TblWeight, weight_index, words, 4, err);
      check(!err, "weight write refused after the record");
      apb.table_write(TblChannel, 41, channel, 1, err);
      check(!err, "channel write refused after the record");
      apb.table_read(TblWeight, weight_index, back, err);
      check(back == words, "weight row does not read back");
      apb.table_read(TblChannel, 41, back, err);
      check(back[0][25:0] == channel[0][25:0], "channel word does not read back");

      // The next window sees the new row and the disabled channel
      run_engine();
      void'(window());
      expect_nonzero = '{"MASKED"};
    endtask

    // B shares A's entry after A's record; C commits new thresholds while B's steps still wait
    task test_param_entry_freeing();
      bring_up(4);
      shower.kind = ShowerWide;
      shower.peak = 200;
      shower.centre = 70;
      void'(window());
      wait_records(1);
      wait_cycles(200);
      expect_pq_used(1, "after A's record");

      next_window = vif.next_cycle + 8;
      shower.centre = 150;
      void'(window());
      wait_window_started();
      expect_pq_used(1, "with B sharing A's entry");
      apb.set(RegL1Thr, 400);
      apb.set(RegL2Thr, 500);
      commit();
      shower.centre = 100;
      void'(window());
      wait_window_started();
      wait_cycles(2);
      check(obs_rec.size() == 1, "B's record out before C started");
      expect_pq_used(2, "with B pending and C started");

      // Later windows, one more commit among them
      shower.centre = 200;
      void'(window());
      wait_window_started();
      apb.set(RegL1Thr, 1024);
      commit();
      shower.kind = ShowerNarrow;
      shower.centre = 30;
      void'(window());
      shower.centre = 120;
      void'(window());
    endtask

    // Two of three thresholds written, a window starts, then the third and COMMIT
    task test_param_set_split();
      bring_up(8);
      apb.set(RegRoCfg, layer_cfg('hC0) | 1 << CfgSpikeMode);
      commit();
      shower.kind = ShowerWide;
      shower.peak = 220;
      shower.centre = 60;
      void'(window());
      wait_window_started();
      apb.set(RegL1Thr, 500);
      apb.set(RegL2Thr, 600);
      shower.centre = 120;
      void'(window());
      wait_window_started();
      apb.read_expect(RegStatus, 0, 1 << StatCommitPending, .what("before the third threshold"));
      apb.set(RegRoThr, 300);
      commit();
      apb.read_expect(RegStatus, 1 << StatCommitPending, 1 << StatCommitPending,
                      .what("after COMMIT"));
      void'(window());
      shower.centre = 180;
      void'(window());
    endtask

    // Three dense steps put more than eight released steps behind the sequencer, so the steps
    // after them run in shed mode. Their 40-input cut falls among values 48 to 63, which share
    // the upper nibble, and splits the pair of 55s on channels 14 and 15.
    function void cut_step_hits(int step, bit dense, ref hit_t hits[$]);
      if (dense) begin
        for (int ch = 0; ch < num_channels(); ch++) cb_shower_gen::add_hit(hits, step, ch, 230);
        return;
      end
      for (int ch = 0; ch < 32; ch++) cb_shower_gen::add_hit(hits, step, ch, 8 + 48 + ch / 2);
      for (int ch = 200; ch < 223; ch++) cb_shower_gen::add_hit(hits, step, ch, 200);
    endfunction

    // Inputs 14 and 15, the tied pair, feed neurons 7 and 20 alone, each strong enough to fire
    // its neuron on its own. Zero reset keeps a neuron whose input was shed from firing.
    localparam int NibbleKept = 7;
    localparam int NibbleShed = 20;
    localparam int NibbleWeight = 80;

    task nibble_weights();
      bit err;
      bit [31:0] words[4];
      int neuron[2] = '{NibbleKept, NibbleShed};
      pause_engine();
      for (int core = 0; core < 2; core++) begin
        for (int row = 14; row < 16; row++) begin
          for (int lane = 0; lane < core_lanes; lane++) begin
            bit fed = core * core_lanes + lane == neuron[row-14];
            words[lane/4][8*(lane%4)+:8] = fed ? 8'(NibbleWeight) : 8'(0);
          end
          apb.table_write(TblWeight, core * 512 + row, words, 4, err);
          check(!err, $sformatf("weight row %0d of core %0d refused", row, core));
        end
      end
      run_engine();
    endtask

    task test_shed_cut_equal_nibble();
      bring_up(16);
      nibble_weights();
      apb.set(RegL1Cfg, layer_cfg('hC0, 0, 1));
      commit();
      for (int w = 0; w < 2; w++) begin
        int t0;
        int tag = open_window(t0);
        for (int s = 0; s < length; s++) begin
          hit_t hits[$];
          cut_step_hits(s, w == 0 && s < 3, hits);
          queue_hits(hits, tag, t0 + s * period);
        end
      end
      expect_nonzero = '{"SHED_STEPS", "SHED"};
    endtask

    // Every shed step after the dense ones keeps input 14 of the tie and sheds input 15, and
    // every unshed step keeps both
    function void nibble_checks(ref string lines[string]);
      int cut = 0;
      int whole = 0;
      foreach (hooks.step_gsn[i]) begin
        int g = hooks.step_gsn[i];
        string key = $sformatf("SPK L1 %0d", g);
        bit [127:0] spikes = '0;
        if (g < 3) continue;
        if (!lines.exists(key)) begin
          tb_error($sformatf("no layer 1 spikes for step %0d", g));
          continue;
        end
        void'($sscanf(lines[key], "%h", spikes));
        if (hooks.step_shed[i]) begin
          cut++;
          check(hooks.step_counts[i][0] == 40 && spikes[NibbleKept] && !spikes[NibbleShed],
                $sformatf("shed step %0d kept %0d inputs, spikes %s, input 14 of the tie must be kept and 15 shed",
                          g, hooks.step_counts[i][0], lines[key]));
        end else begin
          whole++;
          check(spikes[NibbleKept] && spikes[NibbleShed], $sformatf(
                "unshed step %0d spikes %s, expected neurons %0d and %0d", g, lines[key],
                NibbleKept, NibbleShed));
        end
      end
      $display("NIBBLE %0d shed steps kept input 14 of the tie and shed 15, %0d unshed steps kept both",
               cut, whole);
      check(cut > 0 && whole > 0, "no shed and unshed step after the dense steps to compare");
    endfunction

    // Eight channels fire with a fixed amplitude through four 16-step windows, then stop.
    // Stuck detection is off, so only the occupancy history can mask them.
    task test_occupancy_short_windows();
      int stuck_channels[8] = '{5, 17, 70, 99, 130, 161, 200, 250};
      shower_e kinds[3] = '{ShowerNarrow, ShowerWide, ShowerDouble};
      int firing_steps = 64;
      int onset;
      int masked_at = -1;
      int released_at = -1;
      bring_up(16);
      apb.set(RegMaskCfg, 48 | 40 << 8 | 0 << 16);
      apb.set(RegReleaseSteps, 32);
      foreach (stuck_channels[i]) shower.stuck.push_back(stuck_channels[i]);
      for (int w = 0; w < 7; w++) begin
        if (w * length == firing_steps) shower.stuck.delete();
        shower.kind = kinds[w%3];
        shower.centre = 30 + 37 * w;
        void'(window());
      end
      onset = win_t0[0];

      // Masks polled once per step
      for (int s = 0; s < 7 * length && released_at < 0 && !apb.aborted; s++) begin
        bit [31:0] mask[8];
        int masked = 0;
        wait_until(onset + s * period + period / 2);
        for (int k = 0; k < 8; k++) apb.get(RegMaskStatus + 16'(4 * k), mask[k]);
        foreach (stuck_channels[i]) masked += mask[stuck_channels[i]/32][stuck_channels[i]%32];
        if (masked_at < 0 && masked == 8) masked_at = s;
        if (masked_at >= 0 && s >= firing_steps && masked == 0) released_at = s;
      end
      $display("TARGET steps until eight channels are masked in 16-step windows: %0d, limit 64",
               masked_at);
      $display("TARGET steps after they stop until all eight are released: %0d",
               released_at < 0 ? -1 : released_at - firing_steps);
      check(masked_at >= 0 && masked_at <= 64, "eight stuck channels not masked within 64 steps");
      check(released_at >= 0, "stuck channels not released after they stopped");
      expect_nonzero = '{"MASKED"};
    endtask

    // Core 7 holds layer 1 neurons 112 to 127, fed by channels 224 to 255 only. The showers stay
    // clear of them, so its membranes stay at zero and a flipped low bit cannot change a spike
    // or a stored value (decay 0x80 rounds a single LSB back to zero).
    task test_membrane_parity();
      int target;
      int k;
      bring_up(12);
      apb.set(RegL1Cfg, layer_cfg('h80));
      commit();
      shower.kind = ShowerNarrow;
      shower.noise_permille = 0;
      shower.peak = 200;
      for (int w = 0; w < 3; w++) begin
        shower.centre = 50 + 40 * w;
        void'(window());
      end

      // After step 5 of window 1 has ended and before step 6 reads the row
      target = length + 5;
      k = step_index(target);
      while (k < 0) begin
        @(negedge vif.clk);
        k = step_index(target);
      end
      wait_until(hooks.step_start[k] + hooks.step_cycles[k] + 1);
      void'(flip_membrane_bit(7, 0, 0));
    endtask

    function bit flip_membrane_bit(int core, int slot, int bit_index);
      string key_core = $sformatf("g_core[%0d].", core);
      string key_ram = "u_membrane";
      foreach (ff_probes[k]) begin
        bit in_core = 0;
        bit is_membrane = 0;
        for (int i = 0; i + key_core.len() <= k.len(); i++) begin
          if (k.substr(i, i + key_core.len() - 1) == key_core) in_core = 1;
        end
        for (int i = 0; i + key_ram.len() <= k.len(); i++) begin
          if (k.substr(i, i + key_ram.len() - 1) == key_ram) is_membrane = 1;
        end
        if (!in_core || !is_membrane) continue;
        // The probe flips the bit at the coming edge, so reads issued from the cycle after it
        // see the flip and the line carries the cycle of that edge
        $display("MEMBRANE RAM %s (%0dx%0d), flip of slot %0d bit %0d in cycle %0d", k,
                 ff_probes[k].depth(), ff_probes[k].width(), slot, bit_index, vif.next_cycle);
        stim($sformatf("MFLIP %0d %0d %0d %0d", vif.next_cycle, core, slot, bit_index));
        ff_probes[k].flip(slot, bit_index);
        return 1;
      end
      tb_error($sformatf("membrane store of core %0d not found", core));
      return 0;
    endfunction

    // ========================================================================
    // REQUESTS THAT MEET
    // ========================================================================
    // Starts at the falling edge before the cycle ahead of the target, so a zero-wait write
    // completes exactly in the target cycle
    task write_at(int cycle, bit [15:0] addr, bit [31:0] data);
      check(vif.next_cycle <= cycle - 1, $sformatf(
            "write to 0x%03h for cycle %0d scheduled too late", addr, cycle));
      wait_until(cycle - 1);
      apb.immediate = 1;
      apb.write_expect(addr, data, 0);
      check(vif.cycle_now == cycle, $sformatf(
            "write to 0x%03h completed in cycle %0d, not %0d", addr, vif.cycle_now, cycle));
    endtask

    function int last_t0();
      return win_t0[win_t0.size()-1];
    endfunction

    task test_start_meets_apb_and_eos();
      int t0;
      int tag;

      // Refused during init
      void'(timing.start_in(40));
      wait_init();
      load_channels();
      load_weights();
      set_front_end(4, 96, hit_latency, release_delay);
      commit();

      // PAUSE cleared in the cycle of a start
      t0 = vif.next_cycle + 8;
      void'(timing.start_in(t0));
      write_at(t0, RegCtrl, 0);
      next_window = t0 + 16;

      // Tag of A reused after A closed, before its last step is sealed
      shower.kind = ShowerNarrow;
      shower.centre = 60;
      tag = window();
      timing.tag = tag;
      void'(timing.start_in(next_window + 10));
      next_window += 20;

      // B starts without a pending commit, so the COMMIT of its first cycle belongs to C. The
      // shadow write waits for A's start, because it would withdraw A's commit before it.
      write_at(win_t0[win_t0.size()-1] + 2, RegL1Thr, 700);
      shower.centre = 120;
      void'(window(-1, 8));
      write_at(last_t0(), RegCommit, 1);

      // eos with the start of C, at the first cycle of step 2 of D, and at the end of D
      shower.centre = 180;
      void'(window(0, 0, 0));
      void'(window(2, 40, 0));
      timing.eos_in(next_window - 40);

      // STEP_BUDGET lowered and restored while E is open
      shower.kind = ShowerWide;
      shower.centre = 90;
      void'(window());
      t0 = last_t0();

      // A start while E is open is refused
      void'(timing.start_in(t0 + 2 * period + 5));
      write_at(t0 + period + 20, RegStepBudget, 24);
      write_at(t0 + 3 * period + 10, RegStepBudget, 96);

      // PAUSE set in the cycle of a start
      shower.kind = ShowerNarrow;
      shower.centre = 30;
      void'(window());
      write_at(last_t0(), RegCtrl, 1 << CtrlPause);
      expect_nonzero = '{"WIN_REFUSED", "WIN_OPENED"};
    endtask

    // Four one-step windows with a commit each hold all four parameter entries
    task test_param_queue_full_refusal();
      bring_up(1);
      shower.kind = ShowerNarrow;
      for (int w = 0; w < 4; w++) begin
        if (w > 0) begin
          wait_window_started();
          apb.set(RegL1Thr, 800 + 100 * w);
          commit();
        end
        shower.centre = 30 + 50 * w;
        void'(window());
      end
      wait_window_started();
      expect_pq_used(4, "with four windows awaiting their records");

      // Pending commit and a full queue refuse the start
      apb.set(RegL1Thr, 650);
      commit();
      void'(timing.start_in(next_window));
      next_window += period;

      // Accepted once the first record has freed an entry
      wait_records(1);
      wait_cycles(4);
      expect_pq_used(3, "after the first record");
      shower.centre = 200;
      void'(window());
      shower.centre = 90;
      void'(window());
      expect_nonzero = '{"WIN_REFUSED"};
    endtask

    // Channels 10 and 150 repeat one amplitude and are stuck-masked after two steps. The clear
    // of 10 completes exactly at the timer seal of step 3, the last step port 0 has delivered by
    // then, so it must wait for the seal update of step 4. The clear of 150 lands in the middle
    // of step 4, away from any seal of port 2 and ahead of its step 4 hit, which stays masked.
    task test_stuck_clear_meets_seal();
      int t0;
      int tag;
      bit [31:0] stuck;
      bring_up(8);
      apb.set(RegMaskCfg, 48 | 8 << 8 | 2 << 16);
      tag = open_window(t0);
      for (int s = 0; s < length; s++) begin
        int arrival = t0 + s * period + ((s == 4) ? period + 4 : 10);

        // Step 3 stamped one cycle before step 3 begins
        if (s == 3) dig[1].push(t0 + s * period - 1, hit_word(tag, 80, s, 100));

        dig[0].push(arrival, hit_word(tag, 10, s, 90));
        dig[0].push(arrival + 2, hit_word(tag, 20, s, 40 + 7 * s));
        for (int k = 0; k < 6; k++) begin
          dig[1].push(t0 + s * period + 20 + 3 * k, hit_word(tag, 70 + k, s, 60 + 11 * k + s));
        end
        dig[2].push(t0 + s * period + 30, hit_word(tag, 140 + s, s, 150));
        dig[2].push(t0 + s * period + ((s == 4) ? 60 : 32), hit_word(tag, 150, s, 77));
        dig[3].push(t0 + s * period + 40, hit_word(tag, 200 + 2 * s, s, 120));
      end

      // Stuck before the clears
      wait_until(t0 + 4 * period + 40);
      apb.get(RegStuckStatus + 16'(4 * 4), stuck);
      check(stuck[22], "channel 150 not stuck-masked after two equal amplitudes");
      write_at(t0 + 4 * period + 48, RegStuckStatus + 16'(4 * 4), 1 << 22);
      wait_until(t0 + 4 * period + 60);
      apb.get(RegStuckStatus, stuck);
      check(stuck[10], "channel 10 not stuck-masked after two equal amplitudes");
      write_at(t0 + 4 * period + hit_latency, RegStuckStatus, 1 << 10);

      // Both cleared by the update of step 4, stuck again from the update of step 6
      wait_until(t0 + 6 * period + 10);
      apb.get(RegStuckStatus + 16'(4 * 4), stuck);
      check(!stuck[22], "stuck mask of channel 150 not cleared before the update of step 5");
      wait_until(t0 + 6 * period + 60);
      apb.get(RegStuckStatus + 16'(4 * 4), stuck);
      check(!stuck[22], "stuck mask of channel 150 not cleared by the seal update of step 4");
      wait_until(t0 + 7 * period);
      apb.get(RegStuckStatus, stuck);
      check(!stuck[10], "stuck mask of channel 10 not cleared by the seal update of step 4");
      expect_nonzero = '{"STUCK_EVENTS", "MASKED", "REJ_TIMESTAMP"};
    endtask

    // Port 0 fills every channel in step 0 and stays silent until late in step 14. Hits of
    // steps 11 to 15 then arrive two cycles apart: the first seals steps 0 to 10 at once, and
    // each later one seals one step. The flush of step 0 and the ten seal tokens behind it keep
    // the conditioner from applying the update of step 11 for at least ChPerPort + 11 cycles, so
    // clears written between the seals are held for the updates of steps 11 to 14 when the
    // fifth, for step 15, arrives. It joins the clear of step 14, which then waits for step 15.
    // Channels 1 and 5 repeat one amplitude and are stuck-masked from the update of step 12.
    localparam int LimitPeriod = 72;
    localparam int LimitLatency = 1023;
    localparam int LimitDelay = 1500;
    localparam int LimitLength = 20;
    localparam int LimitBurst = 1072;  // first late hit, before the timer seal of step 0
    localparam int LimitFirstStep = 11;
    localparam int LimitClearSteps = 5;

    task test_stuck_clear_queue_limit();
      int t0;
      int tag;
      int burst;
      int late_channel = 1;  // cleared for step 14, moved to step 15
      int last_channel = 5;  // cleared for step 15
      int quiet_channel[3] = '{2, 3, 4};  // cleared for steps 11 to 13
      hit_latency   = LimitLatency;
      release_delay = LimitDelay;
      wait_init();
      apb.set(RegShedInputs, 30);
      apb.set(RegShedSpikes1, 12);
      apb.set(RegShedSpikes2, 6);
      bring_up(LimitLength, LimitPeriod);
      apb.set(RegMaskCfg, 48 | 8 << 8 | 2 << 16);
      tag = open_window(t0);
      burst = t0 + LimitBurst;

      // Step 0 on every channel of port 0
      for (int ch = 0; ch < ch_per_port; ch++) dig[0].push(t0 + 2 + ch, hit_word(tag, ch, 0, 30 + ch));

      // Late hits two cycles apart, then on time from step 16
      for (int k = 0; k < LimitClearSteps; k++) begin
        dig[0].push(burst + 2 * k, hit_word(tag, late_channel, LimitFirstStep + k, 90));
        dig[0].push(burst + 2 * k + 1, hit_word(tag, last_channel, LimitFirstStep + k, 110));
      end
      for (int s = LimitFirstStep + LimitClearSteps; s < LimitLength; s++) begin
        dig[0].push(t0 + s * period + 10, hit_word(tag, late_channel, s, 90));
        dig[0].push(t0 + s * period + 12, hit_word(tag, last_channel, s, 110));
      end

      // Some traffic on the other ports
      for (int s = 0; s < LimitLength; s++) begin
        for (int p = 1; p < num_ports; p++) begin
          dig[p].push(t0 + s * period + 20 + p, hit_word(tag, p * ch_per_port + s % 4, s, 70 + s));
        end
      end

      // One clear between every two seals
      foreach (quiet_channel[k]) write_at(burst + 1 + 2 * k, RegStuckStatus, 1 << quiet_channel[k]);
      write_at(burst + 7, RegStuckStatus, 1 << late_channel);
      write_at(burst + 9, RegStuckStatus, 1 << last_channel);

      // Stuck masks once the updates have settled
      for (int s = LimitFirstStep + LimitClearSteps; s <= LimitLength + 4; s++) begin
        bit [31:0] stuck;
        wait_until(t0 + s * period + period / 2);
        apb.get(RegStuckStatus, stuck);
      end
      expect_clear_limit = 1;
      expect_nonzero = '{"STUCK_EVENTS", "MASKED"};
    endtask

    // Hot channels with automatic masking off. Channels 40, 41 and 100 are masked before
    // MASK_ON goes to 0; 150 and 151 turn hot afterwards and must never be masked.
    task test_mask_on_zero_hot();
      bit [31:0] mask;
      bring_up(16);
      apb.set(RegMaskCfg, 6 | 12 << 8 | 32 << 16);
      apb.set(RegReleaseSteps, 8);
      shower.kind = ShowerNarrow;
      shower.centre = 220;
      shower.hot = '{40, 41, 100};
      void'(window());
      shower.hot = '{40, 150, 151};
      shower.centre = 20;
      void'(window());
      shower.hot.delete();
      for (int w = 0; w < 3; w++) begin
        shower.centre = 70 + 60 * w;
        void'(window());
      end

      // Automatic masking off from step 2 of the second window
      wait_until(win_t0[1] + 2 * period + 30);
      apb.set(RegMaskCfg, 0 | 12 << 8 | 32 << 16);

      wait_until(win_t0[2] + period);
      apb.get(RegMaskStatus + 16'(4 * 4), mask);
      check(mask[22] == 0 && mask[23] == 0, "channel 150 or 151 auto-masked with MASK_ON = 0");
      expect_nonzero = '{"MASKED"};
    endtask

    task wait_paused();
      bit [31:0] status;
      int polls = 0;
      do begin
        wait_cycles(16);
        apb.get(RegStatus, status);
        polls++;
      end while (!status[StatPaused] && polls < 400 && !apb.aborted);
      check(status[StatPaused], "engine not paused");
    endtask

    // Rows 96 to 127 of core 3 get one flipped bit each just before they are reloaded, so the
    // scrubber can hold a write-back for the row the load writes. Losing the load to a late
    // write-back shows as a layer 1 mismatch in the next windows.
    task test_load_meets_scrub();
      bit [31:0] words[4];
      bit err;
      bring_up(8);
      shower.kind = ShowerNarrow;
      shower.centre = 110;
      void'(window());
      wait_records(1);

      apb.set(RegCtrl, 1 << CtrlPause | 1 << CtrlScrubEn);
      wait_paused();
      for (int row = 96; row < 128; row++) begin
        int lane = (row / 2) % 16;
        void'(flip_weight_bit(3, (row * 37) % 144, row));
        words = '{0, 0, 0, 0};
        words[lane/4][8*(lane%4)+:8] = 8'd40;
        words[((lane+1)%16)/4][8*((lane+1)%4)+:8] = 8'd100;
        apb.table_write(TblWeight, 3 * 512 + row, words, 4, err);
        check(!err, $sformatf("weight row %0d of core 3 refused with the scrubber on", row));
      end

      // Running with the scrubber on
      apb.set(RegCtrl, 1 << CtrlScrubEn);
      shower.centre = 112;
      void'(window());
      shower.kind = ShowerWide;
      void'(window());
    endtask

    // One-step windows every 72 cycles with TRIG_LATENCY 1023 keep the trigger queue as full
    // as the timing rules allow. Windows with a shorter latency then issue right behind the
    // last long one, one per cycle, and a class threshold no value reaches ends the test with
    // undecided windows.
    task test_trigger_chain_short_windows();
      jitter = 0;
      short_period_bring_up(1, 72, 8, 296);
      set_readout(RuleFirstCode, 0, 0);
      set_trig_latency(1023);
      commit();
      shower.kind = ShowerNarrow;
      shower.peak = 120;
      for (int w = 0; w < 24; w++) begin
        shower.centre = 10 + (w * 37) % 230;
        void'(window());
      end

      // Shorter latency behind the long ones
      wait_window_started();
      set_trig_latency(600);
      commit();
      for (int w = 0; w < 8; w++) begin
        shower.centre = 20 + 29 * w;
        void'(window());
      end

      // Undecided
      wait_window_started();
      set_readout(RuleFirstCode, 0, 'h7FFF);
      commit();
      void'(window());
      void'(window());
      expect_nonzero = '{"TRIGGERS", "TRIG_LATE"};
    endtask

    // ========================================================================
    // READ EDGES
    // ========================================================================
    // Eight windows, each with reads pinned to their first access cycle. STATUS is read at
    // T0 + d and at the close T_end(L) + d, IRQ_STATUS at a refused start r + d, and ACCEPTED
    // four times in a row with hits in every cycle from c - 4 of the first read to c of the
    // last. Even windows send the hits on one port, odd windows on one to four ports with a
    // count that changes from cycle to cycle, so a counter one cycle early or late reads a
    // different value. Windows 5 to 7 are closed by eos in their first step.
    task test_read_edges();
      int port_count[5] = '{1, 3, 4, 2, 3};
      int op_cycle[$];  // first access cycle of a read, completion cycle of a write
      bit [15:0] op_addr[$];
      bit op_write[$];
      int start_read[$];  // reads that must not see the start of their own cycle
      int hit_cycle[$];
      int hit_port[$];
      int hits = 0;
      bit [31:0] data;
      bit err;

      bring_up(2);
      pattern = PatQuiet;
      jitter = 0;
      next_window = vif.next_cycle + 40;
      for (int w = 0; w < 8; w++) begin
        bit eos_close = w >= 5;
        int d = (w < 5) ? w - 2 : w - 6;
        int tag = window(eos_close ? 0 : -1, 16);
        int t0 = last_t0();
        int t_end = t0 + (eos_close ? 1 : 2) * period;
        int refused = t0 + 30;
        int burst = t0 + 65;

        // Start edge
        op_cycle.push_back(t0 + d);
        op_addr.push_back(RegStatus);
        op_write.push_back(0);
        if (d == 0) start_read.push_back(t0);

        // WIN_REFUSED set by a start while the window is open, then cleared
        void'(timing.start_in(refused));
        op_cycle.push_back(refused + (w % 5) - 2);
        op_addr.push_back(RegIrqStatus);
        op_write.push_back(0);
        op_cycle.push_back(refused + 20);
        op_addr.push_back(RegIrqStatus);
        op_write.push_back(1);

        // Hits from c - 4 of the first read to c of the last
        for (int cycle = burst; cycle < burst + 14; cycle++) begin
          int count = (w % 2 == 0) ? 1 : port_count[(cycle - burst) % 5];
          for (int i = 0; i < count; i++) begin
            int port = (w % 2 == 0) ? (w / 2) % num_ports : (cycle + i) % num_ports;
            int channel = port * ch_per_port + hits % ch_per_port;
            dig[port].push(cycle, hit_word(tag, channel, (cycle - t0) / period, 30 + hits % 200));
            hit_cycle.push_back(cycle);
            hit_port.push_back(port);
            hits++;
          end
        end
        for (int k = 0; k < 4; k++) begin
          op_cycle.push_back(burst + 4 + 3 * k);
          op_addr.push_back(counter_addr("ACCEPTED"));
          op_write.push_back(0);
        end

        // Close edge
        op_cycle.push_back(t_end + d);
        op_addr.push_back(RegStatus);
        op_write.push_back(0);
      end

      foreach (op_cycle[i]) begin
        if (op_write[i]) begin
          write_at(op_cycle[i], op_addr[i], 1 << 5);
          continue;
        end
        check(vif.next_cycle <= op_cycle[i] - 1, $sformatf(
              "read of 0x%03h for cycle %0d scheduled too late", op_addr[i], op_cycle[i]));
        wait_until(op_cycle[i] - 1);
        apb.immediate = 1;
        apb.read(op_addr[i], data, err);
        check(vif.cycle_now == op_cycle[i] + 1, $sformatf(
              "read of 0x%03h for cycle %0d completed in cycle %0d", op_addr[i], op_cycle[i],
              vif.cycle_now));

        // A read in the start cycle sees the state before the start
        foreach (start_read[j]) begin
          if (op_cycle[i] == start_read[j] && op_addr[i] == RegStatus)
            check(!data[StatWindowOpen], $sformatf(
                  "STATUS read in the start cycle %0d shows WINDOW_OPEN", op_cycle[i]));
        end
      end

      // Every hit taken in its planned cycle, so the edges are the ones intended
      while (!stimulus_idle()) @(negedge vif.clk);
      foreach (hit_cycle[i]) begin
        string line = $sformatf("HIT %0d %0d ", hit_cycle[i], hit_port[i]);
        bit found = 0;
        foreach (stim_lines[j]) begin
          if (stim_lines[j].len() > line.len() && stim_lines[j].substr(0, line.len() - 1) == line)
            found = 1;
        end
        check(found, $sformatf("hit on port %0d not accepted in cycle %0d", hit_port[i],
                               hit_cycle[i]));
      end
      expect_nonzero = '{"WIN_REFUSED", "WIN_OPENED"};
    endtask

    // ========================================================================
    // POOL STALL
    // ========================================================================
    // Overload section: RELEASE_DELAY at 22 * P, and the longest hit_ready low stretch T_hold
    // of a pool stall with one parameter set at full size
    localparam int StallPeriod = 186;
    localparam int StallReleaseDelay = 22 * StallPeriod;
    localparam int StallDenseWindows = 3;
    localparam int StallQuietWindows = 2;

    // Every channel of every port is hit in every step of three 16-step windows, so the pools
    // hold the 22 steps that wait for release plus the backlog and fill. Two quiet windows
    // follow. Once a STEPS read shows the engine drained, the model checks the next windows in
    // full again.
    task test_pool_stall_overload();
      bit [31:0] steps;
      hit_latency   = 96;
      release_delay = StallReleaseDelay;
      bring_up(16, StallPeriod);
      apb.set(RegMaskCfg, 0);
      shower.kind = ShowerDense;
      shower.peak = 200;
      shower.noise_permille = 0;
      for (int w = 0; w < StallDenseWindows; w++) void'(window());
      pattern = PatQuiet;
      for (int w = 0; w < StallQuietWindows; w++) void'(window());

      drain();
      apb.get(counter_addr("STEPS"), steps);
      check(steps == (StallDenseWindows + StallQuietWindows) * length, $sformatf(
            "STEPS %0d after the stall, expected %0d", steps,
            (StallDenseWindows + StallQuietWindows) * length));

      pattern = PatShower;
      shower.kind = ShowerNarrow;
      shower.peak = 220;
      shower.noise_permille = 20;
      showers(2);
      measure_ready = 1;
      ready_limit = hold_bound(StallReleaseDelay, StallPeriod, 0, 0);
      // A hold shorter than the slack to R(g) delays no release, so no RELEASE_MISS is expected
      expect_nonzero = '{"POOL_STALL", "SHED_STEPS"};
    endtask

    // ========================================================================
    // PARTIAL TABLE HOLD
    // ========================================================================
    localparam int HoldLength = 8;
    localparam int HoldLatePeriod = 96;
    localparam int HoldLateLatency = 300;
    localparam int HoldLateDelay = 600;
    localparam int HoldShortPeriod = 72;
    localparam int HoldLongestLatency = 1023;
    localparam int HoldLongestDelay = HoldLongestLatency + 4 * ChPerPortFull + 32;
    localparam int HoldHitsPerStep = 32;  // port 0, twice its FIFO
    localparam int HoldRoundStep = 7;  // amplitude step between pile-up rounds
    localparam int HoldBurstStep = 5;  // first step after port 0's gap
    localparam int HoldMaxGap = 4;

    // Port 0 hits every channel from the first cycle of each step, one hit per cycle, so it
    // seals each step at its end. It skips the steps just before HoldBurstStep, so the first
    // hit of that step seals a full step and the empty ones behind it while the rest of its
    // burst waits in the FIFO. Port 1 seals only by the timer and flushes a full step behind
    // it, once in step 0 (late_every_step = 0) or in every step. The other ports stay idle.
    task test_lane_hold(int step_period, int latency, int delay, bit late_every_step);
      int t0;
      int tag;
      int gap;
      bit back_to_back;
      short_period_bring_up(HoldLength, step_period, latency, delay);
      tag = open_window(t0);
      gap = hold_gap();

      // At the small size the flush of a full step fits in the FIFO, so a burst behind one empty
      // step fills it for only two cycles. There port 0 hits back to back up to the burst, its
      // last full step running on through the gap, so the seals on the way have filled the FIFO
      // when the burst arrives.
      back_to_back = gap == 2 && ch_per_port < ChPerPortFull;
      for (int s = 0; s < length; s++) begin
        int rounds = hold_rounds();
        if (s > HoldBurstStep - gap && s < HoldBurstStep) continue;
        if (back_to_back && s < HoldBurstStep) begin
          rounds = (s == HoldBurstStep - gap ? gap : 1) * period / ch_per_port;
        end
        port_rounds(0, tag, s, s, t0 + s * period + (s == 0), rounds);
      end

      // Late hits of port 1 end four cycles before the timer seal of their step
      for (int s = 0; s < (late_every_step ? length : 1); s++) begin
        int start = late_every_step ? t0 + (s + 1) * period + hit_latency - ch_per_port - 4 :
            t0 + 1;
        for (int ch = 0; ch < ch_per_port; ch++) begin
          int channel = ch_per_port + ch;
          dig[1].push(start + ch, hit_word(tag, channel, s, hold_amp(channel, s)));
        end
      end

      measure_ready = 1;
      ready_limit = ready_bound(gap);
      check_ready_bound = 1;
      ready_fall_port = 0;
    endtask

    // Steps from port 0's last full step to its burst. The full step must still be sealed by
    // port 0 itself, so the burst starts before its timer seal.
    function int hold_gap();
      int gap = (hit_latency - 1) / period + 1;
      return gap < HoldMaxGap ? gap : HoldMaxGap;
    endfunction

    // Pile-up rounds of every channel of one port, one hit per cycle from start. At the small
    // size four rounds give more hits than the FIFO holds, as one round does at full size.
    function void port_rounds(int port, int tag, int step, int amp_step, int start,
                              int rounds = 0);
      if (rounds == 0) rounds = hold_rounds();
      for (int round = 0; round < rounds; round++) begin
        for (int ch = 0; ch < ch_per_port; ch++) begin
          int channel = port * ch_per_port + ch;
          dig[port].push(start + round * ch_per_port + ch, hit_word(
                         tag, channel, step, hold_amp(channel, amp_step) - HoldRoundStep * round));
        end
      end
    endfunction

    function int hold_rounds();
      return (HoldHitsPerStep + ch_per_port - 1) / ch_per_port;
    endfunction

    // Amplitudes change from step to step, so no channel turns stuck
    function int hold_amp(int channel, int step);
      return 40 + (channel * 5 + step * 11) % 200;
    endfunction


    // ========================================================================
    // SAMPLE QUEUES
    // ========================================================================
    localparam int QueuePeriod = 72;
    localparam int QueueLongestLatency = 1023;
    localparam int QueueLowLatency = 96;
    localparam int SkewLengthA = 16;
    localparam int SkewLengthB = 40;
    localparam int SkewQuietLength = 20;
    localparam int SkewQuietGap = 5;  // steps from port 0's last full step to its burst
    localparam int BatchLengthA = 4;
    localparam int BatchLengthB = 8;
    localparam int BatchLatencyB = QueueLongestLatency - 3 * QueuePeriod;  // seals B2 with A3
    localparam int QueueStallPeriod = 187;
    localparam int QueueStallDelay = 4095;
    localparam int QueueStallWindows = 4;  // dense P = 187, dense P = 72, two quiet
    localparam int QueueStallSteps = 16 + 32 + 16 + 16;
    localparam int QueueResetLength = 24;
    localparam int QueueResetStep = 20;
    localparam int QueueResetBurst = 5;  // port 0's burst after a gap of three steps

    int queue_delay[$];  // RELEASE_DELAY of each window

    function int release_minimum(int latency);
      return latency + 4 * ch_per_port + 32;
    endfunction

    // T_ready of the Overload section, k counting the steps since the port's last hit
    function int ready_bound(int k);
      return ch_per_port + 8 + 3 * (k > 2 ? k - 2 : 0);
    endfunction

    // Three quarters of a port keep the pool of the lane below its depth at RELEASE_DELAY 1308
    function int skew_channels();
      return ch_per_port * 3 / 4;
    endfunction

    // Layer 1 stays silent, so a step of 48 input events takes 66 cycles, below the period, and
    // the backlog does not grow
    task silent_layer1();
      apb.set(RegL1Cfg, layer_cfg('h00));
      apb.set(RegL1Thr, 32767);
    endtask

    // Caps that keep 18 + caps below the period
    function int short_inputs_cap();
      return num_channels() / 2 < 30 ? num_channels() / 2 : 30;
    endfunction

    function int short_spikes1_cap();
      return num_cores * core_lanes / 2 < 12 ? num_cores * core_lanes / 2 : 12;
    endfunction

    function int short_spikes2_cap();
      return num_cores * core_lanes / 4 < 6 ? num_cores * core_lanes / 4 : 6;
    endfunction

    task short_period_caps();
      apb.set(RegShedInputs, short_inputs_cap());
      apb.set(RegShedSpikes1, short_spikes1_cap());
      apb.set(RegShedSpikes2, short_spikes2_cap());
    endtask

    function int queue_window(int delay, output int t0);
      queue_delay.push_back(delay);
      return open_window(t0);
    endfunction

    // Shed caps, then bring-up
    task short_period_bring_up(int len, int step_period, int latency, int delay,
                               bit quiet_layer1 = 0, bit mask_off = 0, bit caps = 1);
      hit_latency   = latency;
      release_delay = delay;
      wait_init();
      if (caps) short_period_caps();
      if (quiet_layer1) silent_layer1();
      if (mask_off) apb.set(RegMaskCfg, 0);
      bring_up(len, step_period);
    endtask

    // First window at P = 72 and the RELEASE_DELAY minimum. Port 0 gets early hits on the given
    // number of channels (none at 0), and quiet silences layer 1 and turns masking off.
    task queue_bring_up(int len, int latency, output int tag, output int t0,
                        input int channels = -1, bit quiet = 1);
      short_period_bring_up(len, QueuePeriod, latency, release_minimum(latency), quiet, quiet);
      tag = queue_window(release_delay, t0);
      early_port_hits(tag, t0, len, 0, channels);
    endtask

    // Shadows of the next window at P = 72
    task queue_next_window(int len, int latency, int delay, output int tag, output int t0);
      wait_window_started();
      set_front_end(len, QueuePeriod, latency, delay);
      commit();
      tag = queue_window(release_delay, t0);
    endtask

    // Port 0 hits its first channels from the second cycle of every step, one per cycle, so it
    // seals each step as the next one starts
    function void early_port_hits(int tag, int t0, int steps, int first_gsn, int channels = -1);
      if (channels < 0) channels = skew_channels();
      for (int s = 0; s < steps; s++) begin
        for (int ch = 0; ch < channels; ch++) begin
          dig[0].push(t0 + s * period + 1 + ch, hit_word(tag, ch, s, hold_amp(ch, first_gsn + s)));
        end
      end
    endfunction

    // Window A at HIT_LATENCY 1023 leaves about 14 steps of port 0 in its sample queue, because
    // the quiet ports are sealed by the timer only. Window B follows at HIT_LATENCY 96, with
    // RELEASE_DELAY at its HL_eff minimum or at the minimum of its own HIT_LATENCY.
    task test_skew_latency_drop(bit below);
      int t0;
      int tag;
      queue_bring_up(SkewLengthA, QueueLongestLatency, tag, t0);

      queue_next_window(SkewLengthB, QueueLowLatency,
                        release_minimum(below ? QueueLowLatency : QueueLongestLatency - 3),
                        tag, t0);
      early_port_hits(tag, t0, SkewLengthB, SkewLengthA);
      measure_ready = 1;
      ready_limit = ready_bound(1);
      if (!below) expect_nonzero = '{"BINNED"};
    endtask

    // Port 0 hits every channel of steps 0 to 14 at HIT_LATENCY 1023 while the other ports stay
    // quiet, so its sample queue holds the samples of about 14 steps. Port 0 then skips steps 15
    // to 18, and its burst in step 19 waits behind the flush of step 14 and the tokens of the
    // empty steps.
    task test_skew_quiet_port();
      int t0;
      int tag;
      queue_bring_up(SkewQuietLength, QueueLongestLatency, tag, t0, 0);
      for (int s = 0; s < length - SkewQuietGap; s++) begin
        for (int ch = 0; ch < ch_per_port; ch++) begin
          dig[0].push(t0 + s * period + 1 + ch, hit_word(tag, ch, s, hold_amp(ch, s)));
        end
      end
      port_rounds(0, tag, length - 1, length - 1, t0 + (length - 1) * period + 1);

      measure_ready = 1;
      ready_limit = ready_bound(SkewQuietGap);
      check_ready_bound = 1;
      ready_fall_port = 0;
      expect_nonzero = '{"BINNED"};
    endtask

    // Window A ends at T with HIT_LATENCY 1023. Window B runs at HIT_LATENCY 807, so the timer
    // seals A3 and B0 to B2 in T + 1023. Each of the four steps gets a late hit on every channel
    // of one port, and the pooling map sends channel i of every port to input i in lane 0.
    task test_batch_seal();
      int t0;
      int tag_a;
      int tag_b;
      int seal;
      int burst[4];
      for (int p = 0; p < num_ports; p++) begin
        for (int i = 0; i < ch_per_port; i++) chan_input[p*ch_per_port+i] = i;
      end
      queue_bring_up(BatchLengthA, QueueLongestLatency, tag_a, t0, 0, .quiet(0));
      seal = t0 + BatchLengthA * period + QueueLongestLatency;

      queue_next_window(BatchLengthB, BatchLatencyB, release_minimum(QueueLongestLatency - 3),
                        tag_b, t0);
      check(t0 + 3 * period + BatchLatencyB == seal, "B2 is not sealed with A3");

      // GSN 3 to 6 on ports 1, 2, 3 and 0. A port with two bursts (small size) sends them in
      // GSN order, and every burst ends four cycles before the seal.
      for (int k = 0; k < 4; k++) burst[k] = (k + 1) % num_ports;
      for (int k = 0; k < 4; k++) begin
        int later = 0;
        int start;
        for (int j = k + 1; j < 4; j++) if (burst[j] == burst[k]) later++;
        start = seal - 4 - (later + 1) * ch_per_port;
        for (int ch = 0; ch < ch_per_port; ch++) begin
          int channel = burst[k] * ch_per_port + ch;
          dig[burst[k]].push(start + ch, k == 0 ?
                             hit_word(tag_a, channel, BatchLengthA - 1, hold_amp(channel, k)) :
                             hit_word(tag_b, channel, k - 1, hold_amp(channel, k)));
        end
      end

      // Port 1 sends every channel of B7 from the seal on, so the burst waits behind the flush
      // of its last full step, the tokens up to GSN 6 and those of B3 to B6
      port_rounds(1, tag_b, BatchLengthB - 1, BatchLengthB - 1, seal);

      measure_ready = 1;
      ready_limit = ready_bound(BatchLengthB);
      check_ready_bound = 1;
      ready_fall_port = 1;
      expect_nonzero = '{"BINNED"};
    endtask

    // Window B at HIT_LATENCY 0 follows window A at 1023, so the timer seals A3 and 14 steps of
    // B in T + 1023. Port 0 hits every channel of every step of B early, port 1 every channel
    // of A3 late, and B runs at its HL_eff minimum.
    task test_batch_seal_latency_zero();
      int t0;
      int tag;
      int seal;
      int burst_step;
      queue_bring_up(BatchLengthA, QueueLongestLatency, tag, t0, 0);
      for (int ch = 0; ch < ch_per_port; ch++) begin
        int channel = ch_per_port + ch;
        dig[1].push(t0 + BatchLengthA * period + QueueLongestLatency - ch_per_port - 4 + ch,
                    hit_word(tag, channel, BatchLengthA - 1, hold_amp(channel, 0)));
      end

      seal = t0 + BatchLengthA * period + QueueLongestLatency;

      queue_next_window(SkewLengthA, 0, release_minimum(QueueLongestLatency - 3), tag, t0);
      early_port_hits(tag, t0, SkewLengthA, BatchLengthA, ch_per_port);

      // Port 1 sends every channel of the step in progress at the seal, which waits behind the
      // flush of A3 and the tokens of B0 to B13. B14 is sealed 57 cycles after the seal, so the
      // hits that wait longer are rejected as late.
      burst_step = (seal - t0) / period;
      check(burst_step == SkewLengthA - 2, $sformatf(
            "B%0d is in progress at the seal", burst_step));
      port_rounds(1, tag, burst_step, burst_step, seal);

      measure_ready = 1;
      ready_limit = ready_bound(burst_step + 1);
      check_ready_bound = 1;
      ready_fall_port = 1;
      expect_nonzero = '{"BINNED"};
    endtask

    // A dense window at P = 187 and RELEASE_DELAY 4095 fills the pools. The 32 dense steps of
    // P = 72 behind it are then held in the sample queues, which fill after about 16 steps. This
    // is the parameter change of the T_hold bound. Two quiet windows let the engine drain,
    // and two windows are checked in full after a STEPS read.
    task test_pool_stall_queue_full();
      bit [31:0] steps;
      short_period_bring_up(16, QueueStallPeriod, QueueLowLatency, QueueStallDelay, .mask_off(1));
      shower.kind = ShowerDense;
      shower.peak = 200;
      shower.noise_permille = 0;
      void'(window());

      wait_window_started();
      set_front_end(32, QueuePeriod, QueueLowLatency, release_minimum(QueueLowLatency));
      commit();
      void'(window());
      wait_window_started();
      set_front_end(16, QueuePeriod, QueueLowLatency, release_minimum(QueueLowLatency));
      commit();
      pattern = PatQuiet;
      void'(window());
      void'(window());

      drain();
      apb.get(counter_addr("STEPS"), steps);
      check(steps == QueueStallSteps, $sformatf(
            "STEPS %0d after the stall, expected %0d", steps, QueueStallSteps));

      pattern = PatShower;
      shower.kind = ShowerNarrow;
      shower.peak = 220;
      shower.noise_permille = 20;
      set_front_end(16, 96, QueueLowLatency, release_minimum(QueueLowLatency));
      commit();
      showers(2);

      measure_ready = 1;
      ready_limit = hold_bound(QueueStallDelay, QueuePeriod, short_caps_sum(), 1);
      expect_nonzero = '{"POOL_STALL", "SHED_STEPS"};
    endtask

    // The engine is reset for one cycle while port 0's sample queue holds about 14 steps and
    // drains as the timer seals them. Port 0 skips steps 2 to 4 and hits every channel of step
    // 5 from its second cycle, well before the steps that the queue holds at the reset. Ports 0
    // and 1 then hit every step of a window at the default front end.
    task test_reset_queue_one_cycle();
      int t0;
      int tag;
      int none[$];
      queue_bring_up(QueueResetLength, QueueLongestLatency, tag, t0, 0);
      for (int s = 0; s < length; s++) begin
        if (s > QueueResetBurst - HoldMaxGap && s < QueueResetBurst) continue;
        if (s == QueueResetBurst) begin
          port_rounds(0, tag, s, s, t0 + s * period + 1);
          continue;
        end
        for (int ch = 0; ch < skew_channels(); ch++) begin
          dig[0].push(t0 + s * period + 1 + ch, hit_word(tag, ch, s, hold_amp(ch, s)));
        end
      end
      read_state_before(t0 + QueueResetStep * period + period / 2, none);
      wait_until(t0 + QueueResetStep * period + period / 2);
      do_reset(1);
      stim_end = 0;
      queue_delay.delete();

      hit_latency   = QueueLowLatency;
      release_delay = release_minimum(QueueLowLatency);
      bring_up(8, 96);
      tag = queue_window(release_delay, t0);
      early_port_hits(tag, t0, length, 0);
      for (int s = 0; s < length; s++) begin
        for (int ch = 0; ch < ch_per_port / 4; ch++) begin
          int channel = ch_per_port + 2 * ch;
          dig[1].push(t0 + s * period + 3 + 2 * ch, hit_word(tag, channel, s,
                                                           hold_amp(channel, s)));
        end
      end
      measure_ready = 1;
      ready_limit = ready_bound(HoldMaxGap);
      ready_fall_port = 0;
      expect_nonzero = '{"BINNED"};
    endtask

    // A step that starts after the end of the one before and after T_end + RELEASE_DELAY was
    // released late, so it must have counted a RELEASE_MISS
    function int late_starts();
      int late = 0;
      int base = 0;
      int first_gsn[$];
      foreach (win_last[w]) begin
        first_gsn.push_back(base);
        base += win_last[w] + 1;
      end
      foreach (hooks.step_gsn[i]) begin
        int gsn = hooks.step_gsn[i];
        int previous_end = 0;
        for (int w = 0; w < first_gsn.size(); w++) begin
          if (gsn >= first_gsn[w] && gsn <= first_gsn[w] + win_last[w] && w < queue_delay.size())
          begin
            int t_end = win_t0[w] + (gsn - first_gsn[w] + 1) * win_period[w];
            if (i > 0) previous_end = hooks.step_start[i-1] + hooks.step_cycles[i-1];
            if (hooks.step_start[i] > previous_end && hooks.step_start[i] > t_end + queue_delay[w])
              late++;
          end
        end
      end
      return late;
    endfunction

    localparam int SealCycles = 3;  // a seal takes no hit for three cycles

    // One seal on a nearly full FIFO can drop hit_ready for up to SealCycles, so the burst must
    // cause a longer run on ready_fall_port
    function void check_ready_fall();
      int runs = 0;
      int longest = 0;
      if (ready_fall_port < 0) return;
      foreach (ready_run_port[r]) begin
        if (ready_run_port[r] != ready_fall_port) continue;
        runs++;
        if (ready_run_cycles[r] > longest) longest = ready_run_cycles[r];
      end
      $display("FALL port %0d: %0d runs of hit_ready low, longest %0d cycles, above %0d required",
               ready_fall_port, runs, longest, SealCycles);
      check(longest > SealCycles, $sformatf(
            "hit_ready[%0d] low for at most %0d cycles, no longer than one seal", ready_fall_port,
            longest));
    endfunction

    function void queue_end_checks();
      int late = late_starts();
      $display("QUEUE %0d steps started after their release cycle, RELEASE_MISS %0d", late,
               obs_cnt["RELEASE_MISS"]);
      check(obs_cnt["RELEASE_MISS"] >= late, $sformatf(
            "RELEASE_MISS %0d, but %0d steps started after their release cycle",
            obs_cnt["RELEASE_MISS"], late));
      check(obs_cnt["POOL_STALL"] == 0, $sformatf("POOL_STALL %0d", obs_cnt["POOL_STALL"]));
      check(obs_rec.size() == win_t0.size(), $sformatf(
            "%0d records, expected %0d", obs_rec.size(), win_t0.size()));
      for (int p = 0; p < num_ports; p++) begin
        $display("QUEUE port %0d longest hit_ready low run %0d cycles, bound %0d", p,
                 ready_low_max[p], ready_limit);
      end
    endfunction

    // ========================================================================
    // GSN WRAP
    // ========================================================================
    localparam int GsnRange = 65536;
    localparam int WrapPeriod = 72;
    localparam int WrapFirstLength = 246;  // puts the wrap at step 10 of window 256
    localparam int WrapWindows = 258;
    localparam int WrapLongDelayWindow = 255;
    localparam int WrapHotCycle = 160;  // hot for the first 40 steps of every 160
    localparam int WrapHotSteps = 40;
    localparam int WrapDense[4] = '{GsnRange - 4, GsnRange - 1, GsnRange, GsnRange + 3};

    function int wrap_hot(int index);
      return index * num_channels() / 8 + 1;
    endfunction

    function bit wrap_is_hot(int channel);
      for (int i = 0; i < 8; i++) if (wrap_hot(i) == channel) return 1;
      return 0;
    endfunction

    function void wrap_step_hits(int gsn, int step, ref hit_t hits[$]);
      int noise = num_channels() >= 64 ? 3 : 1;
      foreach (WrapDense[i]) begin
        if (gsn == WrapDense[i]) begin
          for (int ch = 0; ch < num_channels(); ch++) begin
            cb_shower_gen::add_hit(hits, step, ch, 200 + (ch + gsn) % 40);
          end
          return;
        end
      end

      // Noise stays off the hot channels, so their counts fall to zero between bursts
      for (int k = 0; k < noise; k++) begin
        int ch;
        do ch = int'($urandom_range(num_channels() - 1)); while (wrap_is_hot(ch));
        cb_shower_gen::add_hit(hits, step, ch, 20 + int'($urandom_range(60)));
      end
      for (int i = 0; i < 8; i++) begin
        if ((gsn + 37 * i) % WrapHotCycle < WrapHotSteps) begin
          cb_shower_gen::add_hit(hits, step, wrap_hot(i), 30 + int'($urandom_range(170)));
        end
      end
    endfunction

    // Sparse hits and hot channels through 66,038 steps of 72 cycles, with four dense steps and
    // two bad timestamps around the wrap. Window 255 releases its steps 22 periods after their
    // end and window 256 at the minimum delay, so the first 19 steps of window 256 are released
    // with the last step of window 255 and the sequencer sheds across the wrap at either size.
    // Windows are queued one at a time to keep the queues short.
    task test_gsn_wrap();
      int gsn = 0;
      int port = num_ports - 1;
      int short_delay = release_minimum(96);
      jitter = 24;
      short_period_bring_up(WrapFirstLength, WrapPeriod, 96, short_delay);
      apb.set(RegMaskCfg, 24 | 4 << 8 | 32 << 16);
      apb.set(RegReleaseSteps, 100);
      for (int w = 0; w < WrapWindows && !apb.aborted; w++) begin
        int t0;
        int tag;
        if (w == 1) begin
          wait_window_started();
          set_front_end(256, WrapPeriod, hit_latency, release_delay);
          commit();
        end

        // Channel masks read around the wrap, against the model
        if (w == WrapWindows - 1) begin
          int around[9] = '{-8, -2, 0, 1, 2, 4, 8, 28, 40};
          int wrap_step = GsnRange - (gsn - length);
          foreach (around[i]) begin
            wait_until(win_t0[w-1] + (wrap_step + around[i]) * period + period / 2);
            for (int k = 0; k < (num_channels() + 31) / 32; k++) begin
              bit [31:0] mask;
              apb.get(RegMaskStatus + 16'(4 * k), mask);
            end
          end
        end
        if (w > 1) wait_until(win_t0[w-1] + (length - 4) * period);

        // Long release delay for one window, then back to the minimum
        if (w == WrapLongDelayWindow || w == WrapLongDelayWindow + 1) begin
          set_front_end(256, WrapPeriod, hit_latency,
                        w == WrapLongDelayWindow ? 22 * WrapPeriod : short_delay);
          commit();
        end

        tag = open_window(t0);
        for (int s = 0; s < length; s++) begin
          hit_t hits[$];
          wrap_step_hits(gsn + s, s, hits);
          queue_hits(hits, tag, t0 + s * period);

          // A stamp one step ahead and one after its seal, on either side of the wrap
          if (gsn + s == GsnRange - 1 || gsn + s == GsnRange + 1) begin
            dig[port].push(t0 + s * period + period + jitter + 2,
                           hit_word(tag, (port + 1) * ch_per_port - 2, s + 2, 90));
            dig[port].push(t0 + (s + 1) * period + hit_latency + 4,
                           hit_word(tag, (port + 1) * ch_per_port - 4, s, 90));
          end
        end
        gsn += length;
      end
      check(gsn > GsnRange, $sformatf("%0d steps do not reach the wrap", gsn));
      expect_nonzero = '{"MASKED", "SHED_STEPS", "SHED", "REJ_TIMESTAMP"};
    endtask

    // ========================================================================
    // CHECKS AFTER THE COUNTERS
    // ========================================================================
    function int decayed(int beta, int value);
      int product = beta * value;
      int result = product / 256;
      int rest = product % 256;
      if (rest > 128 || (rest == 128 && result % 2 == 1)) result++;
      return result;
    endfunction

    function bit row_holds(string row, string word);
      string tokens[$];
      split(row, tokens);
      foreach (tokens[i]) if (tokens[i] == word) return 1;
      return 0;
    endfunction

    // A spike at threshold 32767 needs a saturated membrane. At threshold 1 a saturated
    // membrane stores the decayed value of 32766.
    function void check_saturation(ref string obs_lines[string]);
      string layer_name[2] = '{"L1", "L2"};
      int beta[2] = '{'hFF, 'hC0};
      int window_steps = 10;
      for (int l = 0; l < 2; l++) begin
        bit top = 0;
        bit bottom = 0;
        string kept = $sformatf("%04h", decayed(beta[l], 32766));
        for (int g = 0; g < window_steps - 1; g++) begin
          string key = $sformatf("SPK %s %0d", layer_name[l], g);
          if (obs_lines.exists(key) && norm_hex(obs_lines[key]) != "0") top = 1;
        end
        for (int g = window_steps; g < 2 * window_steps - 1; g++) begin
          string key = $sformatf("MEM %s %0d", layer_name[l], g);
          if (obs_lines.exists(key) && row_holds(obs_lines[key], kept)) bottom = 1;
        end
        check(top, $sformatf("%s never fired at threshold 32767", layer_name[l]));
        check(bottom, $sformatf("%s never stored %s after a saturated step at threshold 1",
                                layer_name[l], kept));
      end
    endfunction

    task end_checks(ref string obs_lines[string]);
      case (test_name)
        "lane_intake_four_ports": begin
          string quiet[4] = '{"RELEASE_MISS", "POOL_STALL", "STEP_OVERRUN", "SHED_STEPS"};
          foreach (quiet[i]) begin
            check(obs_cnt[quiet[i]] == 0, $sformatf("%s %0d", quiet[i], obs_cnt[quiet[i]]));
          end
          check(obs_cnt["ACCEPTED"] == length * 4 * 48 && obs_cnt["BINNED"] == obs_cnt["ACCEPTED"],
                $sformatf("ACCEPTED %0d BINNED %0d, expected %0d each", obs_cnt["ACCEPTED"],
                          obs_cnt["BINNED"], length * 4 * 48));
        end
        "three_live_windows": begin
          int accepted_at = -1;
          string tokens[$];
          foreach (stim_lines[i]) begin
            split(stim_lines[i], tokens);
            if (tokens[0] == "HIT" && tokens[2] == "0" && tokens[3].atohex() == straggler_word)
              accepted_at = tokens[1].atoi();
          end
          $display("STRAGGLER of A accepted in cycle T0(A) + %0d, sealed from T0(A) + %0d",
                   accepted_at - straggler_t0, period + hit_latency);
          check(accepted_at >= straggler_t0 + 200 && accepted_at < straggler_t0 + period +
                hit_latency, "straggler of A not accepted inside its allowance");
          check(obs_cnt["WIN_OPENED"] == 3 && obs_cnt["WIN_REFUSED"] == 0, $sformatf(
                "WIN_OPENED %0d WIN_REFUSED %0d", obs_cnt["WIN_OPENED"], obs_cnt["WIN_REFUSED"]));
          check(obs_cnt["REJ_TIMESTAMP"] == 0 && obs_cnt["BINNED"] == obs_cnt["ACCEPTED"],
                $sformatf("REJ_TIMESTAMP %0d, BINNED %0d of %0d", obs_cnt["REJ_TIMESTAMP"],
                          obs_cnt["BINNED"], obs_cnt["ACCEPTED"]));
          check(obs_rec.size() == 3, $sformatf("%0d records, expected 3", obs_rec.size()));
        end
        "param_entry_shared_then_freed": expect_pq_used(1, "at rest");
        "shed_cut_equal_nibble": begin
          bit cut = 0;
          foreach (hooks.step_gsn[i]) begin
            if (hooks.step_gsn[i] >= 3 && hooks.step_shed[i] && hooks.step_counts[i][0] == 40)
              cut = 1;
          end
          check(cut, "no shed step cut the value 48 to 63 inputs at 40");
          nibble_checks(obs_lines);
        end
        "membrane_parity_poison": begin
          bit [31:0] irq_status;
          check(obs_rec.size() == 3, $sformatf("%0d records, expected 3", obs_rec.size()));
          foreach (obs_rec[i]) begin
            bit [63:0] rec;
            void'($sscanf(obs_rec[i], "%h", rec));
            check(rec[61] == (i == 1), $sformatf("record %0d poisoned flag %0d", i, rec[61]));
          end
          check(obs_cnt["PARITY_ERRORS"] == 1, $sformatf(
                "PARITY_ERRORS %0d, expected 1", obs_cnt["PARITY_ERRORS"]));
          apb.get(RegIrqStatus, irq_status);
          check(irq_status[IrqParity], "interrupt status PARITY not set");
        end
        "saturated_subtract": check_saturation(obs_lines);
        "load_meets_scrub": begin
          // Every flipped row is reloaded while paused, so the datapath never reads a flip and
          // the scrubber corrects each flipped bit at most once
          check(obs_cnt["SEC_CORRECTED"] == 0 && obs_cnt["SCRUB_DED"] == 0 && obs_cnt["DED"] == 0,
                $sformatf("SEC_CORRECTED %0d SCRUB_DED %0d DED %0d", obs_cnt["SEC_CORRECTED"],
                          obs_cnt["SCRUB_DED"], obs_cnt["DED"]));
          check(obs_cnt["SCRUB_CORRECTED"] <= 32, $sformatf(
                "SCRUB_CORRECTED %0d for 32 flipped bits", obs_cnt["SCRUB_CORRECTED"]));
        end
        "gsn_wrap": begin
          int wrapped = 0;
          int shed_before = 0;
          int shed_after = 0;
          int dense_shed = 0;
          foreach (hooks.step_gsn[i]) begin
            if (hooks.step_gsn[i] >= GsnRange) wrapped++;
            if (hooks.step_shed[i] && hooks.step_gsn[i] < GsnRange) shed_before++;
            if (hooks.step_shed[i] && hooks.step_gsn[i] >= GsnRange) shed_after++;
            foreach (WrapDense[k]) begin
              if (hooks.step_shed[i] && hooks.step_gsn[i] == WrapDense[k]) dense_shed++;
            end
          end
          $display("WRAP %0d steps after GSN 65535, %0d records", wrapped, obs_rec.size());
          $display("WRAP shed steps %0d before and %0d after the wrap, %0d of 4 dense steps shed",
                   shed_before, shed_after, dense_shed);
          check(wrapped > 300, $sformatf("only %0d steps ran after the wrap", wrapped));
          check(shed_before > 0 && shed_after > 0, "shedding does not cross the wrap");
          check(dense_shed == 4, $sformatf(
                "%0d of the 4 dense steps ran in shed mode", dense_shed));
          check(obs_rec.size() == WrapWindows, $sformatf(
                "%0d records, expected %0d", obs_rec.size(), WrapWindows));
        end
        "pool_stall_overload": begin
          int windows = StallDenseWindows + StallQuietWindows + 2;
          check(obs_rec.size() == windows, $sformatf(
                "%0d records, expected %0d", obs_rec.size(), windows));
          foreach (obs_rec[i]) begin
            bit [63:0] rec;
            void'($sscanf(obs_rec[i], "%h", rec));
            check(rec[55:48] == 8'(i), $sformatf("record %0d carries window %0d", i, rec[55:48]));
          end
          check(obs_cnt["TRIG_DROPPED"] == 0 && obs_cnt["RECORDS_DROPPED"] == 0, $sformatf(
                "TRIG_DROPPED %0d RECORDS_DROPPED %0d", obs_cnt["TRIG_DROPPED"],
                obs_cnt["RECORDS_DROPPED"]));
        end
        "lane_hold_late_port", "lane_hold_short_period", "lane_hold_longest_latency": begin
          for (int p = 0; p < num_ports; p++) begin
            $display("HOLD port %0d longest hit_ready low run %0d cycles, bound %0d", p,
                     ready_low_max[p], ready_limit);
          end
          check(obs_cnt["POOL_STALL"] == 0, $sformatf("POOL_STALL %0d", obs_cnt["POOL_STALL"]));
          check_ready_fall();
        end
        "port_skew_quiet", "port_skew_random": begin
          check(obs_cnt["POOL_STALL"] == 0 && obs_cnt["WIN_REFUSED"] == 0, $sformatf(
                "POOL_STALL %0d WIN_REFUSED %0d", obs_cnt["POOL_STALL"], obs_cnt["WIN_REFUSED"]));
          check(obs_rec.size() == win_t0.size(), $sformatf(
                "%0d records for %0d windows", obs_rec.size(), win_t0.size()));
          check_ready_fall();
        end
        "pool_read_back_to_back": check_back_to_back(3);
        "pool_read_wrap": check_pool_wrap(obs_lines);
        "skew_latency_drop": queue_end_checks();
        "skew_latency_drop_below": begin
          queue_end_checks();
          drop_below_end_checks();
        end
        "skew_quiet_port_longest_latency", "batch_seal_dense_steps", "batch_seal_latency_zero",
            "reset_queue_one_cycle": begin
          queue_end_checks();
          check_ready_fall();
        end
        "pool_stall_queue_full": begin
          int longest = 0;
          void'(hold_run_summary());

          // The longest run here includes a run still open at the end
          for (int p = 0; p < num_ports; p++) begin
            if (ready_low_max[p] > longest) longest = ready_low_max[p];
          end
          check(longest > ch_per_port + 8, $sformatf(
                "hit_ready low for at most %0d cycles, no sample queue filled", longest));
          check(obs_rec.size() == QueueStallWindows + 2, $sformatf(
                "%0d records, expected %0d", obs_rec.size(), QueueStallWindows + 2));
        end
        "hold_sparse_backlog": hold_end_checks();
        "hold_one_set_backlog": one_set_end_checks();
        "hold_small_drop": small_drop_end_checks();
        "skew_latency_rise_miss": rise_miss_end_checks();
        "hold_drop_late_end": late_end_checks();
        "credit_dense_72", "credit_dense_72_below", "credit_dense_73", "credit_dense_73_below",
            "credit_lanes_288", "credit_lanes_288_below", "credit_long_batch_72",
            "credit_chain_72", "credit_chain_72_below", "credit_chain_72_margin",
            "credit_lanes_288_margin":
        credit_end_checks();
        "seal_rate_early_port": seal_rate_end_checks();
        "dense_port_fifo_at_seal": dense_port_fifo_end_checks();
        default: ;
      endcase
    endtask

    // ========================================================================
    // RELEASE MISS BELOW THE MINIMUM
    // ========================================================================
    // Window B raises HIT_LATENCY from 96 to 1023 and keeps RELEASE_DELAY at the minimum for
    // 96. The quiet ports are sealed by the timer only, at T_end + 1023, so no step of B is
    // complete at its release, and each later release is taken from a completion that comes
    // before the next seal.
    task test_skew_latency_rise_miss();
      int t0;
      int tag;
      queue_bring_up(SkewLengthA, QueueLowLatency, tag, t0);

      queue_next_window(SkewLengthB, QueueLongestLatency, release_minimum(QueueLowLatency),
                        tag, t0);
      early_port_hits(tag, t0, SkewLengthB, SkewLengthA);
      measure_ready = 1;
      ready_limit = ready_bound(1);
      expect_nonzero = '{"BINNED", "RELEASE_MISS"};
    endtask

    // Lower bound on the release misses of skew_latency_drop_below. The quiet ports seal the last
    // step of A and the first steps of B in one timer seal, and lane 0 then runs their low and
    // high passes one step at a time, each n + 3 cycles with n the channels that port 0 hits. A
    // release R(g) is at most the later of R of the last step of A, T_end(g) + RELEASE_DELAY and
    // the completion of step g - 1, so a step whose high pass ends after the first two misses.
    function int forced_drop_misses();
      int pass = skew_channels() + 3;
      int release_a = win_t0[0] + (win_last[0] + 1) * win_period[0] + queue_delay[0];
      int seal = 0;
      int low = 0;
      int high = 0;
      int forced = 0;
      for (int w = 0; w < 2; w++) begin
        int latency = w == 0 ? QueueLongestLatency : QueueLowLatency;
        for (int s = 0; s <= win_last[w]; s++) begin
          int t_end = win_t0[w] + (s + 1) * win_period[w];
          if (t_end + latency > seal) seal = t_end + latency;
          low = (seal + 1 > low ? seal + 1 : low) + pass;
          high = (low > high ? low : high) + pass;
          if (w == 1 && high > release_a && high > t_end + queue_delay[1]) forced++;
        end
      end
      return forced;
    endfunction

    function void drop_below_end_checks();
      int forced;
      if (win_t0.size() != 2 || queue_delay.size() != 2) begin
        check(0, $sformatf("%0d windows opened, expected 2", win_t0.size()));
        return;
      end
      forced = forced_drop_misses();
      $display("QUEUE at least %0d release misses forced by the lane passes, RELEASE_MISS %0d",
               forced, obs_cnt["RELEASE_MISS"]);
      check(forced > 0, "the stimulus forces no release miss");
      check(obs_cnt["RELEASE_MISS"] >= forced, $sformatf(
            "RELEASE_MISS %0d, but the lane passes force at least %0d", obs_cnt["RELEASE_MISS"],
            forced));
    endfunction

    // Every step of B misses, and none starts before its timer seal
    function void rise_miss_end_checks();
      int first_gsn;
      int seen = 0;
      int early = 0;
      queue_end_checks();
      if (win_t0.size() != 2) begin
        check(0, $sformatf("%0d windows opened, expected 2", win_t0.size()));
        return;
      end

      first_gsn = win_last[0] + 1;
      foreach (hooks.step_gsn[i]) begin
        int step = hooks.step_gsn[i] - first_gsn;
        int seal = win_t0[1] + (step + 1) * win_period[1] + QueueLongestLatency;
        if (step < 0 || step >= SkewLengthB) continue;
        seen++;
        if (hooks.step_start[i] <= seal) begin
          early++;
          $display("RISE step %0d of window B started in cycle %0d, sealed in %0d", step,
                   hooks.step_start[i], seal);
        end
      end
      $display("RISE %0d steps of window B run, RELEASE_MISS %0d, expected %0d", seen,
               obs_cnt["RELEASE_MISS"], SkewLengthB);
      check(seen == SkewLengthB, $sformatf("%0d of %0d steps of window B ran", seen,
                                           SkewLengthB));
      check(early == 0, $sformatf("%0d steps of window B started by their timer seal", early));
      check(obs_cnt["RELEASE_MISS"] == SkewLengthB, $sformatf(
            "RELEASE_MISS %0d, expected %0d", obs_cnt["RELEASE_MISS"], SkewLengthB));
    endfunction

    // ========================================================================
    // MEMBRANE FLIP WINDOWS
    // ========================================================================
    localparam int FlipInputs = 3;
    localparam int FlipWriteBack = 7;  // membrane write-back after the compare
    localparam int FlipSetDelay = 3;  // PARITY after the compare that reads the word

    typedef struct {
      int row;  // 0 for layer 1, 1 for layer 2
      int cycle;  // flip cycle from S of step 1 of F
      string name;
    } window_flip_t;

    // Each case flips one stored membrane bit around step 1 of a two-step window F, with window
    // N behind it. Only the compare of the flipped row's layer reads it. A flip before that
    // compare poisons F, one from the compare to the cycle before its write-back is overwritten,
    // and a later one is read by the same compare of step 0 of N. Row 0 is flipped in core 7 at
    // full size, which hosts layer 1 alone, and in core 0 at small size. Row 1 holds layer 2 in
    // core 0 at both sizes.
    // PARITY is read three cycles before its set cycle and in it, the pin must rise exactly
    // then, and PARITY_ERRORS is read on either side of the set cycle.
    task test_membrane_flip_windows();
      bit full = ch_per_port == ChPerPortFull;
      int layer_1_core = full ? 7 : 0;
      int compare_1 = FlipInputs + 6;  // from S, no layer 1 spikes
      int compare_2 = FlipInputs + 11;
      int step_cycles = FlipInputs + 18;
      window_flip_t cases[$];
      bit poisoned[$];
      bit [31:0] counted = 0;

      // Cases, cycles from S
      cases.push_back('{0, -1, "row 0 before the start"});
      cases.push_back('{0, 0, "row 0 in the start cycle"});
      cases.push_back('{0, compare_1 - 1, "row 0 in the cycle before the layer 1 compare"});
      cases.push_back('{0, compare_1, "row 0 in the layer 1 compare"});
      cases.push_back('{0, compare_2, "row 0 in the layer 2 compare cycle"});
      cases.push_back('{0, compare_1 + FlipWriteBack - 1,
                        "row 0 in the cycle before its write-back"});
      cases.push_back('{0, compare_1 + FlipWriteBack, "row 0 in its write-back cycle"});
      cases.push_back('{0, step_cycles, "row 0 in the end cycle"});
      cases.push_back('{1, compare_1, "row 1 in the layer 1 compare"});
      cases.push_back('{1, compare_2 - 1, "row 1 in the cycle before the layer 2 compare"});
      cases.push_back('{1, compare_2, "row 1 in the layer 2 compare"});
      cases.push_back('{1, compare_2 + FlipWriteBack - 1,
                        "row 1 in the cycle before its write-back"});
      cases.push_back('{1, compare_2 + FlipWriteBack, "row 1 in its write-back cycle"});

      fork
        watch_irq();
      join_none
      bring_up(2);
      apb.set(RegL1Cfg, layer_cfg('h80));
      apb.set(RegL2Cfg, layer_cfg('h80));
      commit();

      foreach (cases[i]) begin
        string what = $sformatf("membrane flip %s", cases[i].name);
        bit [15:0] count_addr = counter_addr("PARITY_ERRORS");
        int from;
        int t0_f;
        int t0_n;
        int tag_f;
        int tag_n;
        int gsn_f;
        int gsn_n;
        int start;
        int compare;
        int next_start;
        int next_compare;
        int flip_cycle;
        int set_cycle;
        int push;
        bit lost;
        bit next;
        string reader;
        bit [31:0] count;

        // Windows and step times
        irq_only(IrqParity, from);
        irq_open(2, t0_f, tag_f, gsn_f);
        irq_open(2, t0_n, tag_n, gsn_n);
        for (int k = 0; k < FlipInputs; k++) begin
          irq_hit(tag_f, ch_per_port + 2 * k, 1, IrqQuietAmp, t0_f + period + 10 + k);
        end
        start = idle_start(t0_f, 1);
        next_start = idle_start(t0_n, 0);
        compare = start + (cases[i].row == 0 ? compare_1 : compare_2);
        next_compare = next_start + (cases[i].row == 0 ? compare_1 : compare_2) - FlipInputs;
        model_agrees(gsn_f + 1, start, step_cycles, what);
        model_agrees(gsn_n, next_start, 18, what);

        flip_cycle = start + cases[i].cycle;
        lost = flip_cycle >= compare && flip_cycle < compare + FlipWriteBack;
        next = flip_cycle >= compare + FlipWriteBack;
        set_cycle = (next ? next_compare : compare) + FlipSetDelay;

        // Flip
        wait_until(flip_cycle);
        check(vif.next_cycle == flip_cycle, $sformatf(
              "%s: flip in cycle %0d, planned for %0d", what, vif.next_cycle, flip_cycle));
        void'(flip_membrane_bit(cases[i].row == 0 ? layer_1_core : 0, cases[i].row, 0));

        // Status and counter around the set cycle
        if (lost) begin
          expect_status(next_compare + FlipSetDelay, IrqParity, 0, what);
        end else begin
          int early = set_cycle - 2 * FlipSetDelay;
          if (early - 1 >= vif.next_cycle) expect_status(early, IrqParity, 0, what);
          if (set_cycle - FlipSetDelay - 1 >= vif.next_cycle) begin
            read_at(set_cycle - FlipSetDelay, count_addr, count);
            check(count == counted, $sformatf(
                  "%s: PARITY_ERRORS %0d with first access in %0d, set cycle %0d, expected %0d",
                  what, count, set_cycle - FlipSetDelay, set_cycle, counted));
          end
          expect_status(set_cycle, IrqParity, 1, what);
          read_at(set_cycle + FlipSetDelay, count_addr, count);
          check(count == counted + 1, $sformatf(
                "%s: PARITY_ERRORS %0d with first access in %0d, set cycle %0d, expected %0d",
                what, count, set_cycle + FlipSetDelay, set_cycle, counted + 1));
        end
        push = quiet_push(t0_n, 2);
        read_at(push + 4, count_addr, count);
        check(count == counted + !lost, $sformatf("%s: PARITY_ERRORS %0d, expected %0d", what,
                                                  count, counted + !lost));
        counted = count;

        // Pin
        if (lost) begin
          expect_irq(from, push, 0, what);
        end else begin
          expect_irq(from, set_cycle - 1, 0, what);
          expect_irq(set_cycle, push, 1, what);
        end
        if (lost) reader = "no window";
        else if (next) reader = "window N";
        else reader = "window F";
        $display("FLIP %s: cycle %0d, S %0d, compare %0d, read by %s, PARITY expected in %0d",
                 what, flip_cycle, start, compare, reader, lost ? -1 : set_cycle);
        poisoned.push_back(!lost && !next);
        poisoned.push_back(next);
      end

      // Poisoned flag of every record
      wait_records(poisoned.size());
      foreach (obs_rec[i]) begin
        bit [63:0] rec;
        void'($sscanf(obs_rec[i], "%h", rec));
        if (i >= poisoned.size()) break;
        check(rec[55:48] == 8'(i) && rec[61] == poisoned[i], $sformatf(
              "record %0d of window %0d poisoned %0d, expected %0d", i, rec[55:48], rec[61],
              poisoned[i]));
      end
      check(obs_rec.size() == poisoned.size(), $sformatf("%0d records, expected %0d",
                                                         obs_rec.size(), poisoned.size()));
      expect_nonzero = '{"PARITY_ERRORS"};
    endtask

    // ========================================================================
    // MEMBRANE FLIPS UNDER TRAFFIC
    // ========================================================================
    localparam int FlipTrafficCases = 4;
    localparam int FlipTrafficSteps = 3;
    localparam int FlipTrafficPeriod = 200;  // holds a step with every layer 1 neuron fed
    localparam int FlipTrafficDraws = 4;
    localparam int FlipQuietCases = 8;
    localparam int FlipQuietThr = 32767;
    localparam int FlipReadLead = 8;  // earliest read flip before S
    localparam int FlipLateSpread = 14;
    localparam int MembraneWord = 17;  // membrane and parity bit of one lane

    typedef struct {
      int cycle;
      int core;
      int group;
      int slot;
      int bit_index;
    } membrane_flip_t;

    function automatic bit has_text(string text, string part);
      for (int i = 0; i + part.len() <= text.len(); i++) begin
        if (text.substr(i, i + part.len() - 1) == part) return 1;
      end
      return 0;
    endfunction

    function string membrane_key(int core, int group);
      foreach (ff_probes[k]) begin
        if (has_text(k, $sformatf("g_core[%0d].", core)) &&
            has_text(k, $sformatf("g_membrane[%0d].u_membrane", group)))
          return k;
      end
      return "";
    endfunction

    function void membrane_size(int core, output int groups, output int depth, output int width);
      groups = 0;
      depth = 0;
      width = 0;
      while (membrane_key(core, groups) != "") begin
        depth = ff_probes[membrane_key(core, groups)].depth();
        width = ff_probes[membrane_key(core, groups)].width();
        groups++;
      end
    endfunction

    // The MFLIP line gives the row and the bit of the whole row, 17 * lane + k, with the stores
    // of four lanes one after the other
    function bit flip_membrane_store(membrane_flip_t flip);
      string key = membrane_key(flip.core, flip.group);
      int width;
      if (key == "") begin
        tb_error($sformatf("membrane store %0d of core %0d not found", flip.group, flip.core));
        return 0;
      end
      width = ff_probes[key].width();
      check(width == 4 * MembraneWord, $sformatf("membrane store %s is %0d bits wide", key,
                                                 width));
      $display("MEMBRANE RAM %s (%0dx%0d), flip of slot %0d bit %0d in cycle %0d", key,
               ff_probes[key].depth(), width, flip.slot, flip.bit_index, vif.next_cycle);
      stim($sformatf("MFLIP %0d %0d %0d %0d", vif.next_cycle, flip.core, flip.slot,
                     4 * MembraneWord * flip.group + flip.bit_index));
      ff_probes[key].flip(flip.slot, flip.bit_index);
      return 1;
    endfunction

    // Fire compares of the layers a core hosts, for a step with no spike events
    function void core_compares(int core, int start, int n_in, output int first,
                                output int last);
      first = start + n_in + 6;
      if (core < num_cores / 2) last = first + 5;
      else if (core == num_cores / 2) last = start + 18 + n_in - 2;
      else last = first;
    endfunction

    function automatic bit draw_flip(int core, int earliest, int latest,
                                     ref membrane_flip_t flips[$]);
      int groups;
      int depth;
      int width;
      membrane_flip_t flip;
      membrane_size(core, groups, depth, width);
      if (groups == 0 || depth == 0 || width == 0) begin
        tb_error($sformatf("membrane store of core %0d not found", core));
        return 0;
      end
      flip.core = core;
      flip.cycle = earliest + int'($urandom_range(latest - earliest));
      flip.group = int'($urandom_range(groups - 1));
      flip.slot = int'($urandom_range(depth - 1));
      flip.bit_index = int'($urandom_range(width - 1));

      // One flip per store and edge
      foreach (flips[i]) begin
        if (flips[i].core == core && flips[i].group == flip.group && flips[i].cycle == flip.cycle)
          return 0;
      end
      flips.push_back(flip);
      return 1;
    endfunction

    task apply_flips(membrane_flip_t flips[$], string what);
      flips.sort() with (item.cycle);
      foreach (flips[i]) begin
        wait_until(flips[i].cycle);
        check(vif.next_cycle == flips[i].cycle, $sformatf(
              "%s: flip in cycle %0d, planned for %0d", what, vif.next_cycle, flips[i].cycle));
        void'(flip_membrane_store(flips[i]));
      end
    endtask

    // Every stored layer 1 membrane of a core after a step, as the model has it
    function bit model_core_nonzero(int gsn, int core);
      string key = $sformatf("MEM L1 %0d", gsn);
      string words[$];
      if (model_board == null || !model_board.exp_lines.exists(key)) return 0;
      split(model_board.exp_lines[key], words);
      if (words.size() < (core + 1) * core_lanes) return 0;
      for (int l = 0; l < core_lanes; l++) begin
        if (words[core * core_lanes + l].atohex() == 0) return 0;
      end
      return 1;
    endfunction

    // Part one feeds every layer 1 neuron with a quiet hit in every step of a three-step
    // window, so layer 1 holds nonzero membranes and no neuron fires. Flips of any slot and bit
    // land where every layer of their core loses them in step 1. Part two runs one-step quiet
    // windows with every threshold at 32767 and the readout counting spikes, so a corrupted zero
    // membrane cannot fire and the last-step write-back stores 0. Each case there flips one bit
    // read by F, one read by N, both or neither, and one or two lost bits.
    task test_membrane_flip_traffic();
      bit poisoned[$];
      bit [31:0] counted = 0;
      int n_in = num_cores * core_lanes;
      int readers[$];
      fork
        watch_irq();
      join_none
      bring_up(FlipTrafficSteps, FlipTrafficPeriod);
      apb.set(RegL1Cfg, layer_cfg('h80));
      apb.set(RegL2Cfg, layer_cfg('h80));
      commit();

      // NONZERO MEMBRANES, LOST FLIPS
      for (int i = 0; i < FlipTrafficCases; i++) begin
        string what = $sformatf("membrane flip under traffic, case %0d", i);
        membrane_flip_t flips[$];
        int lossy[$];
        int from;
        int t0;
        int tag;
        int gsn;
        int start;
        int first;
        int last;
        int push;
        bit [31:0] count;

        irq_only(IrqParity, from);
        irq_open(FlipTrafficSteps, t0, tag, gsn);
        for (int s = 0; s < FlipTrafficSteps; s++) begin
          for (int n = 0; n < n_in; n++) begin
            irq_hit(tag, 2 * n, s, IrqQuietAmp, t0 + s * period + 10 + n);
          end
          model_agrees(gsn + s, idle_start(t0, s), 18 + n_in, what);
        end
        start = idle_start(t0, 1);
        push = idle_start(t0, FlipTrafficSteps - 1) + 18 + n_in + 3;

        // Cores in which both layers lose a flip
        for (int c = 0; c < num_cores; c++) begin
          core_compares(c, start, n_in, first, last);
          if (last <= first + FlipWriteBack - 1) lossy.push_back(c);
        end
        for (int j = 0; j < FlipTrafficDraws; j++) begin
          int core = lossy[$urandom_range(lossy.size() - 1)];
          core_compares(core, start, n_in, first, last);
          void'(draw_flip(core, last, first + FlipWriteBack - 1, flips));
        end
        apply_flips(flips, what);

        expect_status(push + 1, IrqParity, 0, what);
        read_at(push + 4, counter_addr("PARITY_ERRORS"), count);
        check(count == counted, $sformatf("%s: PARITY_ERRORS %0d, expected %0d", what, count,
                                          counted));
        counted = count;
        expect_irq(from, push + 4, 0, what);
        foreach (flips[j]) begin
          $display("FLIP %s: core %0d store %0d slot %0d bit %0d in cycle %0d, S %0d, lost",
                   what, flips[j].core, flips[j].group, flips[j].slot, flips[j].bit_index,
                   flips[j].cycle, start);
          if (pass == 2) begin
            check(model_core_nonzero(gsn, flips[j].core), $sformatf(
                  "%s: layer 1 of core %0d holds a zero membrane after step 0", what,
                  flips[j].core));
          end
        end
        poisoned.push_back(0);
      end

      // QUIET WINDOWS, READ AND LOST FLIPS
      wait_until(vif.next_cycle + 8);
      apb.set(RegWinLength, 1);
      apb.set(RegL1Thr, FlipQuietThr);
      apb.set(RegL2Thr, FlipQuietThr);
      apb.set(RegRoCfg, layer_cfg('h80) | 32'(1) << CfgSpikeMode);
      apb.set(RegRoThr, FlipQuietThr);
      commit();

      // One read flip per case and kind, spread over the cores
      for (int i = 0; i < FlipQuietCases; i++) readers.push_back(i % num_cores);
      readers.shuffle();
      for (int i = 0; i < FlipQuietCases; i++) begin
        string what = $sformatf("membrane flip in a quiet window, case %0d", i);
        bit read_f = i[0];
        bit read_n = i[1];
        int lost = 1 + int'($urandom_range(1));
        membrane_flip_t flips[$];
        int lossy[$];
        int from;
        int t0_f;
        int t0_n;
        int tag_f;
        int tag_n;
        int gsn_f;
        int gsn_n;
        int start;
        int next_start;
        int first;
        int last;
        int set_first = -1;
        int set_last = -1;
        int push;
        int rise = -1;
        bit [31:0] count;

        irq_only(IrqParity, from);
        irq_open(1, t0_f, tag_f, gsn_f);
        irq_open(1, t0_n, tag_n, gsn_n);
        start = idle_start(t0_f, 0);
        next_start = idle_start(t0_n, 0);
        push = quiet_push(t0_n, 1);
        model_agrees(gsn_f, start, 18, what);
        model_agrees(gsn_n, next_start, 18, what);

        // Read by F, before the core's first compare
        if (read_f) begin
          int core = readers.pop_front();
          core_compares(core, start, 0, first, last);
          void'(draw_flip(core, start - FlipReadLead, first - 1, flips));
          set_first = first + 3;
          set_last = last + 3;
        end

        // Lost in F
        for (int c = 0; c < num_cores; c++) begin
          core_compares(c, start, 0, first, last);
          if (last <= first + FlipWriteBack - 1) lossy.push_back(c);
        end
        for (int j = 0; j < lost; j++) begin
          int core = lossy[$urandom_range(lossy.size() - 1)];
          core_compares(core, start, 0, first, last);
          void'(draw_flip(core, last, first + FlipWriteBack - 1, flips));
        end

        // Read by N, after the core's last write-back in F
        if (read_n) begin
          int core = readers.pop_front();
          core_compares(core, start, 0, first, last);
          void'(draw_flip(core, last + FlipWriteBack, last + FlipWriteBack + FlipLateSpread,
                          flips));
          if (!read_f) begin
            core_compares(core, next_start, 0, first, last);
            set_first = first + 3;
            set_last = last + 3;
          end
        end
        apply_flips(flips, what);

        // Status, counter and pin
        expect_status(push + 1, IrqParity, read_f || read_n, what);
        read_at(push + 4, counter_addr("PARITY_ERRORS"), count);
        check(count == counted + read_f + read_n, $sformatf(
              "%s: PARITY_ERRORS %0d, expected %0d", what, count, counted + read_f + read_n));
        counted = count;
        if (read_f || read_n) begin
          expect_irq(from, set_first - 1, 0, what);
          rise = irq_rise(set_first, set_last);
          check(rise >= 0, $sformatf("%s: irq did not rise from %0d to %0d", what, set_first,
                                     set_last));
          if (rise >= 0) expect_irq(rise, push + 4, 1, what);
        end else begin
          expect_irq(from, push + 4, 0, what);
        end
        foreach (flips[j]) begin
          $display("FLIP %s: core %0d store %0d slot %0d bit %0d in cycle %0d, S %0d and %0d",
                   what, flips[j].core, flips[j].group, flips[j].slot, flips[j].bit_index,
                   flips[j].cycle, start, next_start);
        end
        $display("FLIP %s: F expected %s, N expected %s, irq in %0d", what,
                 read_f ? "poisoned" : "clean", read_n ? "poisoned" : "clean", rise);
        poisoned.push_back(read_f);
        poisoned.push_back(read_n);
      end

      // Poisoned flag of every record
      wait_records(poisoned.size());
      foreach (obs_rec[i]) begin
        bit [63:0] rec;
        void'($sscanf(obs_rec[i], "%h", rec));
        if (i >= poisoned.size()) break;
        check(rec[55:48] == 8'(i) && rec[61] == poisoned[i], $sformatf(
              "record %0d of window %0d poisoned %0d, expected %0d", i, rec[55:48], rec[61],
              poisoned[i]));
      end
      check(obs_rec.size() == poisoned.size(), $sformatf("%0d records, expected %0d",
                                                         obs_rec.size(), poisoned.size()));
      expect_nonzero = '{"PARITY_ERRORS"};
    endtask

    `include "cb_tb_random.svh"
    `include "cb_tb_intake.svh"
    `include "cb_tb_hold.svh"
    `include "cb_tb_irq.svh"
    `include "cb_tb_errors.svh"
    `include "cb_tb_ecc_halves.svh"
    `include "cb_tb_ecc_layers.svh"
    `include "cb_tb_ecc_case.svh"
    `include "cb_tb_commit.svh"
    `include "cb_tb_winstart.svh"
    `include "cb_tb_config_random.svh"
    `include "cb_tb_settings.svh"
    `include "cb_tb_review.svh"
    `include "cb_tb_review_start.svh"
    `include "cb_tb_review_audit.svh"
    `include "cb_tb_review_more.svh"
    `include "cb_tb_regmap.svh"
    `include "cb_tb_meet.svh"
    `include "cb_tb_reset_edges.svh"
    `include "cb_tb_probe.svh"
    `include "cb_tb_spec_gaps.svh"
    `include "cb_tb_counter_cycles.svh"
    `include "cb_tb_branch_holes.svh"
    `include "cb_tb_audit_regs.svh"
    `include "cb_tb_audit_hits.svh"
    `include "cb_tb_audit_network.svh"
  endclass

endpackage
