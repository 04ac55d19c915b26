    // ========================================================================
    // COUNTER VISIBLE CYCLES
    // ========================================================================
    localparam int VisibleBudget = 20;
    localparam int VisibleTrigLatency = 5;  // due long before E + 3, so every trigger is late
    localparam int VisibleQuietAmp = 30;  // survives the threshold, fires no layer 1 neuron
    localparam int VisibleGap = 20;  // from a window's record push to the next start
    localparam int VisibleStalledWindows = 9;  // the ninth record meets a full FIFO

    typedef struct {
      string name;
      int shown;  // first cycle whose read shows the event
      int amount;  // increment, or the step's D for STEP_MAX
    } visible_event_t;

    typedef struct {
      int cycle;
      string name;
      int event_cycle;  // reference cycle of the event the read pins
    } visible_read_t;

    string visible_names[14] = '{
        "ACCEPTED",
        "REJ_PARITY",
        "REJ_RANGE",
        "REJ_TIMESTAMP",
        "REJ_DUPLICATE",
        "WIN_OPENED",
        "WIN_REFUSED",
        "STEP_OVERRUN",
        "STEP_MAX",
        "RECORDS",
        "RECORDS_DROPPED",
        "TRIGGERS",
        "TRIG_LATE",
        "PARITY_ERRORS"
    };
    visible_event_t visible_events[$];
    visible_read_t visible_reads[$];
    bit [31:0] visible_base[string];
    int visible_hit_cycle[$];
    int visible_hit_port[$];
    int visible_trigger[$];
    int visible_step_gsn[$];
    int visible_step_start[$];
    int visible_step_cycles[$];
    int visible_records;

    // ========================================================================
    // BOOKKEEPING
    // ========================================================================
    function void visible_event(string name, int shown, int amount = 1);
      visible_events.push_back('{name, shown, amount});
    endfunction

    function void visible_read(int cycle, string name, int event_cycle);
      visible_reads.push_back('{cycle, name, event_cycle});
    endfunction

    function longint unsigned visible_expect(string name, int cycle);
      longint unsigned value = visible_base[name];
      foreach (visible_events[i]) begin
        if (visible_events[i].name != name || visible_events[i].shown > cycle) continue;
        if (name == "STEP_MAX") begin
          if (visible_events[i].amount > value) value = visible_events[i].amount;
        end else begin
          value += visible_events[i].amount;
        end
      end
      return value;
    endfunction

    // Every hit counts ACCEPTED from t + 3, and a rejected one its check from t + 5
    function void visible_hit(int tag, int port, int channel, int ts, int cycle,
                              string rejection = "", bit bad_parity = 0);
      bit [31:0] word = hit_word(tag, channel, ts, VisibleQuietAmp);
      if (bad_parity) word[31] = ~word[31];
      dig[port].push(cycle, word);
      visible_hit_cycle.push_back(cycle);
      visible_hit_port.push_back(port);
      visible_event("ACCEPTED", cycle + 3);
      if (rejection != "") visible_event(rejection, cycle + 5);
    endfunction

    // One-step window on an idle sequencer with inputs that fire no neuron, so S = T_end +
    // RELEASE_DELAY and D = 18 + inputs. Returns E.
    function int visible_step(int t0, int gsn, int inputs, bit dropped = 0);
      int start = t0 + period + release_delay;
      int cycles = 18 + inputs;
      int end_cycle = start + cycles;
      visible_step_gsn.push_back(gsn);
      visible_step_start.push_back(start);
      visible_step_cycles.push_back(cycles);
      visible_event("STEP_MAX", end_cycle + 1, cycles);
      if (cycles > VisibleBudget) visible_event("STEP_OVERRUN", end_cycle + 1);
      visible_event(dropped ? "RECORDS_DROPPED" : "RECORDS", end_cycle + 5);
      visible_event("TRIGGERS", end_cycle + 5);
      visible_event("TRIG_LATE", end_cycle + 5);
      visible_trigger.push_back(end_cycle + 3);
      if (!dropped) visible_records++;
      return end_cycle;
    endfunction

    task visible_open(int start, output int t0, output int tag, output int gsn);
      next_window = start;
      irq_open(1, t0, tag, gsn);
      visible_event("WIN_OPENED", t0 + 2);
    endtask

    // ========================================================================
    // ROUND
    // ========================================================================
    // Reads in increasing cycle order, with the membrane flip of window D among them
    task visible_run(int flip_cycle, int flip_core, string what);
      bit flipped = flip_cycle < 0;
      visible_reads.sort() with (item.cycle);
      foreach (visible_reads[i]) begin
        visible_read_t read = visible_reads[i];
        bit [31:0] data;
        longint unsigned expected = visible_expect(read.name, read.cycle);
        if (!flipped && flip_cycle < read.cycle - 1) begin
          wait_until(flip_cycle);
          void'(flip_membrane_bit(flip_core, 0, 0));
          flipped = 1;
        end
        if (i > 0) begin
          check(read.cycle >= visible_reads[i-1].cycle + 3, $sformatf(
                "%s: reads of %s and %s placed in cycles %0d and %0d", what,
                visible_reads[i-1].name, read.name, visible_reads[i-1].cycle, read.cycle));
        end
        read_at(read.cycle, counter_addr(read.name), data);
        if (apb.aborted) return;
        check(data == expected, $sformatf(
              "%s: %s %0d with first access in %0d, event of cycle %0d, expected %0d", what,
              read.name, data, read.cycle, read.event_cycle, expected));
        $display("VISIBLE %s: %s read %0d in %0d, event of cycle %0d", what, read.name, data,
                 read.cycle, read.event_cycle);
      end
      check(flipped, $sformatf("%s: membrane flip of cycle %0d not made", what, flip_cycle));
      visible_reads.delete();
    endtask

    task visible_bases();
      foreach (visible_names[i]) begin
        bit [31:0] value;
        apb.get(counter_addr(visible_names[i]), value);
        visible_base[visible_names[i]] = value;
      end
      visible_events.delete();
    endtask

    // The round reads every counter once, lead cycles before the first cycle that must show
    // its event. Window A carries the ingest events and a refused start, B an overrun, C a new
    // STEP_MAX, D a parity error. Nine more windows then fill the record FIFO behind TREADY low.
    task visible_round(int round, int lead);
      bit full = ch_per_port == ChPerPortFull;
      int flip_core = full ? 7 : 0;
      int b_inputs = 3 + 2 * round;
      int c_inputs = b_inputs + 1;
      string what = $sformatf("round %0d, reads in the first cycle to show", round);
      int t0;
      int tag;
      int gsn;
      int end_cycle;
      int flip_cycle;
      int compare;
      int pushes[$];

      if (lead > 0) what = $sformatf("round %0d, reads in the cycle before", round);
      visible_bases();

      // A: ingest checks, open and refused start
      visible_open(vif.next_cycle + 40, t0, tag, gsn);
      visible_read(t0 + 2 - lead, "WIN_OPENED", t0);
      visible_hit(tag, 0, 0, 0, t0 + 10);
      visible_read(t0 + 13 - lead, "ACCEPTED", t0 + 10);
      visible_hit(tag, 0, 1, 0, t0 + 20, "REJ_PARITY", 1);
      visible_read(t0 + 25 - lead, "REJ_PARITY", t0 + 20);
      visible_hit(tag, 0, ch_per_port + 1, 0, t0 + 30, "REJ_RANGE");
      visible_read(t0 + 35 - lead, "REJ_RANGE", t0 + 30);
      visible_hit(tag, 0, 3, length + 2, t0 + 40, "REJ_TIMESTAMP");
      visible_read(t0 + 45 - lead, "REJ_TIMESTAMP", t0 + 40);
      visible_hit(tag, 0, 0, 0, t0 + 50, "REJ_DUPLICATE");
      visible_read(t0 + 55 - lead, "REJ_DUPLICATE", t0 + 50);
      void'(timing.start_in(t0 + 60));
      visible_event("WIN_REFUSED", t0 + 62);
      visible_read(t0 + 62 - lead, "WIN_REFUSED", t0 + 60);
      end_cycle = visible_step(t0, gsn, 1);

      // B: D above STEP_BUDGET
      visible_open(end_cycle + 3 + VisibleGap, t0, tag, gsn);
      for (int k = 0; k < b_inputs; k++) begin
        visible_hit(tag, 2 * k / ch_per_port, 2 * k, 0, t0 + 10 + k);
      end
      end_cycle = visible_step(t0, gsn, b_inputs);
      visible_read(end_cycle + 1 - lead, "STEP_OVERRUN", end_cycle - 1);
      visible_read(end_cycle + 5 - lead, "RECORDS", end_cycle + 3);

      // C: the largest D so far
      visible_open(end_cycle + 3 + VisibleGap, t0, tag, gsn);
      for (int k = 0; k < c_inputs; k++) begin
        visible_hit(tag, 2 * k / ch_per_port, 2 * k, 0, t0 + 10 + k);
      end
      end_cycle = visible_step(t0, gsn, c_inputs);
      visible_read(end_cycle + 1 - lead, "STEP_MAX", end_cycle - 1);
      visible_read(end_cycle + 5 - lead, "TRIGGERS", end_cycle + 3);

      // D: a membrane word with odd parity read by the layer 1 compare f = S + 6
      visible_open(end_cycle + 3 + VisibleGap, t0, tag, gsn);
      flip_cycle = t0 + 20;
      compare = t0 + period + release_delay + 6;
      end_cycle = visible_step(t0, gsn, 0);
      visible_event("PARITY_ERRORS", compare + 3);
      visible_read(compare + 3 - lead, "PARITY_ERRORS", compare);
      visible_read(end_cycle + 5 - lead, "TRIG_LATE", end_cycle + 3);
      visible_run(flip_cycle, flip_core, what);
      wait_records(visible_records);
      wait_until(end_cycle + 3 + VisibleGap);

      // Record FIFO full behind TREADY low
      sink.hold_until = 1 << 30;
      next_window = vif.next_cycle + 40;
      for (int w = 0; w < VisibleStalledWindows; w++) begin
        visible_open(next_window, t0, tag, gsn);
        pushes.push_back(visible_step(t0, gsn, 0, w == VisibleStalledWindows - 1) + 3);
      end
      visible_read(pushes[$] + 2 - lead, "RECORDS_DROPPED", pushes[$]);
      visible_run(-1, 0, what);
      wait_until(pushes[$] + 10);
      sink.hold_until = 0;
      wait_records(visible_records);
    endtask

    // Hits, steps and triggers where the round placed them, so every read pins its event
    function void visible_reference_checks();
      foreach (visible_hit_cycle[i]) begin
        string line = $sformatf("HIT %0d %0d ", visible_hit_cycle[i], visible_hit_port[i]);
        bit found = 0;
        foreach (stim_lines[j]) begin
          if (stim_lines[j].len() > line.len() && stim_lines[j].substr(0, line.len() - 1) == line)
            found = 1;
        end
        check(found, $sformatf("hit on port %0d not accepted in cycle %0d", visible_hit_port[i],
                               visible_hit_cycle[i]));
      end
      foreach (visible_step_gsn[i]) begin
        int k = step_index(visible_step_gsn[i]);
        string what = $sformatf("step %0d", visible_step_gsn[i]);
        model_agrees(visible_step_gsn[i], visible_step_start[i], visible_step_cycles[i], what);
        check(k >= 0, $sformatf("%s: the sequencer reported no such step", what));
        if (k < 0) continue;
        check(hooks.step_start[k] == visible_step_start[i] &&
              hooks.step_cycles[k] == visible_step_cycles[i], $sformatf(
              "%s: taken as S %0d D %0d, the sequencer reports S %0d D %0d", what,
              visible_step_start[i], visible_step_cycles[i], hooks.step_start[k],
              hooks.step_cycles[k]));
      end
      foreach (visible_trigger[i]) begin
        check(trigger_in(visible_trigger[i]), $sformatf("no trigger in cycle %0d",
                                                        visible_trigger[i]));
      end
    endfunction

    // Two rounds on one-step windows, the reads of the first one cycle before the first cycle
    // that must show each event and those of the second in it
    task test_counter_visible_cycles();
      bring_up(1);
      pattern = PatQuiet;
      apb.set(RegL1Cfg, layer_cfg('h80));
      set_trig_latency(VisibleTrigLatency);
      commit();
      apb.set(RegStepBudget, VisibleBudget);
      visible_round(0, 1);
      if (apb.aborted) return;
      visible_round(1, 0);
      visible_reference_checks();
      expect_nonzero = '{"REJ_PARITY", "REJ_RANGE", "REJ_TIMESTAMP", "REJ_DUPLICATE",
                         "WIN_REFUSED", "STEP_OVERRUN", "RECORDS_DROPPED", "TRIG_LATE",
                         "PARITY_ERRORS"};
    endtask
