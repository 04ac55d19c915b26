// Transaction-level model of one hit port, written from the interface rules.
package hit_port_model_pkg;

  localparam int HistSteps = 64;

  typedef struct {
    int input_idx;
    int value;
    int hits;
  } sample_rec_t;

  class seal_rec;
    int          gsn;
    int          masked;
    sample_rec_t samples[$];
  endclass

  // Work handed from ingest to the conditioner, a passing hit or a seal
  typedef struct {
    bit seal;
    int gsn;
    int ch;
    int amp;
  } cond_work_t;

  typedef struct {
    int mask_on;
    int mask_off;
    int release_steps;
    int stuck_steps;
  } mask_settings_t;

  // Stuck clears waiting for the seal update of one step
  class clear_rec;
    int step;
    bit channels[];
  endclass

  // Masking settings taken by the seal update of one step and the later ones
  class settings_rec;
    int step;
    mask_settings_t value;
  endclass

  function automatic bit same_settings(mask_settings_t a, mask_settings_t b);
    return a.mask_on == b.mask_on && a.mask_off == b.mask_off &&
        a.release_steps == b.release_steps && a.stuck_steps == b.stuck_steps;
  endfunction

  class hit_model;
    int port;
    int ch_per_port;

    // SETTINGS
    int clear_depth = 4;  // seal updates that can hold clears
    int settings_depth = 4;  // seal updates that can hold changed settings
    mask_settings_t seen;  // register value of the last cycle
    mask_settings_t settled;  // settings ahead of the oldest held change
    settings_rec changes[$];

    // CHANNEL TABLE
    int pedestal[];
    int threshold[];
    int input_idx[];
    bit mapped[];
    bit enable[];

    // INGEST
    int open_step;
    cond_work_t work[$];
    bit cond_hold;  // the conditioner is held and lags ingest
    bit dup_valid;
    int dup_window;
    bit dup_seen[];
    int dup_ts[];
    int dup_amp[];

    // OPEN STEP ACTIVITY
    int acc_value[];
    int acc_hits[];
    bit touched[];
    bit occupied[];
    bit had_hit[];
    int first_amp[];
    int masked_in_step;

    // CONDITIONER PROGRESS
    int last_token;  // newest step whose seal token left in an earlier cycle
    int update_wait;  // step whose record is out and whose update waits, or -1
    int clear_merges;
    int settings_merges;
    int undetermined;
    string undetermined_note;

    // CHANNEL STATE
    bit history[HistSteps][];
    bit auto_mask[];
    bit stuck_mask[];
    clear_rec clears[$];
    int age[];
    int run[];
    bit prev_had[];
    int prev_amp[];

    // COUNTS
    int n_accepted;
    int n_parity;
    int n_range;
    int n_timestamp;
    int n_duplicate;
    int n_threshold;
    int n_masked;
    int n_sampled;
    int n_stuck_events;
    int n_seals;

    seal_rec expected[$];

    function new(int port, int ch_per_port);
      this.port = port;
      this.ch_per_port = ch_per_port;
      pedestal = new[ch_per_port];
      threshold = new[ch_per_port];
      input_idx = new[ch_per_port];
      mapped = new[ch_per_port];
      enable = new[ch_per_port];
      dup_seen = new[ch_per_port];
      dup_ts = new[ch_per_port];
      dup_amp = new[ch_per_port];
      acc_value = new[ch_per_port];
      acc_hits = new[ch_per_port];
      touched = new[ch_per_port];
      occupied = new[ch_per_port];
      had_hit = new[ch_per_port];
      first_amp = new[ch_per_port];
      auto_mask = new[ch_per_port];
      stuck_mask = new[ch_per_port];
      age = new[ch_per_port];
      run = new[ch_per_port];
      prev_had = new[ch_per_port];
      prev_amp = new[ch_per_port];
      for (int row = 0; row < HistSteps; row++) history[row] = new[ch_per_port];
      reset();
    endfunction

    // Reset clears every state except pedestal, threshold and input of the table.
    function void reset();
      open_step = 0;
      work.delete();
      cond_hold = 0;
      clears.delete();
      changes.delete();
      last_token = -1;
      update_wait = -1;
      clear_merges = 0;
      settings_merges = 0;
      undetermined = 0;
      undetermined_note = "";
      dup_valid = 0;
      dup_window = 0;
      masked_in_step = 0;
      for (int ch = 0; ch < ch_per_port; ch++) begin
        mapped[ch] = 0;
        enable[ch] = 0;
        dup_seen[ch] = 0;
        touched[ch] = 0;
        occupied[ch] = 0;
        had_hit[ch] = 0;
        auto_mask[ch] = 0;
        stuck_mask[ch] = 0;
        age[ch] = 0;
        run[ch] = 0;
        prev_had[ch] = 0;
        acc_value[ch] = 0;
        acc_hits[ch] = 0;
      end
      for (int row = 0; row < HistSteps; row++)
      for (int ch = 0; ch < ch_per_port; ch++) history[row][ch] = 0;
      n_accepted = 0;
      n_parity = 0;
      n_range = 0;
      n_timestamp = 0;
      n_duplicate = 0;
      n_threshold = 0;
      n_masked = 0;
      n_sampled = 0;
      n_stuck_events = 0;
      n_seals = 0;
      expected.delete();
    endfunction

    function void write_channel(int ch, int ped, int thr, int inp, bit map_bit, bit en_bit);
      pedestal[ch] = ped;
      threshold[ch] = thr;
      input_idx[ch] = inp;
      mapped[ch] = map_bit;
      enable[ch] = en_bit;
    endfunction

    function int rate(int ch);
      int count = 0;
      for (int row = 0; row < HistSteps; row++) count += history[row][ch];
      return count;
    endfunction

    // Settings of the register while the port is in reset
    function void settings_reset(mask_settings_t value);
      seen = value;
      settled = value;
    endfunction

    function mask_settings_t settings_for(int gsn);
      mask_settings_t value = settled;
      foreach (changes[i]) if (changes[i].step <= gsn) value = changes[i].value;
      return value;
    endfunction

    // Whether the port still holds an entry for the update of a step: 2 surely, 1 perhaps,
    // 0 no. The update of a sealed step is applied after the seal token of the step before
    // has left and before its own token leaves, and the bench cannot see the cycle between.
    function int held_state(int step);
      if (step <= last_token) return 0;
      if (step >= open_step || step > last_token + 1) return 2;
      return 1;
    endfunction

    // Whether a new entry finds every place taken. When that hangs on the one update whose
    // application cannot be seen, the outcome is noted as undetermined.
    function bit places_taken(int steps[$], int depth, string what);
      int sure = 0;
      int perhaps = 0;
      foreach (steps[i]) begin
        case (held_state(steps[i]))
          2: sure++;
          1: perhaps++;
          default: ;
        endcase
      end
      if (sure < depth && sure + perhaps >= depth) begin
        undetermined++;
        if (undetermined_note == "") begin
          undetermined_note = $sformatf(
              "%s for step %0d with the update of step %0d perhaps applied", what, open_step,
              last_token + 1);
        end
      end
      return sure + perhaps >= depth;
    endfunction

    // Whether a change or clear made now, and seen in the next cycle, could meet four held
    // updates with the outcome hanging on the update that cannot be seen. One more seal token
    // can leave before then.
    function bit entry_risky(int steps[$], int depth);
      int later = 0;
      int sure = 0;
      foreach (steps[i]) begin
        if (steps[i] > last_token) later++;
        if (steps[i] > last_token + 2) sure++;
      end
      return later >= depth && sure < depth;
    endfunction

    function bit settings_risky();
      int steps[$];
      foreach (changes[i]) steps.push_back(changes[i].step);
      return entry_risky(steps, settings_depth);
    endfunction

    function bit clear_risky();
      int steps[$];
      foreach (clears[i]) steps.push_back(clears[i].step);
      return entry_risky(steps, clear_depth);
    endfunction

    // Register value of this cycle, seen ahead of the seals of the cycle. A change belongs to
    // the first update sealed from this cycle on.
    function void settings_seen(mask_settings_t value);
      int steps[$];
      settings_rec rec;
      if (same_settings(value, seen)) return;
      seen = value;
      foreach (changes[i]) steps.push_back(changes[i].step);
      if (changes.size() > 0 && changes[$].step == open_step) begin
        changes[$].value = value;
      end else if (places_taken(steps, settings_depth, "settings change")) begin
        changes[$].step = open_step;
        changes[$].value = value;
        settings_merges++;
      end else begin
        rec = new();
        rec.step = open_step;
        rec.value = value;
        changes.push_back(rec);
      end
    endfunction

    // A software clear waits for the next seal update of the port. Once clear_depth updates
    // hold clears, a clear for a later update joins the newest entry, which moves to it.
    function void stuck_clear(int ch);
      clear_rec rec;
      int steps[$];
      foreach (clears[i]) steps.push_back(clears[i].step);
      if (clears.size() > 0 && clears[$].step == open_step) begin
        clears[$].channels[ch] = 1;
      end else if (places_taken(steps, clear_depth, "stuck clear")) begin
        clears[$].step = open_step;
        clears[$].channels[ch] = 1;
        clear_merges++;
      end else begin
        rec = new();
        rec.step = open_step;
        rec.channels = new[ch_per_port];
        rec.channels[ch] = 1;
        clears.push_back(rec);
      end
    endfunction

    // SEAL OF ONE STEP, samples and token
    function void seal_record(int gsn);
      seal_rec rec = new();
      rec.gsn = gsn;
      rec.masked = masked_in_step;
      for (int ch = 0; ch < ch_per_port; ch++) begin
        if (touched[ch]) begin
          rec.samples.push_back('{input_idx[ch], acc_value[ch], acc_hits[ch]});
          n_sampled += acc_hits[ch];
        end
      end
      expected.push_back(rec);
      n_seals++;
    endfunction

    // SEAL UPDATE OF ONE STEP
    function void seal_update(int gsn);
      mask_settings_t active;
      bit clear_now[];
      clear_now = new[ch_per_port];
      while (clears.size() > 0 && clears[0].step <= gsn) begin
        foreach (clear_now[ch]) clear_now[ch] |= clears[0].channels[ch];
        void'(clears.pop_front());
      end
      active = settings_for(gsn);
      while (changes.size() > 0 && changes[0].step <= gsn) begin
        settled = changes[0].value;
        void'(changes.pop_front());
      end

      for (int ch = 0; ch < ch_per_port; ch++) history[gsn%HistSteps][ch] = occupied[ch];

      for (int ch = 0; ch < ch_per_port; ch++) begin
        int count = rate(ch);
        bit same;
        if (auto_mask[ch]) begin
          age[ch]++;
          if (count <= active.mask_off && age[ch] >= active.release_steps) auto_mask[ch] = 0;
        end else if (active.mask_on != 0 && count >= active.mask_on) begin
          auto_mask[ch] = 1;
          age[ch] = 0;
        end

        same = had_hit[ch] && prev_had[ch] && first_amp[ch] == prev_amp[ch];
        if (same) run[ch] = (run[ch] < 255) ? run[ch] + 1 : 255;
        else run[ch] = had_hit[ch] ? 1 : 0;
        if (clear_now[ch]) begin
          stuck_mask[ch] = 0;
          run[ch] = 0;
        end
        if (!stuck_mask[ch] && active.stuck_steps != 0 && run[ch] >= active.stuck_steps) begin
          stuck_mask[ch] = 1;
          n_stuck_events++;
        end
        prev_had[ch] = had_hit[ch] && !clear_now[ch];
        if (had_hit[ch]) prev_amp[ch] = first_amp[ch];

        touched[ch]   = 0;
        occupied[ch]  = 0;
        had_hit[ch]   = 0;
        acc_value[ch] = 0;
        acc_hits[ch]  = 0;
      end
      masked_in_step = 0;
    endfunction

    // Ingest seals steps up to target - 1
    function void advance_to(int target);
      while (open_step < target) begin
        work.push_back('{seal: 1, gsn: open_step, ch: 0, amp: 0});
        open_step++;
      end
      cond_run();
    endfunction

    // The conditioner takes hits and seals in order unless it is held. An update is applied
    // once the seal token of its step has left, because a later clear or settings change can
    // still move an entry away from a step whose update the port has not applied.
    function void cond_run();
      while (!cond_hold) begin
        cond_work_t item;
        if (update_wait >= 0) begin
          if (update_wait > last_token) break;
          seal_update(update_wait);
          update_wait = -1;
        end
        if (work.size() == 0) break;
        item = work.pop_front();
        if (item.seal) begin
          seal_record(item.gsn);
          update_wait = item.gsn;
        end else begin
          condition(item.ch, item.amp);
        end
      end
    endfunction

    // Seal token of a step handed over in this cycle
    function void token_seen(int gsn);
      last_token = gsn;
      cond_run();
    endfunction

    // ACCEPTED HIT, judged against the timer of its acceptance cycle
    function void hit(bit [31:0] word, bit win_valid, int base, int last_step, bit rt_valid,
                      int rt_gsn);
      int channel = word[25:18];
      int ts = word[17:8];
      int amp = word[7:0];
      int ch = channel % ch_per_port;
      int gsn = base + ts;
      n_accepted++;

      if (^word) begin
        n_parity++;
        return;
      end
      if (channel / ch_per_port != port) begin
        n_range++;
        return;
      end
      if (!win_valid || ts > last_step || !rt_valid || gsn > rt_gsn || gsn < open_step) begin
        n_timestamp++;
        return;
      end
      if (dup_valid && dup_window == base && dup_seen[ch] && dup_ts[ch] == ts &&
          dup_amp[ch] == amp) begin
        n_duplicate++;
        return;
      end
      if (!dup_valid || dup_window != base) begin
        dup_valid  = 1;
        dup_window = base;
        foreach (dup_seen[i]) dup_seen[i] = 0;
      end
      dup_seen[ch] = 1;
      dup_ts[ch]   = ts;
      dup_amp[ch]  = amp;

      // A passing hit of a later step seals the steps before it
      advance_to(gsn);
      work.push_back('{seal: 0, gsn: gsn, ch: ch, amp: amp});
      cond_run();
    endfunction

    // CONDITIONER PART OF A PASSING HIT
    function void condition(int ch, int amp);
      int eff;
      bit blocked;
      if (!had_hit[ch]) begin
        had_hit[ch]   = 1;
        first_amp[ch] = amp;
      end
      eff = amp > pedestal[ch] ? amp - pedestal[ch] : 0;
      if (eff > threshold[ch]) occupied[ch] = 1;
      blocked = !enable[ch] || !mapped[ch] || auto_mask[ch] || stuck_mask[ch];
      if (blocked) begin
        n_masked++;
        masked_in_step++;
      end else if (eff <= threshold[ch]) begin
        n_threshold++;
      end else begin
        acc_value[ch] = touched[ch] ? acc_value[ch] + eff : eff;
        if (acc_value[ch] > 255) acc_value[ch] = 255;
        acc_hits[ch] = touched[ch] ? acc_hits[ch] + 1 : 1;
        touched[ch]  = 1;
      end
    endfunction

  endclass

endpackage
