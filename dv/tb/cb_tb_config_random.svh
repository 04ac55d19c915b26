    // ========================================================================
    // RANDOM PARAMETER SETS
    // ========================================================================
    typedef struct {
      int length;
      int period;
      int hit_latency;
      int release_delay;
      int l1_cfg;
      int l1_thr;
      int l2_cfg;
      int l2_thr;
      int ro_cfg;
      int ro_thr;
      int class_thr;
      int trig_class_mask;
      int trig_logit_thr;
      int trig_latency;
      int shed_inputs;
      int shed_spikes1;
      int shed_spikes2;
      bit heavy;  // dense steps and wide showers allowed
    } config_set_t;

    // The model does not predict a full descriptor queue or pool, so the stimulus keeps both
    // below their depth. At full size a backlog of dense steps can add about 15 waiting
    // descriptors to the unreleased ones, so heavy traffic keeps fewer steps unreleased.
    localparam int ConfigHeavyLag = 14;
    localparam int ConfigQuietLag = 22;
    localparam int ConfigPoolSteps = 38;  // unreleased steps and backlog that share a pool
    localparam int ConfigPoolBudget = 960;
    localparam int ConfigWindowCycles = 15000;  // longer windows are closed by eos
    localparam int ConfigSealRoom = 12;  // last planned hit of a port ahead of the timer seal
    localparam int ConfigSealWaiting = 4;  // hits of a step that may still wait at its seal
    localparam int ConfigEntries = 4;

    // The run opens with windows at RELEASE_DELAY = 22 * P under dense steps, where the pools and
    // the descriptor queue may fill. The model then checks only what a stall cannot change, up to
    // the first window after a STEPS read that shows the engine drained, and TREADY stays high
    // until that window has started.
    localparam int ConfigDenseWindows = 2;
    localparam int ConfigDenseLag = 22;
    localparam int ConfigDensePeriodMax = 4095 / ConfigDenseLag;

    // Slowest conditioner that the intake allows, as the model bounds the hits that wait at a
    // seal: one hit per cycle from three cycles after acceptance, three cycles per seal, and a
    // seal no earlier than the flush of the step before it has handed over its seal token
    typedef struct {
      int open;  // open step of the port
      int samples;  // channels with planned hits in the open step
      bit seen[ChPerPortFull];
      int free;  // next take of a hit
      int last_take;
      int stream_free;  // flush of the last sealed step done
    } config_conditioner_t;

    config_set_t config_sets[$];  // parameter entries in allocation order
    int config_set_last[$];  // last window on each entry
    config_set_t config_now;
    config_set_t config_next;
    bit config_pending;  // config_next is committed for the next start
    int config_win_latency[$];
    int config_win_gsn[$];  // first GSN of each window
    int config_step_end[$];  // T_end by GSN
    int config_step_seal[$];  // Tseal by GSN
    int config_step_release[$];  // nominal release by GSN
    int config_lane_events[NumPortsFull][$];  // distinct channels hit, by GSN
    int config_skew[NumPortsFull];  // arrival pattern of each port in the current window
    int config_port_free[NumPortsFull];  // first cycle after the planned hits of each port
    config_conditioner_t config_cond[NumPortsFull];
    int config_heavy_until;  // backlog of the last heavy window drained
    int config_delay_max;
    int config_records_parsed;
    bit config_record_seen[int];
    int config_tally[string];
    bit config_dense;  // windows of the dense part, outside the queue and pool limits
    bit config_steady;  // TREADY held high
    int config_held_until[2][$];  // settings changes and stuck clears a port may still hold
    bit config_loading;  // PAUSE set for a table round
    bit config_ctrl_busy;  // a reader's CTRL write in flight
    bit config_scrub;  // SCRUB_EN as last written
    bit config_mapped[256];  // mapped bits of the channel table
    int config_irq_cycle[$];  // cycles in which irq changed
    bit config_irq_level[$];

    function int config_pick(int low, int high);
      if (high <= low) return low;
      return low + int'($urandom_range(high - low));
    endfunction

    function void config_count(string what);
      if (!config_tally.exists(what)) config_tally[what] = 0;
      config_tally[what]++;
    endfunction

    function int config_cost(config_set_t set);
      return 18 + set.shed_inputs + set.shed_spikes1 + set.shed_spikes2;
    endfunction

    function bit config_clash(config_set_t first, config_set_t second);
      return config_cost(first) >= second.period || config_cost(second) >= first.period;
    endfunction

    // ========================================================================
    // PARAMETER ENTRIES
    // ========================================================================
    function bit config_record_done(int window);
      while (config_records_parsed < obs_rec.size()) begin
        bit [63:0] rec;
        void'($sscanf(obs_rec[config_records_parsed], "%h", rec));
        config_record_seen[int'(rec[55:48])] = 1;
        config_records_parsed++;
      end
      return config_record_seen.exists(window % 256);
    endfunction

    // An older entry is freed once the record of its last window has been pushed, which is
    // before it is seen on the stream
    function bit config_maybe_allocated(int entry);
      return entry == config_sets.size() - 1 || !config_record_done(config_set_last[entry]);
    endfunction

    // The record of a window comes no earlier than T_end + RELEASE_DELAY of its last step
    function bit config_surely_allocated(int entry, int margin);
      int window;
      int gsn;
      if (entry == config_sets.size() - 1) return 1;
      window = config_set_last[entry];
      gsn = config_win_gsn[window] + win_last[window];
      return vif.next_cycle + margin < config_step_end[gsn] + config_sets[entry].release_delay;
    endfunction

    function int config_allocated();
      int used = 0;
      foreach (config_sets[e]) used += int'(config_maybe_allocated(e));
      return used;
    endfunction

    function int config_latency_eff(int latency);
      int eff = latency;
      int first = config_step_end.size();
      foreach (config_win_gsn[v]) begin
        int distance = first - (config_win_gsn[v] + win_last[v]);
        if (config_win_latency[v] - 3 * distance > eff) eff = config_win_latency[v] - 3 * distance;
      end
      return eff;
    endfunction

    // ========================================================================
    // DRAWS
    // ========================================================================
    function int config_threshold();
      case ($urandom_range(9))
        0: return 1;
        1: return 32767;
        2, 3: return config_pick(1, 32767);
        default: return config_pick(200, 3000);
      endcase
    endfunction

    function int config_decay();
      case ($urandom_range(7))
        0: return 0;
        1: return 255;
        default: return config_pick(0, 255);
      endcase
    endfunction

    function int config_layer();
      return int'(layer_cfg(config_decay(), $urandom_range(3) == 0, $urandom_range(2) == 0,
                            $urandom_range(3) == 0, $urandom_range(3) == 0));
    endfunction

    function int config_signed(int low, int high);
      case ($urandom_range(9))
        0: return 'h8000;
        1: return 'h7FFF;
        default: return config_pick(low, high) & 'hFFFF;
      endcase
    endfunction

    function int config_period();
      case ($urandom_range(9))
        0: return 72;
        1: return 1023;
        2, 3: return config_pick(73, 400);
        default: return config_pick(72, 110);
      endcase
    endfunction

    function int config_dense_period();
      case ($urandom_range(4))
        0, 1: return 72;
        2: return config_pick(73, 110);
        default: return config_pick(73, ConfigDensePeriodMax);
      endcase
    endfunction

    function int config_length();
      case ($urandom_range(9))
        0: return 256;
        1, 2: return 1;
        3, 4: return config_pick(2, 3);
        5: return config_pick(17, 48);
        default: return config_pick(4, 16);
      endcase
    endfunction

    function int config_latency();
      case ($urandom_range(9))
        0: return 0;
        1: return 1023;
        2, 3, 4: return config_pick(0, 1023);
        5: return config_pick(24, 160);
        default: return config_pick(0, 200);
      endcase
    endfunction

    // Caps of a cost from low to high, split at random over the three fields
    function void config_caps(ref config_set_t set, input int low, int high);
      int total;
      int rest;
      if (high > 18 + 511 + 255 + 127) high = 18 + 511 + 255 + 127;
      if (low < 18) low = 18;
      case ($urandom_range(7))
        0: total = low - 18;
        1: total = high - 18;
        default: total = config_pick(low - 18, high - 18);
      endcase
      set.shed_inputs = config_pick(total > 382 ? total - 382 : 0, total < 511 ? total : 511);
      rest = total - set.shed_inputs;
      set.shed_spikes1 = config_pick(rest > 127 ? rest - 127 : 0, rest < 255 ? rest : 255);
      set.shed_spikes2 = rest - set.shed_spikes1;
    endfunction

    // Everything but the caps and the period
    function void config_fields(ref config_set_t set);
      bit spike_mode = $urandom_range(1);
      int minimum;
      int most;
      set.length = config_length();
      set.hit_latency = config_latency();
      set.l1_cfg = config_layer();
      set.l1_thr = config_threshold();
      set.l2_cfg = config_layer() | int'($urandom_range(1)) << CfgRecurEn;
      set.l2_thr = config_threshold();
      set.ro_cfg = config_layer() | int'(spike_mode) << CfgSpikeMode |
          int'($urandom_range(3)) << CfgRuleLsb;
      set.ro_thr = config_threshold();
      set.class_thr = spike_mode ? config_signed(0, 6) : config_signed(-'h1000, 'h2000);
      case ($urandom_range(4))
        0, 2: set.trig_class_mask = 'hFFFF;
        1: set.trig_class_mask = 0;
        default: set.trig_class_mask = int'($urandom_range('hFFFF));
      endcase
      set.trig_logit_thr = config_signed(-'h2000, 'h2000);
      case ($urandom_range(9))
        0, 1, 2: set.trig_latency = 0;
        3: set.trig_latency = 1023;
        default: set.trig_latency = config_pick(1, 1023);
      endcase

      // RELEASE_DELAY from its HL_eff minimum up to the span that the stimulus allows
      minimum = release_minimum(config_latency_eff(set.hit_latency));
      set.heavy = $urandom_range(1) &&
          (ch_per_port != ChPerPortFull || minimum <= ConfigHeavyLag * set.period);
      most = (set.heavy && ch_per_port == ChPerPortFull ? ConfigHeavyLag : ConfigQuietLag) *
          set.period;
      if (most > 4095) most = 4095;
      case ($urandom_range(6))
        0, 1: set.release_delay = minimum;
        2: set.release_delay = most;
        default: set.release_delay = config_pick(minimum, most);
      endcase
    endfunction

    task config_write(config_set_t set);
      apb.set(RegWinLength, set.length);
      apb.set(RegStepPeriod, set.period);
      apb.set(RegHitLatency, set.hit_latency);
      apb.set(RegReleaseDelay, set.release_delay);
      apb.set(RegL1Cfg, set.l1_cfg);
      apb.set(RegL1Thr, set.l1_thr);
      apb.set(RegL2Cfg, set.l2_cfg);
      apb.set(RegL2Thr, set.l2_thr);
      apb.set(RegRoCfg, set.ro_cfg);
      apb.set(RegRoThr, set.ro_thr);
      apb.set(RegClassThr, set.class_thr);
      apb.set(RegTrigClassMask, set.trig_class_mask);
      apb.set(RegTrigLogitThr, set.trig_logit_thr);
      apb.set(RegTrigLatency, set.trig_latency);
      apb.set(RegShedInputs, set.shed_inputs);
      apb.set(RegShedSpikes1, set.shed_spikes1);
      apb.set(RegShedSpikes2, set.shed_spikes2);
    endtask

    // A shadow value outside its range ends in PSLVERR and leaves commit pending as it was
    task config_bad_write();
      bit [15:0] addr[7] = '{RegWinLength, RegWinLength, RegStepPeriod, RegStepPeriod,
                             RegL1Thr, RegL2Thr, RegRoThr};
      bit [31:0] data[7] = '{0, 257, 71, 1024, 0, 32768, 0};
      int pick = int'($urandom_range(6));
      apb.write_expect(addr[pick], data[pick], 1, "out of range after COMMIT");
      expect_commit_pending(1, "after a shadow write out of range");
      config_count("shadow writes out of range");
    endtask

    // A port holds a settings change or a stuck clear until the seal update of its open step,
    // which is no later than ConfigHoldCycles after the write. The host keeps each kind well
    // below the four held updates, because the model cannot place an update of a step sealed
    // early by a hit and would find the limit undecided.
    localparam int ConfigHoldCycles = 2 * 1023 + 160;
    localparam int ConfigHeldSettings = 0;
    localparam int ConfigHeldClears = 1;

    function int config_held(int kind);
      while (config_held_until[kind].size() > 0 && config_held_until[kind][0] < vif.next_cycle)
        void'(config_held_until[kind].pop_front());
      return config_held_until[kind].size();
    endfunction

    function void config_hold(int kind);
      config_held_until[kind].push_back(vif.next_cycle + ConfigHoldCycles);
    endfunction

    task config_globals();
      int mask_on = $urandom_range(5) == 0 ? 0 : config_pick(4, 64);
      int mask_off = config_pick(0, mask_on);
      int stuck_steps = $urandom_range(5) == 0 ? 0 : config_pick(2, 64);
      apb.set(RegMaskCfg, mask_on | mask_off << 8 | stuck_steps << 16);
      apb.set(RegReleaseSteps, $urandom_range(9) == 0 ? 'hFFFF : config_pick(0, 200));
      config_hold(ConfigHeldSettings);
      config_hold(ConfigHeldSettings);
      apb.set(RegStepBudget, $urandom_range(9) == 0 ? 'hFFFF : config_pick(40, 500));
      apb.set(RegIrqEnable, $urandom_range('hFFF));
    endtask

    // ========================================================================
    // COMMIT
    // ========================================================================
    // A new set is drawn against the entries that may still be allocated, or against the newest
    // entry alone, which leaves the older entries to the model, or so that COMMIT must refuse
    // it: its own cost at or above its period, or a clash with the newest entry, which is always
    // allocated.
    task config_new_set(bit first, bit dense = 0);
      config_set_t set;
      config_set_t newest;
      int cost_limit = 1022;
      int period_floor = 72;
      int kind = first ? 0 : int'($urandom_range(7));
      int waited = 0;
      bit refuse_sure;
      bit accept_sure;
      bit err;

      // A start with commit pending is refused while four entries are allocated
      while (config_allocated() >= ConfigEntries) begin
        if (waited == 0 && $urandom_range(1)) begin
          config_count("sets skipped, queue full");
          return;
        end
        if (waited > 20000) begin
          config_count("sets skipped, queue full");
          return;
        end
        wait_cycles(32);
        waited += 32;
      end

      if (!first) newest = config_sets[config_sets.size()-1];
      foreach (config_sets[e]) begin
        if (!config_maybe_allocated(e)) continue;
        if (config_sets[e].period - 1 < cost_limit) cost_limit = config_sets[e].period - 1;
        if (config_cost(config_sets[e]) + 1 > period_floor)
          period_floor = config_cost(config_sets[e]) + 1;
      end
      set.period = config_period();
      config_fields(set);
      case (kind)
        1: begin
          if (set.period > 900) set.period = config_pick(72, 900);
          config_caps(set, set.period, set.period + 40);
        end
        2: begin
          if (config_cost(newest) >= 72 && $urandom_range(1)) begin
            set.period = config_pick(72, config_cost(newest));
            config_caps(set, 18, set.period - 1);
          end else if (newest.period <= 900) begin
            config_caps(set, newest.period, newest.period + 40);
            set.period = config_pick(config_cost(set) + 1, 1023);
          end else begin
            kind = 0;
          end
        end
        3: ;
        default: kind = 0;
      endcase
      if (kind == 3) begin
        if (!first && set.period <= config_cost(newest)) set.period = config_cost(newest) + 1;
        if (set.period > 1023) set.period = 1023;
        config_caps(set, 18, (set.period < newest.period ? set.period : newest.period) - 1);
      end
      if (kind == 0) begin
        if (set.period < period_floor) set.period = config_pick(period_floor, period_floor + 8);
        if (set.period > 1023) set.period = 1023;
        config_caps(set, 18, set.period - 1 < cost_limit ? set.period - 1 : cost_limit);
      end

      // The draw above fixed HIT_LATENCY and the heavy flag for the period of its first pick
      if (dense) begin
        set.period = config_dense_period();
        if (set.period < period_floor) set.period = period_floor;
        set.length = config_pick(8, 24);
        config_caps(set, 18, set.period - 1 < cost_limit ? set.period - 1 : cost_limit);
        set.release_delay = ConfigDenseLag * set.period;
        set.heavy = 1;
      end
      if (set.heavy && ch_per_port == ChPerPortFull && !dense &&
          set.release_delay > ConfigHeavyLag * set.period) set.heavy = 0;
      if (set.release_delay > ConfigQuietLag * set.period)
        set.release_delay = ConfigQuietLag * set.period;
      check(set.release_delay >= release_minimum(config_latency_eff(set.hit_latency)),
            $sformatf("RELEASE_DELAY %0d drawn below its minimum", set.release_delay));

      config_write(set);
      refuse_sure = config_clash(set, set);
      accept_sure = !refuse_sure;
      foreach (config_sets[e]) begin
        if (!config_clash(set, config_sets[e])) continue;
        if (config_surely_allocated(e, 24)) refuse_sure = 1;
        if (config_maybe_allocated(e)) accept_sure = 0;
      end
      apb.write(RegCommit, 1, err);
      $display("CONFIG COMMIT %0d: P %0d cost %0d length %0d HL %0d RD %0d %s, PSLVERR %0d",
               vif.cycle_now, set.period, config_cost(set), set.length, set.hit_latency,
               set.release_delay, set.heavy ? "heavy" : "quiet", err);
      if (refuse_sure) begin
        check(err, $sformatf("COMMIT of cost %0d at period %0d not refused", config_cost(set),
                             set.period));
      end else if (accept_sure) begin
        check(!err, $sformatf("COMMIT of cost %0d at period %0d refused", config_cost(set),
                              set.period));
      end else begin
        config_count("COMMIT outcomes left to the model");
      end
      check(kind == 0 || kind == 3 || refuse_sure, "a draw meant to be refused is not certain");
      config_count(err ? "COMMITs refused" : "COMMITs accepted");
      check(kind != 3 || !config_clash(set, newest), "a draw against the newest entry clashes");
      if (kind == 1) config_count("refusals by own cost");
      if (kind == 2) config_count("refusals by the newest entry");
      if (kind == 3) config_count("draws checked against the newest entry alone");

      if (err) begin
        expect_commit_pending(0, "after a refused COMMIT");
        return;
      end
      config_next = set;
      config_pending = 1;
      if ($urandom_range(7) == 0) config_bad_write();
      if ($urandom_range(7) == 0) begin
        apb.write_expect(RegCommit, 0, 0, "of 0");
        config_count("COMMIT writes of 0");
      end
    endtask

    // ========================================================================
    // WINDOWS
    // ========================================================================
    function int config_lag_limit(int t0);
      if (ch_per_port != ChPerPortFull) return ConfigQuietLag;
      if (config_now.heavy || t0 < config_heavy_until) return ConfigHeavyLag;
      return ConfigQuietLag;
    endfunction

    // Steps with T_end passed and their nominal release still to come, at every new step end
    function bit config_lag_ok(int t0, int last);
      int limit = config_lag_limit(t0);
      int previous = config_step_release.size() > 0 ? config_step_release[$] : 0;
      int release_new[$];
      for (int k = 0; k <= last; k++) begin
        int t_end = t0 + (k + 1) * period;
        int count = 0;
        int step_release = t_end + release_delay;
        if (step_release < previous) step_release = previous;
        previous = step_release;
        release_new.push_back(step_release);
        for (int h = config_step_release.size() - 1; h >= 0; h--) begin
          if (config_step_release[h] <= t_end) break;
          count++;
        end
        for (int j = k; j >= 0; j--) begin
          if (release_new[j] <= t_end) break;
          count++;
        end
        if (count > limit) return 0;
      end
      return 1;
    endfunction

    // Keeps the distinct channels of every lane over the last ConfigPoolSteps steps within the
    // budget, dropping the excess channels of the new step
    function void config_pool_limit(ref hit_t hits[$]);
      for (int lane = 0; lane < num_ports; lane++) begin
        int held = 0;
        int allowed;
        int kept = 0;
        bit seen[256];
        hit_t out[$];
        int size = config_lane_events[lane].size();
        for (int i = size - 1; i >= 0 && i >= size - (ConfigPoolSteps - 1); i--)
          held += config_lane_events[lane][i];
        allowed = ConfigPoolBudget - held;
        foreach (hits[i]) begin
          int channel = hits[i].channel;
          if (channel / ch_per_port == lane && !seen[channel]) begin
            if (kept >= allowed && !config_dense) continue;
            seen[channel] = 1;
            kept++;
          end
          out.push_back(hits[i]);
        end
        if (out.size() < hits.size()) config_count("steps thinned for the pool");
        hits = out;
        config_lane_events[lane].push_back(kept);
      end
    endfunction

    function int config_late_delay();
      if (hit_latency >= 100) return config_pick(hit_latency - 100, hit_latency - 36);
      return config_pick(0, hit_latency / 2);
    endfunction

    // Each port keeps its arrival pattern for the window: spread within the step, spread over
    // the allowance, a burst at the step start, or late, just before the timer seal
    function void config_queue(ref hit_t hits[$], input int tag, int step, int start, bit dense);
      for (int p = 0; p < num_ports; p++) begin
        bit [31:0] words[$];
        int arrival[$];
        int mode = config_skew[p];
        int gsn = config_step_end.size();
        int waiting = 0;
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
        foreach (words[i]) begin
          case (mode)
            0: arrival.push_back(start + config_pick(0, period - 1) + config_pick(0, 2));
            1: arrival.push_back(start + config_pick(0, period - 1 + hit_latency * 3 / 4));
            2: arrival.push_back(start + config_pick(0, 8));
            default: arrival.push_back(start + period + config_late_delay());
          endcase
        end
        arrival.sort();

        // The hits of a step are planned to be accepted ahead of its timer seal, also behind the
        // late hits of earlier steps. Late arrivals move forward, and hits that still find the
        // port busy are dropped. A hit is dropped as well when the conditioner could still leave
        // more than a few hits of its step waiting at the timer seal, which the RELEASE_DELAY
        // minimum would not cover. That happens when the first hits of a step seal earlier steps
        // with many samples, since each seal waits for the flush of the one before.
        foreach (words[i]) begin
          int room = start + period + hit_latency - ConfigSealRoom;
          int planned = arrival[i];
          int taken;
          int take;
          config_conditioner_t trial = config_cond[p];
          if (planned > room - (words.size() - 1 - i)) planned = room - (words.size() - 1 - i);
          if (planned < start) planned = start;
          taken = planned < config_port_free[p] ? config_port_free[p] : planned;
          if (taken > room) begin
            config_count("hits dropped ahead of a timer seal");
            continue;
          end
          take = config_take(trial, taken, gsn, int'(words[i][25:18]) % ch_per_port);
          if (take >= config_seal_of(gsn, start) && waiting >= ConfigSealWaiting) begin
            config_count("hits dropped behind the conditioner");
            continue;
          end
          if (take >= config_seal_of(gsn, start)) waiting++;
          dig[p].push(planned, words[i]);
          config_port_free[p] = taken + 1;
          config_cond[p] = trial;
        end
      end
    endfunction

    // Tseal of a step that is planned now, before its T_end is recorded
    function int config_seal_of(int gsn, int start);
      int seal = start + period + hit_latency;
      if (gsn > 0 && config_step_seal[gsn-1] > seal) seal = config_step_seal[gsn-1];
      return seal;
    endfunction

    function void config_seal(ref config_conditioner_t cond, input int cycle);
      int seal_start = (cond.last_take > cycle ? cond.last_take : cycle) + 3;
      if (cond.stream_free > seal_start) seal_start = cond.stream_free;
      cond.stream_free = seal_start + 3 + cond.samples;
      if (seal_start + 3 > cond.free) cond.free = seal_start + 3;
      cond.open++;
      cond.samples = 0;
      foreach (cond.seen[ch]) cond.seen[ch] = 0;
    endfunction

    // Takes a hit of step gsn accepted in cycle accept, after the timer seals up to that cycle and
    // the seals that the hit makes, and returns its take
    function int config_take(ref config_conditioner_t cond, input int accept, int gsn,
                             int channel);
      int take;
      while (cond.open < config_step_seal.size() && cond.open < gsn &&
             config_step_seal[cond.open] <= accept)
        config_seal(cond, config_step_seal[cond.open]);
      while (cond.open < gsn) config_seal(cond, accept);
      take = accept + 3 > cond.free ? accept + 3 : cond.free;
      cond.last_take = take;
      cond.free = take + 1;
      if (!cond.seen[channel]) begin
        cond.seen[channel] = 1;
        cond.samples++;
      end
      return take;
    endfunction

    function void config_refused_start(int start_cycle, int tag);
      timing.ws_cycle.push_back(start_cycle - 1);
      timing.ws_tag.push_back(tag);
    endfunction

    // One window on the set that its start takes: the committed one, or the newest entry
    function void config_window(int w);
      shower_e heavy_kinds[5] = '{ShowerNarrow, ShowerWide, ShowerDouble, ShowerLate, ShowerNone};
      shower_e quiet_kinds[3] = '{ShowerNarrow, ShowerDouble, ShowerNone};
      int t0;
      int tag;
      int last;
      int cap_last;
      int eos_cycle = -1;
      int eos_step = -1;
      int dense_first = -1;
      int dense_last = -1;
      int gap = 0;
      int tries = 0;
      int first_gsn = config_step_end.size();

      if (config_pending) begin
        config_sets.push_back(config_next);
        config_set_last.push_back(w);
        config_now = config_next;
        config_pending = 0;
      end else begin
        config_set_last[config_set_last.size()-1] = w;
        config_count("windows on the newest entry");
      end
      length = config_now.length;
      period = config_now.period;
      hit_latency = config_now.hit_latency;
      release_delay = config_now.release_delay;
      trig_latency = config_now.trig_latency;
      if (release_delay > config_delay_max) config_delay_max = release_delay;

      // Last step, from LENGTH or an eos, then the earliest start that keeps the queue in bounds
      last = length - 1;
      cap_last = ConfigWindowCycles / period - 1;
      if (last > cap_last || $urandom_range(3) == 0) begin
        eos_step = config_pick(0, last < cap_last ? last : cap_last);
        last = eos_step;
      end
      t0 = next_window;
      if (t0 < vif.next_cycle + 4) t0 = vif.next_cycle + 4;
      while (!config_dense && !config_lag_ok(t0, last) && tries < 8000) begin
        t0 += 32;
        tries++;
      end
      check(tries < 8000, $sformatf("window %0d finds no start that keeps its releases in bounds",
                                    w));
      if (tries > 0) config_count("starts deferred for the descriptor queue");
      tag = timing.start_in(t0);
      if (eos_step >= 0) begin
        case ($urandom_range(3))
          0: eos_cycle = t0 + eos_step * period;
          1: eos_cycle = t0 + eos_step * period + period - 1;
          default: eos_cycle = t0 + eos_step * period + config_pick(0, period - 1);
        endcase
        timing.eos_in(eos_cycle);
        config_count("windows closed by eos");
      end

      // Traffic of the window
      shower.kind = config_now.heavy ? heavy_kinds[$urandom_range(4)] :
          quiet_kinds[$urandom_range(2)];
      shower.centre = int'($urandom_range(num_channels() - 1));
      shower.peak = config_pick(60, 250);
      shower.noise_permille = config_pick(0, 40);
      shower.malformed_permille = config_pick(0, 120);
      shower.burst_first = -1;
      shower.burst_last = -1;
      if (config_now.heavy && $urandom_range(3) == 0) begin
        shower.burst_first = config_pick(0, last);
        shower.burst_last = shower.burst_first + config_pick(0, 3);
        shower.burst_low = int'($urandom_range(num_channels() - 1));
        shower.burst_high = shower.burst_low + config_pick(0, 60);
      end
      if (config_dense) begin
        dense_first = config_pick(0, last / 3);
        dense_last = $urandom_range(1) ? last : dense_first + config_pick(0, last);
        config_count("dense part windows");
      end else if (config_now.heavy && $urandom_range(1)) begin
        dense_first = config_pick(0, last);
        dense_last = dense_first + config_pick(0, 3);
        config_count("heavy windows with dense steps");
      end
      for (int p = 0; p < num_ports; p++) begin
        config_skew[p] = $urandom_range(2) == 0 ? 0 : int'($urandom_range(3));
      end

      for (int s = 0; s <= last; s++) begin
        hit_t hits[$];
        bit dense = s >= dense_first && s <= dense_last;
        int t_end = t0 + (s + 1) * period;
        int step_release = t_end + release_delay;
        if (config_step_release.size() > 0 && config_step_release[$] > step_release)
          step_release = config_step_release[$];
        if (dense) begin
          for (int ch = 0; ch < num_channels(); ch++) begin
            cb_shower_gen::add_hit(hits, s, ch, config_pick(150, 250));
          end
        end else begin
          shower.step_hits(s, length, hits);
        end
        config_pool_limit(hits);
        config_queue(hits, tag, s, t0 + s * period, dense);
        config_step_seal.push_back(config_seal_of(config_step_end.size(), t0 + s * period));
        config_step_end.push_back(t_end);
        config_step_release.push_back(step_release);
      end
      if (config_now.heavy) begin
        int drained = config_step_release[$] + 16 * period + 500;
        if (drained > config_heavy_until) config_heavy_until = drained;
      end

      // A straggler after the seal of step 0. The port sends it in order, so the hits planned
      // after it wait for it.
      if ($urandom_range(4) == 0) begin
        int port = int'($urandom_range(num_ports - 1));
        int late = config_step_seal[first_gsn] + config_pick(0, period);
        if (late < config_port_free[port]) late = config_port_free[port];
        dig[port].push(late, hit_word(tag, port * ch_per_port + 1, 0, 90));
        config_port_free[port] = late + 1;
        config_count("stragglers");
      end

      win_t0.push_back(t0);
      win_period.push_back(period);
      win_last.push_back(last);
      config_win_latency.push_back(hit_latency);
      config_win_gsn.push_back(first_gsn);
      if ($urandom_range(2) == 0) gap = config_pick(1, 3 * period);
      next_window = t0 + (last + 1) * period + gap;

      // An eos while no window is open is ignored, also in the cycle in which the window ended
      if (gap > 0 && $urandom_range(4) == 0) begin
        timing.eos_in(t0 + (last + 1) * period + config_pick(0, gap - 1));
        config_count("eos between windows");
      end

      // Starts that must be refused, none of which takes a tag from the timing system: one in
      // the open window with the tag that the next window will take, and one in the gap with
      // the tag of this window, which lives at least HIT_LATENCY past its end
      if ($urandom_range(5) == 0) begin
        config_refused_start(t0 + config_pick(1, (last + 1) * period - 1), (tag + 1) % 32);
        config_count("starts refused in an open window");
      end
      if (gap > 1 && hit_latency > 0 && $urandom_range(3) == 0) begin
        int window_end = t0 + (last + 1) * period;
        int latest = window_end + hit_latency - 1;
        if (latest > next_window - 2) latest = next_window - 2;
        config_refused_start(config_pick(window_end, latest), tag);
        config_count("starts refused with a live tag");
      end
      if (next_window + hit_latency + period > stim_end)
        stim_end = next_window + hit_latency + period;
      $display("CONFIG window %0d: T0 %0d, GSN %0d to %0d, tag %0d, P %0d, RD %0d, shower %s%s",
               w, t0, first_gsn, first_gsn + last, tag, period, release_delay, shower.kind.name(),
               dense_first < 0 ? "" : $sformatf(", dense steps %0d to %0d", dense_first,
                                                 dense_last));
    endfunction

    // ========================================================================
    // BACKGROUND
    // ========================================================================
    // Holds stay short, so the record FIFO does not fill between short windows
    task config_sink();
      while (random_busy || vif.next_cycle < stim_end + config_delay_max) begin
        if (config_steady) begin
          sink.ready_percent = 100;
          sink.hold_until = 0;
          wait_cycles(50);
          continue;
        end
        if ($urandom_range(4) == 0) sink.hold_until = vif.next_cycle + config_pick(20, 400);
        sink.ready_percent = $urandom_range(2) == 0 ? 100 : config_pick(10, 95);
        wait_cycles(config_pick(100, 400));
      end
      sink.ready_percent = 100;
      sink.hold_until = 0;
    endtask

    // MASK_STATUS and STUCK_STATUS word of a stuck or hot channel, or any word
    function int config_status_word();
      int channels[$];
      foreach (shower.stuck[i]) channels.push_back(shower.stuck[i]);
      foreach (shower.hot[i]) channels.push_back(shower.hot[i]);
      if (channels.size() > 0 && $urandom_range(3) != 0)
        return channels[$urandom_range(channels.size() - 1)] / 32;
      return int'($urandom_range(7));
    endfunction

    // One host access. Writes that queue behind the seal updates wait for the end of the dense
    // part, where a stalled conditioner could hold more of them than the model decides.
    task config_host_access();
      bit [31:0] value;
      int word = config_status_word();
      int pick = int'($urandom_range(config_dense ? 7 : 12));
      if (pick == 8 && config_held(ConfigHeldClears) >= 2) pick = 6;
      if ((pick == 9 || pick == 10) && config_held(ConfigHeldSettings) >= 2) pick = 5;
      if (pick == 12 && config_loading) pick = 0;
      case (pick)
        0: apb.get(RegStatus, value);
        1, 2: apb.get(RegIrqStatus, value);
        3: apb.set(RegIrqStatus, $urandom_range('hFFF));
        4: apb.get(counter_addr("STEPS"), value);
        5: apb.get(RegMaskStatus + 16'(4 * word), value);
        6: apb.get(RegStuckStatus + 16'(4 * word), value);
        8: begin
          apb.set(RegStuckStatus + 16'(4 * word), $urandom_range(1) ? 32'hFFFF_FFFF : $urandom());
          config_hold(ConfigHeldClears);
        end
        9: begin
          int mask_on = $urandom_range(5) == 0 ? 0 : config_pick(4, 64);
          apb.set(RegMaskCfg, mask_on | config_pick(0, mask_on) << 8 |
                  ($urandom_range(5) == 0 ? 0 : config_pick(2, 64)) << 16);
          config_hold(ConfigHeldSettings);
        end
        10: begin
          apb.set(RegReleaseSteps, $urandom_range(9) == 0 ? 'hFFFF : config_pick(0, 200));
          config_hold(ConfigHeldSettings);
        end
        11: apb.set(RegStepBudget, $urandom_range(9) == 0 ? 'hFFFF : config_pick(40, 500));
        12: begin
          bit scrub = $urandom_range(1);
          config_ctrl_busy = 1;
          apb.set(RegCtrl, 32'(scrub) << CtrlScrubEn);
          config_scrub = scrub;
          config_ctrl_busy = 0;
        end
        default: apb.get(RegCounters + 16'(4 * $urandom_range(NumCounters - 1)), value);
      endcase
      if (pick >= 8) config_count("host writes under traffic");
    endtask

    // Single accesses, and now and then a run of back-to-back ones
    task config_reader();
      while (random_busy || vif.next_cycle < stim_end) begin
        int count = $urandom_range(7) == 0 ? config_pick(2, 6) : 1;
        wait_cycles(config_pick(100, 500));
        if (!reader_on) continue;
        repeat (count) config_host_access();
        random_reads += count;
      end
    endtask

    // ========================================================================
    // TABLE ROUNDS
    // ========================================================================
    // Between windows the host pauses the engine, rewrites a few rows and reads some of them
    // back. A channel moves only to an input of its own port, so the lane budget of the pool
    // still holds, and a fifth mapped channel on one input must be refused. Weights stay within
    // the magnitude of the loaded ones.
    function bit config_fan_in_full(int channel, int target);
      int others = 0;
      for (int other = 0; other < num_channels(); other++) begin
        if (other != channel && config_mapped[other] && chan_input[other] == target) others++;
      end
      return others >= 4;
    endfunction

    // Maps the channels of one port onto the input of one of them until the fan-in check
    // refuses, which it must do at the fifth
    task config_crowd_input();
      bit [31:0] words[4] = '{0, 0, 0, 0};
      int first = int'($urandom_range(num_ports - 1)) * ch_per_port;
      int target = chan_input[first + int'($urandom_range(ch_per_port - 1))];
      int order[$];
      bit err;
      for (int ch = first; ch < first + ch_per_port; ch++) begin
        if (!(config_mapped[ch] && chan_input[ch] == target)) order.push_back(ch);
      end
      order.shuffle();
      foreach (order[i]) begin
        bit refuse = config_fan_in_full(order[i], target);
        words[0] = channel_word(8, 6, target, 1, chan_enable[order[i]]);
        apb.table_write(TblChannel, order[i], words, 1, err);
        check(err == refuse, $sformatf("channel %0d mapped to input %0d: PSLVERR %0d", order[i],
                                       target, err));
        if (err) begin
          config_count("channel writes refused by the fan-in check");
          break;
        end
        chan_input[order[i]] = target;
        config_mapped[order[i]] = 1;
      end
      config_count("inputs crowded");
    endtask

    task config_table_round();
      bit [31:0] status;
      bit [31:0] words[4];
      bit [31:0] readback[4];
      bit [31:0] fields[4];
      int sizes[3] = '{num_cores * core_lanes, num_cores * core_lanes / 2, core_lanes};
      int refused_start = -1;
      int polls = 0;
      bit err;

      // Pause, keeping SCRUB_EN, once no reader write of CTRL can still clear PAUSE
      config_loading = 1;
      while (config_ctrl_busy) @(negedge vif.clk);
      apb.set(RegCtrl, 1 << CtrlPause | 32'(config_scrub) << CtrlScrubEn);
      do begin
        wait_cycles(64);
        apb.get(RegStatus, status);
        polls++;
      end while (!status[StatPaused] && polls < 1000 && !apb.aborted);
      check(status[StatPaused], "engine not paused for a table round");

      // A start with a free tag, refused only by PAUSE
      if (timing.ws_cycle.size() == 0 && $urandom_range(1)) begin
        refused_start = vif.next_cycle + config_pick(4, 40);
        config_refused_start(refused_start, timing.tag);
        config_count("starts refused while paused");
      end

      if ($urandom_range(3) == 0) config_crowd_input();
      repeat (config_pick(1, 6)) begin
        int table_sel;
        int index;
        int count = 1;
        bit refuse = 0;
        words = '{0, 0, 0, 0};
        fields = '{0, 0, 0, 0};
        case ($urandom_range(9))
          0, 1, 2: begin
            int channel = int'($urandom_range(num_channels() - 1));
            int first = channel / ch_per_port * ch_per_port;
            int target = chan_input[channel];
            bit mapped = $urandom_range(3) != 0;
            bit enable = $urandom_range(5) != 0;
            case ($urandom_range(3))
              0: target = first + int'($urandom_range(ch_per_port - 1));
              1: target = chan_input[first + int'($urandom_range(ch_per_port - 1))];
              default: ;
            endcase
            table_sel = TblChannel;
            index = channel;
            refuse = mapped && config_fan_in_full(channel, target);
            words[0] = channel_word(config_pick(0, 40), config_pick(0, 60), target, mapped,
                                    enable);
            fields[0] = 32'h03FF_FFFF;
            if (refuse) config_count("channel writes refused by the fan-in check");
          end
          3, 4, 5: begin
            int layer = int'($urandom_range(2));
            table_sel = TblNeuron;
            index = layer * 256 + int'($urandom_range(sizes[layer] - 1));
            words[0] = 32'(config_threshold()) | 32'(config_decay()) << 16;
            fields[0] = 32'h00FF_7FFF;
          end
          6, 7, 8: begin
            int core = int'($urandom_range(num_cores - 1));
            table_sel = TblWeight;
            index = core * 512 + int'($urandom_range(syn_rows(core) - 1));
            count = 4;
            for (int w = 0; w < 4; w++) begin
              for (int b = 0; b < 4; b++) words[w][8*b+:8] = 8'(config_pick(0, 128) - 64);
            end
            fields = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
          end
          default: begin
            int core = int'($urandom_range(num_cores - 1));
            int layer = int'($urandom_range(3));
            refuse = 1;
            case ($urandom_range(2))
              0: begin
                table_sel = TblChannel;
                index = num_channels() + int'($urandom_range(3));
              end
              1: begin
                table_sel = TblNeuron;
                index = layer * 256 + (layer < 3 ? sizes[layer] : 0);
              end
              default: begin
                table_sel = TblWeight;
                index = core * 512 + syn_rows(core);
              end
            endcase
            config_count("table writes refused by their index");
          end
        endcase
        apb.table_write(table_sel, index, words, count, err);
        check(err == refuse, $sformatf("write of table %0d row %0d while paused: PSLVERR %0d",
                                       table_sel, index, err));
        if (!err && table_sel == TblChannel) begin
          chan_input[index] = int'(words[0][23:16]);
          config_mapped[index] = words[0][24];
          chan_enable[index] = words[0][25];
        end
        if (refuse || $urandom_range(1)) continue;

        // Read back, with the bits outside the row's fields at 0
        apb.table_read(table_sel, index, readback, err);
        check(!err, $sformatf("read of table %0d row %0d refused while paused", table_sel, index));
        for (int w = 0; w < 4; w++) begin
          check(readback[w] == (words[w] & fields[w]), $sformatf(
                "table %0d row %0d word %0d read back 0x%08h, written 0x%08h", table_sel, index, w,
                readback[w], words[w]));
        end
        config_count("table rows read back");
      end

      if (refused_start >= 0) wait_until(refused_start + 2);
      apb.set(RegCtrl, 32'(config_scrub) << CtrlScrubEn);
      config_loading = 0;
      config_count("table rounds while paused");
    endtask

    // ========================================================================
    // DRAIN AFTER THE DENSE PART
    // ========================================================================
    // The drained read comes after the latest end that the model's own schedule, which knows no
    // stall, can give the last step: its release plus nine of the longest steps
    task config_drain();
      bit [31:0] status;
      bit [31:0] steps;
      int polls = 0;
      int longest = 18 + num_channels() + 3 * num_cores * core_lanes / 2;
      bit idle;
      while (!stimulus_idle()) @(negedge vif.clk);
      wait_until(config_step_release[$] + 9 * longest + 64);
      do begin
        apb.get(RegStatus, status);
        apb.get(counter_addr("STEPS"), steps);
        idle = !status[StatWindowOpen] && !status[StatSeqBusy] && status[13:8] == 0 &&
            int'(steps) == config_step_end.size();
        polls++;
        if (!idle) wait_cycles(256);
      end while (!idle && polls < 200 && !apb.aborted);
      check(idle, $sformatf("engine not drained after the dense part, STEPS %0d of %0d", steps,
                            config_step_end.size()));
      $display("CONFIG dense part drained, STEPS %0d read in cycle %0d", steps, vif.cycle_now);
      foreach (config_lane_events[lane]) config_lane_events[lane].delete();
      config_dense = 0;

      // Windows that share the dense entry run quiet traffic from here on
      config_now.heavy = 0;
      config_sets[config_sets.size()-1].heavy = 0;
    endtask

    // ========================================================================
    // IRQ PIN
    // ========================================================================
    task config_watch_irq();
      bit level = 0;
      bit unknown = 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) continue;
        if ($isunknown(vif.irq)) begin
          if (!unknown) tb_error($sformatf("irq unknown in cycle %0d", vif.next_cycle));
          unknown = 1;
          continue;
        end
        if (vif.irq == level) continue;
        level = vif.irq;
        config_irq_cycle.push_back(vif.next_cycle);
        config_irq_level.push_back(level);
      end
    endtask

    // Every rise of irq is followed by an IRQ_STATUS read, which the model compares, and half
    // of the time by a W1C of the bits read, so the pin keeps moving
    task config_irq_reader();
      bit [31:0] value;
      forever begin
        @(posedge vif.irq);
        @(negedge vif.clk);
        if (!reader_on || !random_busy) continue;
        apb.get(RegIrqStatus, value);
        config_count("IRQ_STATUS reads after a rise of irq");
        if ($urandom_range(1)) apb.set(RegIrqStatus, value & 'hFFF);
      end
    endtask

    function bit config_irq_at(int cycle);
      int low = 0;
      int high = config_irq_cycle.size() - 1;
      bit level = 0;
      while (low <= high) begin
        int middle = (low + high) / 2;
        if (config_irq_cycle[middle] <= cycle) begin
          level = config_irq_level[middle];
          low = middle + 1;
        end else begin
          high = middle - 1;
        end
      end
      return level;
    endfunction

    // The pin against IRQ_STATUS and IRQ_ENABLE. Every IRQ_STATUS read must agree with irq in its
    // first access cycle, irq may fall only in the cycle after a W1C or an IRQ_ENABLE write, and
    // a rise that no IRQ_ENABLE write explains must show an enabled bit in the next IRQ_STATUS
    // read, unless a W1C or an IRQ_ENABLE write comes in between.
    function void config_irq_check();
      int enable_cycle[$];
      int enable_value[$];
      int write_cycle[$];  // IRQ_STATUS W1C and IRQ_ENABLE writes
      int read_cycle[$];
      bit [31:0] read_value[$];
      int reads = 0;
      int rises = 0;
      int rises_read = 0;
      int falls = 0;
      string tokens[$];

      foreach (stim_lines[i]) begin
        int address;
        split(stim_lines[i], tokens);
        if (tokens[0] != "APB" || tokens[5] != "0") continue;
        address = tokens[3].atohex();
        if (tokens[2] == "W" && address == RegIrqEnable) begin
          enable_cycle.push_back(tokens[1].atoi());
          enable_value.push_back(tokens[4].atohex() & 'hFFF);
          write_cycle.push_back(tokens[1].atoi());
        end else if (tokens[2] == "W" && address == RegIrqStatus) begin
          if (tokens[4].atohex() & 'hFFF) write_cycle.push_back(tokens[1].atoi());
        end else if (tokens[2] == "R" && address == RegIrqStatus) begin
          read_cycle.push_back(tokens[1].atoi() - 1);
          read_value.push_back(tokens[4].atohex());
        end
      end

      // Reads, with IRQ_ENABLE as written before the read's first access cycle
      foreach (read_cycle[i]) begin
        int enable = 0;
        bit expected;
        foreach (enable_cycle[k]) if (enable_cycle[k] < read_cycle[i]) enable = enable_value[k];
        expected = (read_value[i] & enable) != 0;
        check(config_irq_at(read_cycle[i]) == expected, $sformatf(
              "irq %0d in cycle %0d, IRQ_STATUS 0x%03h with IRQ_ENABLE 0x%03h", !expected,
              read_cycle[i], read_value[i], enable));
        reads++;
      end

      // Edges
      foreach (config_irq_cycle[i]) begin
        int cycle = config_irq_cycle[i];
        bit written = 0;
        bit enabled = 0;
        foreach (write_cycle[k]) if (write_cycle[k] == cycle - 1) written = 1;
        foreach (enable_cycle[k]) if (enable_cycle[k] == cycle - 1) enabled = 1;
        if (!config_irq_level[i]) begin
          check(written, $sformatf("irq fell in cycle %0d without a W1C or IRQ_ENABLE write",
                                   cycle));
          falls++;
          continue;
        end
        rises++;
        if (enabled) continue;
        foreach (read_cycle[k]) begin
          int enable = 0;
          bit between = 0;
          if (read_cycle[k] < cycle) continue;
          foreach (write_cycle[j]) begin
            if (write_cycle[j] >= cycle && write_cycle[j] < read_cycle[k]) between = 1;
          end
          if (between) break;
          foreach (enable_cycle[j]) if (enable_cycle[j] < cycle) enable = enable_value[j];
          check((read_value[k] & enable) != 0, $sformatf(
                "irq rose in cycle %0d, IRQ_STATUS 0x%03h in cycle %0d, IRQ_ENABLE 0x%03h", cycle,
                read_value[k], read_cycle[k], enable));
          rises_read++;
          break;
        end
      end
      $display("CONFIG irq: %0d IRQ_STATUS reads against the pin, %0d rises (%0d %s), %0d falls",
               reads, rises, rises_read, "against the next read", falls);
      check(reads > 0 && rises > 0, "irq never checked");
    endfunction

    // Tables once while paused, then a first set that COMMIT must accept
    task config_bring_up();
      bit err;
      bit [31:0] words[4] = '{0, 0, 0, 0};
      int sizes[3];
      wait_init();
      load_channels();
      load_weights();
      sizes = '{num_cores * core_lanes, num_cores * core_lanes / 2, core_lanes};
      for (int layer = 0; layer < 3; layer++) begin
        for (int n = 0; n < sizes[layer]; n++) begin
          words[0] = 32'(config_threshold()) | 32'(config_decay()) << 16;
          apb.table_write(TblNeuron, layer * 256 + n, words, 1, err);
          check(!err, $sformatf("neuron %0d of layer %0d refused", n, layer));
        end
      end
      foreach (config_mapped[ch]) config_mapped[ch] = chan_enable[ch];
      random_noise();
      config_globals();

      // Automatic masking would soon mask every channel of a dense run
      if ($urandom_range(1)) apb.set(RegMaskCfg, 0);
      config_new_set(1, 1);
      check(config_pending, "the first COMMIT was refused");
      run_engine();
      next_window = vif.next_cycle + 32;
      reader_on = 1;
    endtask

    task test_config_random();
      int windows = ConfigDenseWindows + (ch_per_port == ChPerPortFull ? 24 : 32) +
          int'($urandom_range(8));
      random_busy = 1;
      config_dense = 1;
      config_steady = 1;
      fork
        config_sink();
        config_reader();
        config_watch_irq();
        config_irq_reader();
      join_none
      config_bring_up();
      for (int w = 0; w < windows && !apb.aborted; w++) begin
        if (w == ConfigDenseWindows) config_drain();
        if (w == ConfigDenseWindows + 1) begin
          wait_until(last_t0() + 8);
          config_steady = 0;
        end
        if (w >= ConfigDenseWindows && w > 0) begin
          wait_window_started();
          if ($urandom_range(5) == 0) config_globals();
          if ($urandom_range(4) != 0) config_new_set(0);
          if (w > ConfigDenseWindows + 1 && $urandom_range(7) == 0) config_table_round();
        end
        config_window(w);
      end
      random_busy = 0;
      release_delay = config_delay_max;
      drain();
      config_irq_check();
      foreach (config_tally[what]) $display("CONFIG %s: %0d", what, config_tally[what]);
      $display("CONFIG %0d windows on %0d entries, %0d APB polls", windows, config_sets.size(),
               random_reads);
    endtask
