    // ========================================================================
    // WEIGHT ERRORS IN THE ROWS OF EVERY LAYER
    // ========================================================================
    localparam int LayersSteps = 2;
    localparam int LayersAmp = 100;
    localparam int LayersWeight = 127;
    localparam int LayersCountRead = 10;  // after E of the last step, past E + 5
    localparam int LayersQuiet = 20;
    localparam int LayersInputsFull[3] = '{37, 101, 165};
    localparam int LayersInputsSmall[3] = '{5, 10, 13};

    typedef enum int {
      LayersW1,
      LayersW2,
      LayersW3,
      LayersRec
    } layers_kind_e;

    typedef struct {
      int core;
      int row;
      int half;
      int flips;
    } layers_spot_t;

    // Prediction of the window in progress
    int layers_n_in;
    int layers_n_s1[LayersSteps];
    int layers_n_s2[LayersSteps];
    int layers_l1[LayersSteps][NumCoresFull];
    int layers_l2[LayersSteps][NumCoresFull];
    int layers_ro[LayersSteps];
    int layers_sec_sets[$];  // set cycle of every half row read with one flipped bit
    int layers_ded_sets[$];

    // ========================================================================
    // CHAINS
    // ========================================================================
    // Chain k drives L1 neuron k from its own input. Its W2 row fires a set of L2 neurons:
    // one lane in each half of every layer 2 core for chain 0, two other lanes per core for
    // chain 1 and one lane of core 0 for chain 2. The W3 rows of the chain 1 sources drive one
    // class lane per half, and the Wrec row of the chain 2 source drives the chain 0 lanes, so
    // they fire in step 1 from the carry alone. Every other W3 and Wrec row of these sources
    // is zero.
    function int layers_input(int chain);
      return (ch_per_port == ChPerPortFull) ? LayersInputsFull[chain] : LayersInputsSmall[chain];
    endfunction

    function int layers_w2_row(int neuron);
      return num_channels() + neuron;
    endfunction

    function int layers_w3_row(int source);
      return num_channels() + source;
    endfunction

    function int layers_rec_row(int source);
      return num_channels() + num_cores * core_lanes + source;
    endfunction

    function void layers_chain_lanes(int chain, int core, ref int lanes[$]);
      bit full = core_lanes >= 16;
      lanes.delete();
      if (core >= num_cores / 2) return;
      if (chain == 0) begin
        for (int h = 0; h < 2; h++) begin
          if (halves_lane(core, h) >= 0) lanes.push_back(halves_lane(core, h));
        end
      end else if (chain == 1) begin
        if (full) begin
          lanes.push_back(4 + core);
          lanes.push_back(12 + core);
        end else if (core == 0) begin
          lanes.push_back(1);
          lanes.push_back(2);
        end
      end else if (core == 0) begin
        lanes.push_back(full ? 5 : 3);
      end
    endfunction

    function void layers_sources(int chain, ref int sources[$]);
      sources.delete();
      for (int c = 0; c < num_cores / 2; c++) begin
        int lanes[$];
        layers_chain_lanes(chain, c, lanes);
        foreach (lanes[i]) sources.push_back(c * core_lanes + lanes[i]);
      end
      sources.sort();
    endfunction

    function int layers_rec_source();
      int sources[$];
      layers_sources(2, sources);
      return sources[0];
    endfunction

    function int layers_class_lane(int position, int half);
      int lane = 8 * half + position;
      if (position >= 8 || lane >= core_lanes) return -1;
      return lane;
    endfunction

    function int layers_kind_chain(int kind);
      if (kind == LayersW3) return 1;
      if (kind == LayersRec) return 2;
      return 0;
    endfunction

    function string layers_kind_name(int kind);
      case (kind)
        LayersW1: return "W1";
        LayersW2: return "W2";
        LayersW3: return "W3";
        default: return "Wrec";
      endcase
    endfunction

    task layers_write_row(int core, int row, int lanes[$]);
      bit err;
      bit [31:0] words[4] = '{0, 0, 0, 0};
      foreach (lanes[i]) words[lanes[i]/4][8*(lanes[i]%4)+:8] = 8'(LayersWeight);
      apb.table_write(TblWeight, core * 512 + row, words, 4, err);
      check(!err, $sformatf("weight row %0d of core %0d refused", row, core));
    endtask

    // Decay 0 in every layer, so only the carry links the two steps of a window
    task layers_bring_up();
      int ro = num_cores / 2;
      int rec_source;
      int class_sources[$];
      wait_init();
      if (apb.aborted) return;
      load_channels();
      load_weights();
      if (load_path != "") apply_load_file(load_path);
      rec_source = layers_rec_source();
      layers_sources(1, class_sources);
      for (int k = 0; k < 3; k++) begin
        int sources[$];
        for (int c = 0; c < num_cores; c++) begin
          int lanes[$];
          if (c == 0) lanes.push_back(k);
          layers_write_row(c, layers_input(k), lanes);
        end
        for (int c = 0; c < num_cores / 2; c++) begin
          int lanes[$];
          layers_chain_lanes(k, c, lanes);
          layers_write_row(c, layers_w2_row(k), lanes);
        end
        layers_sources(k, sources);
        foreach (sources[p]) begin
          int classes[$];
          if (k == 1) begin
            for (int h = 0; h < 2; h++) begin
              if (layers_class_lane(p, h) >= 0) classes.push_back(layers_class_lane(p, h));
            end
          end
          layers_write_row(ro, layers_w3_row(sources[p]), classes);
          for (int c = 0; c < num_cores / 2; c++) begin
            int lanes[$];
            if (sources[p] == rec_source) layers_chain_lanes(0, c, lanes);
            layers_write_row(c, layers_rec_row(sources[p]), lanes);
          end
        end
      end
      apb.set(RegL1Cfg, layer_cfg(0));
      apb.set(RegL2Cfg, layer_cfg(0) | 1 << CfgRecurEn);
      apb.set(RegRoCfg, layer_cfg(0) | 1 << CfgSpikeMode);
      set_front_end(LayersSteps, period, hit_latency, release_delay);
      commit();
      run_engine();
      next_window = vif.next_cycle + 32;
    endtask

    // ========================================================================
    // FLIPPED HALF ROWS
    // ========================================================================
    function layers_spot_t layers_spot(int core, int row, int half, int flips);
      layers_spot_t spot;
      spot.core = core;
      spot.row = row;
      spot.half = half;
      spot.flips = flips;
      return spot;
    endfunction

    // Applied before the window and again after it, which restores the rows
    task layers_flip(layers_spot_t spots[$]);
      foreach (spots[i]) begin
        int bits[$];
        halves_bits(spots[i].core + spots[i].row, spots[i].half, spots[i].flips, bits);
        foreach (bits[j]) void'(scrub_flip(spots[i].core, spots[i].row, bits[j]));
      end
    endtask

    function string layers_spots_name(layers_spot_t spots[$]);
      string text = "";
      foreach (spots[i]) begin
        string bits = "one bit";
        if (spots[i].flips == 2) bits = "two bits";
        text = {text, (i == 0) ? "" : ", ", $sformatf("%s in half %0d of row %0d of core %0d",
                                                      bits, spots[i].half, spots[i].row,
                                                      spots[i].core)};
      end
      return text;
    endfunction

    // Units are the layer 2 cores for W2 and Wrec and the W3 rows of the chain 1 sources in
    // event order for W3
    function void layers_plan_spots(int kind, halves_case_t plan, ref layers_spot_t spots[$]);
      int class_sources[$];
      int units = num_cores / 2;
      spots.delete();
      layers_sources(1, class_sources);
      if (kind == LayersW3) units = class_sources.size();
      for (int u = 0; u < units; u++) begin
        for (int h = 0; h < 2; h++) begin
          int flips = plan.twos[h][u] ? 2 : (plan.ones[h][u] ? 1 : 0);
          if (flips == 0) continue;
          case (kind)
            LayersW2: spots.push_back(layers_spot(u, layers_w2_row(0), h, flips));
            LayersW3:
            spots.push_back(layers_spot(num_cores / 2, layers_w3_row(class_sources[u]), h, flips));
            default: spots.push_back(layers_spot(u, layers_rec_row(layers_rec_source()), h, flips));
          endcase
        end
      end
    endfunction

    function void layers_plans(int kind, ref halves_case_t plans[$]);
      plans.delete();
      if (ch_per_port != ChPerPortFull) begin
        if (kind == LayersW3) begin
          plans.push_back(halves_plan('h3, 'h3, 'h0, 'h0));
          plans.push_back(halves_plan('h0, 'h0, 'h3, 'h3));
          plans.push_back(halves_plan('h1, 'h2, 'h2, 'h1));
          plans.push_back(halves_plan('h2, 'h3, 'h1, 'h0));
        end else begin
          plans.push_back(halves_plan('h1, 'h1, 'h0, 'h0));
          plans.push_back(halves_plan('h0, 'h0, 'h1, 'h1));
          plans.push_back(halves_plan('h1, 'h0, 'h0, 'h1));
          plans.push_back(halves_plan('h0, 'h1, 'h1, 'h0));
        end
      end else if (kind == LayersW2) begin
        plans.push_back(halves_plan('hB, 'hB, 'h0, 'h0));
        plans.push_back(halves_plan('h0, 'h0, 'hD, 'hD));
        plans.push_back(halves_plan('h5, 'hA, 'hA, 'h5));
        plans.push_back(halves_plan('h3, 'h6, 'h8, 'h1));
      end else if (kind == LayersW3) begin
        plans.push_back(halves_plan('h5A, 'h5A, 'h00, 'h00));
        plans.push_back(halves_plan('h00, 'h00, 'hA5, 'hA5));
        plans.push_back(halves_plan('h0F, 'hF0, 'hF0, 'h0F));
        plans.push_back(halves_plan('h13, 'h62, 'h80, 'h01));
      end else begin
        plans.push_back(halves_plan('hE, 'hE, 'h0, 'h0));
        plans.push_back(halves_plan('h0, 'h0, 'hB, 'hB));
        plans.push_back(halves_plan('hA, 'h5, 'h5, 'hA));
        plans.push_back(halves_plan('hC, 'h6, 'h1, 'h8));
      end
    endfunction

    // Two input events on damaged W1 rows, a layer 1 spike on a damaged W2 row, a damaged W3
    // row of a chain 1 source, and the chain 2 readout event that reads its damaged W3 row in
    // core 4 and its damaged Wrec row in core 0 in one cycle
    function void layers_multi_spots(ref layers_spot_t spots[$]);
      int ro = num_cores / 2;
      int class_sources[$];
      int rec_source = layers_rec_source();
      int in0 = layers_input(0);
      int in1 = layers_input(1);
      layers_sources(1, class_sources);
      spots.delete();
      spots.push_back(layers_spot(1, in0, 0, 1));
      spots.push_back(layers_spot(1, in0, 1, 2));
      spots.push_back(layers_spot(0, in1, 1, 1));
      spots.push_back(layers_spot(1, in1, 0, 1));
      spots.push_back(layers_spot(0, layers_w2_row(0), 0, 1));
      spots.push_back(layers_spot(0, layers_w2_row(0), 1, 1));
      spots.push_back(layers_spot(ro, layers_w3_row(class_sources[0]), 0, 1));
      spots.push_back(layers_spot(ro, layers_w3_row(class_sources[0]), 1, 2));
      spots.push_back(layers_spot(0, layers_rec_row(rec_source), 1, 1));
      spots.push_back(layers_spot(ro, layers_w3_row(rec_source), 0, 2));
      if (ch_per_port != ChPerPortFull) return;
      spots.push_back(layers_spot(5, in0, 0, 1));
      spots.push_back(layers_spot(5, in0, 1, 1));
      spots.push_back(layers_spot(7, in0, 1, 2));
      spots.push_back(layers_spot(6, in1, 0, 2));
      spots.push_back(layers_spot(2, layers_w2_row(0), 1, 2));
      spots.push_back(layers_spot(3, layers_w2_row(0), 0, 1));
    endfunction

    // Both halves of one row, and at full size a third half row in another core, all read by
    // one event. The W1 row is damaged in core 1, away from the lane the chain drives.
    function void layers_visible_spots(int kind, int flips, ref layers_spot_t spots[$]);
      int class_sources[$];
      bit full = ch_per_port == ChPerPortFull;
      int core = 0;
      int row;
      layers_sources(1, class_sources);
      spots.delete();
      case (kind)
        LayersW1: begin
          core = 1;
          row  = layers_input(0);
        end
        LayersW2: row = layers_w2_row(0);
        LayersW3: begin
          core = num_cores / 2;
          row  = layers_w3_row(class_sources[0]);
        end
        default: row = layers_rec_row(layers_rec_source());
      endcase
      for (int h = 0; h < 2; h++) spots.push_back(layers_spot(core, row, h, flips));
      if (full && kind == LayersW2) spots.push_back(layers_spot(3, row, 1, flips));
      if (full && kind == LayersRec) spots.push_back(layers_spot(2, row, 0, flips));
    endfunction

    // ========================================================================
    // PREDICTION
    // ========================================================================
    function bit layers_double(layers_spot_t spots[$], int core, int row, int lane);
      foreach (spots[i]) begin
        if (spots[i].core == core && spots[i].row == row && spots[i].half == lane / 8 &&
            spots[i].flips == 2)
          return 1;
      end
      return 0;
    endfunction

    // Every flipped half row of the cores that read the row in bus cycle t sets its bit in t + 5
    function void layers_read(layers_spot_t spots[$], int first, int last, int row, int cycle);
      foreach (spots[i]) begin
        if (spots[i].row != row || spots[i].core < first || spots[i].core > last) continue;
        if (spots[i].flips == 1) layers_sec_sets.push_back(cycle + 5);
        else layers_ded_sets.push_back(cycle + 5);
      end
    endfunction

    // Class lanes fired by the W3 row of an L2 source
    function int layers_classes(layers_spot_t spots[$], int source);
      int class_sources[$];
      int fired = 0;
      layers_sources(1, class_sources);
      foreach (class_sources[p]) begin
        if (class_sources[p] != source) continue;
        for (int h = 0; h < 2; h++) begin
          int lane = layers_class_lane(p, h);
          if (lane >= 0 && !layers_double(spots, num_cores / 2, layers_w3_row(source), lane))
            fired |= 1 << lane;
        end
      end
      return fired;
    endfunction

    // Step 0 has one event on the input of each chain, in ascending input order, and step 1
    // none. Events follow the bus slots of the step table.
    function void layers_predict(int chains[$], layers_spot_t spots[$], int start[LayersSteps]);
      int l2_cores = num_cores / 2;
      int ro = num_cores / 2;
      int rec_source = layers_rec_source();
      int l1_spikes[$];
      int l2_spikes[$];
      int carry_spikes[$];

      layers_sec_sets.delete();
      layers_ded_sets.delete();
      for (int s = 0; s < LayersSteps; s++) begin
        layers_n_s1[s] = 0;
        layers_n_s2[s] = 0;
        layers_ro[s] = 0;
        for (int c = 0; c < NumCoresFull; c++) begin
          layers_l1[s][c] = 0;
          layers_l2[s][c] = 0;
        end
      end

      // Layer 1, lane k of core 0 for chain k
      layers_n_in = chains.size();
      foreach (chains[i]) begin
        int row = layers_input(chains[i]);
        layers_read(spots, 0, num_cores - 1, row, start[0] + 3 + i);
        if (!layers_double(spots, 0, row, chains[i])) l1_spikes.push_back(chains[i]);
      end
      l1_spikes.sort();
      layers_n_s1[0] = l1_spikes.size();
      foreach (l1_spikes[i]) layers_l1[0][0] |= 1 << l1_spikes[i];

      // Layer 2
      foreach (l1_spikes[i]) begin
        int row = layers_w2_row(l1_spikes[i]);
        layers_read(spots, 0, l2_cores - 1, row, start[0] + layers_n_in + 8 + i);
        for (int c = 0; c < l2_cores; c++) begin
          int lanes[$];
          layers_chain_lanes(l1_spikes[i], c, lanes);
          foreach (lanes[j]) begin
            if (!layers_double(spots, c, row, lanes[j]))
              l2_spikes.push_back(c * core_lanes + lanes[j]);
          end
        end
      end
      l2_spikes.sort();
      layers_n_s2[0] = l2_spikes.size();

      // Readout and carry of step 0
      foreach (l2_spikes[p]) begin
        int source = l2_spikes[p];
        int cycle = start[0] + layers_n_in + layers_n_s1[0] + 13 + p;
        layers_l2[0][source/core_lanes] |= 1 << (source % core_lanes);
        layers_read(spots, ro, ro, layers_w3_row(source), cycle);
        layers_read(spots, 0, l2_cores - 1, layers_rec_row(source), cycle);
        layers_ro[0] |= layers_classes(spots, source);
        if (source != rec_source) continue;
        for (int c = 0; c < l2_cores; c++) begin
          int lanes[$];
          layers_chain_lanes(0, c, lanes);
          foreach (lanes[j]) begin
            if (!layers_double(spots, c, layers_rec_row(source), lanes[j]))
              carry_spikes.push_back(c * core_lanes + lanes[j]);
          end
        end
      end
      carry_spikes.sort();

      // Step 1 is the last, so its readout events load no carry
      layers_n_s2[1] = carry_spikes.size();
      foreach (carry_spikes[p]) begin
        int source = carry_spikes[p];
        layers_l2[1][source/core_lanes] |= 1 << (source % core_lanes);
        layers_read(spots, ro, ro, layers_w3_row(source), start[1] + 13 + p);
        layers_ro[1] |= layers_classes(spots, source);
      end
    endfunction

    function int layers_cycles(int step);
      return 18 + ((step == 0) ? layers_n_in : 0) + layers_n_s1[step] + layers_n_s2[step];
    endfunction

    function int layers_first(int sets[$]);
      int first = -1;
      foreach (sets[i]) if (first < 0 || sets[i] < first) first = sets[i];
      return first;
    endfunction

    function int layers_last(int sets[$]);
      int last = -1;
      foreach (sets[i]) if (sets[i] > last) last = sets[i];
      return last;
    endfunction

    // ========================================================================
    // CHECKS
    // ========================================================================
    function int layers_fire_row(int layer, int core, int k);
      if (k < 0 || k >= hooks.fire_rows[layer][core].size()) return -1;
      return hooks.fire_rows[layer][core][k].atohex();
    endfunction

    function void layers_step_checks(int gsn, int start[LayersSteps], string what);
      for (int s = 0; s < LayersSteps; s++) begin
        int k = step_index(gsn + s);
        int n_in = (s == 0) ? layers_n_in : 0;
        int cycles = layers_cycles(s);
        check(k >= 0 && hooks.step_start[k] == start[s] && hooks.step_cycles[k] == cycles &&
              hooks.step_counts[k][0] == n_in && hooks.step_counts[k][1] == layers_n_s1[s] &&
              hooks.step_counts[k][2] == layers_n_s2[s], $sformatf(
              "%s: step %0d not run at S %0d with D %0d and events %0d, %0d, %0d", what, gsn + s,
              start[s], cycles, n_in, layers_n_s1[s], layers_n_s2[s]));
        model_agrees(gsn + s, start[s], cycles, what);
        if (k < 0) continue;
        for (int c = 0; c < num_cores; c++) begin
          int seen = layers_fire_row(0, c, k);
          check(seen == layers_l1[s][c], $sformatf(
                "%s: layer 1 spikes of core %0d in step %0d 0x%0h, expected 0x%0h", what, c,
                gsn + s, seen, layers_l1[s][c]));
        end
        for (int c = 0; c < num_cores / 2; c++) begin
          int seen = layers_fire_row(1, c, k);
          check(seen == layers_l2[s][c], $sformatf(
                "%s: layer 2 spikes of core %0d in step %0d 0x%0h, expected 0x%0h", what, c,
                gsn + s, seen, layers_l2[s][c]));
        end
        begin
          int seen = layers_fire_row(2, num_cores / 2, k);
          check(seen == layers_ro[s], $sformatf(
                "%s: class spikes in step %0d 0x%0h, expected 0x%0h", what, gsn + s, seen,
                layers_ro[s]));
        end
      end
    endfunction

    // IRQ_STATUS three cycles before the first set cycle, in it and, when the other bit sets
    // later, in that set cycle, then a W1C after the last set cycle. Returns the cycles that
    // bound irq high.
    task layers_irq_reads(string what, output int rise, output int clear);
      int sec_first = layers_first(layers_sec_sets);
      int ded_first = layers_first(layers_ded_sets);
      int sec_last = layers_last(layers_sec_sets);
      int ded_last = layers_last(layers_ded_sets);
      int last_set = (sec_last > ded_last) ? sec_last : ded_last;
      int next;
      bit [31:0] data;
      rise = (sec_first < 0 || (ded_first >= 0 && ded_first < sec_first)) ? ded_first : sec_first;
      read_at(rise - 3, RegIrqStatus, data);
      check(!data[IrqSec] && !data[IrqDed], $sformatf(
            "%s: IRQ_STATUS 0x%03h three cycles before the set cycle %0d, expected both clear",
            what, data[11:0], rise));
      read_at(rise, RegIrqStatus, data);
      check(data[IrqSec] == (sec_first == rise) && data[IrqDed] == (ded_first == rise), $sformatf(
            "%s: IRQ_STATUS SEC %0d DED %0d in the set cycle %0d, expected %0d and %0d", what,
            data[IrqSec], data[IrqDed], rise, sec_first == rise, ded_first == rise));
      next = rise;
      if (sec_first >= 0 && ded_first >= 0 && sec_first != ded_first) begin
        next = (sec_first > ded_first) ? sec_first : ded_first;
        if (next < rise + 3) next = rise + 3;
        read_at(next, RegIrqStatus, data);
        check(data[IrqSec] && data[IrqDed], $sformatf(
              "%s: IRQ_STATUS SEC %0d DED %0d in cycle %0d, expected both", what, data[IrqSec],
              data[IrqDed], next));
      end
      clear = rise + IrqClearDelay;
      if (clear < next + 3) clear = next + 3;
      if (clear < last_set) clear = last_set;
      write_at(clear, RegIrqStatus, 1 << IrqSec | 1 << IrqDed);
      read_at(clear + 2, RegIrqStatus, data);
      check(!data[IrqSec] && !data[IrqDed], $sformatf(
            "%s: IRQ_STATUS 0x%03h after the W1C in cycle %0d", what, data[11:0], clear));
    endtask

    // One read of SEC_CORRECTED (kind 0) or DED (kind 1) with its first access lead cycles
    // before the first set cycle of that counter's events
    task layers_count_read(int kind, int lead, int base, string what);
      string name = (kind == 0) ? "SEC_CORRECTED" : "DED";
      int sets[$];
      int cycle;
      int shown = 0;
      bit [31:0] data;
      if (kind == 0) sets = layers_sec_sets;
      else sets = layers_ded_sets;
      cycle = layers_first(sets) - lead;
      foreach (sets[i]) if (sets[i] <= cycle) shown++;
      read_at(cycle, counter_addr(name), data);
      check(data == base + shown, $sformatf(
            "%s: %s %0d with first access in %0d, set cycle %0d, expected %0d", what, name, data,
            cycle, layers_first(sets), base + shown));
      $display("LAYERS %s: %s read %0d with first access in %0d, set cycle %0d", what, name,
               data, cycle, layers_first(sets));
    endtask

    // One window of two steps. With count_kind below 0 the interrupt status and pin are
    // checked, otherwise one counter is read lead cycles before its set cycle.
    task layers_window(int chains[$], layers_spot_t spots[$], string what, int count_kind,
                       int lead, ref bit poisoned[$], ref int totals[2]);
      bit [15:0] count_addr[2];
      string count_name[2] = '{"SEC_CORRECTED", "DED"};
      int added[2];
      int start[LayersSteps];
      int from;
      int rise;
      int clear;
      int t0;
      int tag;
      int gsn;
      int end_cycle;
      string outcome = "clean";
      bit [31:0] data;

      foreach (count_addr[k]) count_addr[k] = counter_addr(count_name[k]);
      foreach (count_addr[k]) begin
        apb.get(count_addr[k], data);
        check(data == totals[k], $sformatf("%s: %s %0d before the window, expected %0d", what,
                                           count_name[k], data, totals[k]));
        totals[k] = data;
      end
      layers_flip(spots);

      apb.set(RegIrqEnable, 0);
      apb.set(RegIrqStatus, 32'hFFF);
      apb.set(RegIrqEnable, 1 << IrqSec | 1 << IrqDed);
      from = vif.cycle_now + 1;
      irq_open(LayersSteps, t0, tag, gsn);
      foreach (chains[i]) irq_hit(tag, layers_input(chains[i]), 0, LayersAmp, t0 + 10 + i);
      for (int s = 0; s < LayersSteps; s++) start[s] = idle_start(t0, s);
      layers_predict(chains, spots, start);
      added = '{layers_sec_sets.size(), layers_ded_sets.size()};

      if (count_kind < 0) layers_irq_reads(what, rise, clear);
      else layers_count_read(count_kind, lead, totals[count_kind], what);

      // Counter steps once the window has ended
      end_cycle = start[LayersSteps-1] + layers_cycles(LayersSteps - 1);
      foreach (count_addr[k]) begin
        read_at(end_cycle + LayersCountRead + 3 * k, count_addr[k], data);
        check(data == totals[k] + added[k], $sformatf("%s: %s moved by %0d, expected %0d", what,
                                                      count_name[k], int'(data) - totals[k],
                                                      added[k]));
        totals[k] = data;
      end
      layers_step_checks(gsn, start, what);

      if (count_kind < 0) begin
        wait_until(clear + LayersQuiet + 1);
        expect_irq(from, rise - 1, 0, what);
        expect_irq(rise, clear, 1, what);
        expect_irq(clear + 1, clear + LayersQuiet, 0, what);
      end
      layers_flip(spots);
      poisoned.push_back(added[1] > 0);
      if (added[1] > 0) outcome = "poisoned";
      $display("LAYERS %s: SEC_CORRECTED +%0d, DED +%0d, steps of %0d and %0d cycles, %s", what,
               added[0], added[1], layers_cycles(0), layers_cycles(1), outcome);
    endtask

    // ========================================================================
    // TEST
    // ========================================================================
    task test_weight_halves_all_layers();
      int kinds[3] = '{LayersW2, LayersW3, LayersRec};
      int totals[2] = '{0, 0};
      bit poisoned[$];
      layers_spot_t spots[$];
      int chains[$];
      string what;
      string error_name;
      string read_name;
      fork
        watch_irq();
      join_none
      layers_bring_up();

      // Each kind of row alone, flipped half rows spread over cores or W3 rows
      foreach (kinds[i]) begin
        halves_case_t plans[$];
        layers_plans(kinds[i], plans);
        chains = '{layers_kind_chain(kinds[i])};
        foreach (plans[j]) begin
          if (apb.aborted) return;
          layers_plan_spots(kinds[i], plans[j], spots);
          what = $sformatf("%s case %0d, %s", layers_kind_name(kinds[i]), j,
                           layers_spots_name(spots));
          layers_window(chains, spots, what, -1, 0, poisoned, totals);
        end
      end

      // Several erroring events in one step
      if (apb.aborted) return;
      chains = '{0, 1, 2};
      layers_multi_spots(spots);
      what = $sformatf("three chains, %s", layers_spots_name(spots));
      layers_window(chains, spots, what, -1, 0, poisoned, totals);

      // Counter reads one cycle before the set cycle and in it
      for (int kind = LayersW1; kind <= LayersRec; kind++) begin
        for (int count_kind = 0; count_kind < 2; count_kind++) begin
          for (int lead = 1; lead >= 0; lead--) begin
            if (apb.aborted) return;
            chains = '{layers_kind_chain(kind)};
            layers_visible_spots(kind, count_kind + 1, spots);
            error_name = "SEC";
            read_name = "in the set cycle";
            if (count_kind == 1) error_name = "DED";
            if (lead == 1) read_name = "one cycle before the set cycle";
            what = $sformatf("%s %s, read %s", layers_kind_name(kind), error_name, read_name);
            layers_window(chains, spots, what, count_kind, lead, poisoned, totals);
          end
        end
      end

      wait_records(poisoned.size());
      parity_records(poisoned);
      expect_nonzero = '{"SEC_CORRECTED", "DED"};
    endtask
