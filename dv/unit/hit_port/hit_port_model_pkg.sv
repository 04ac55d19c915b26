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

  // Stuck clears waiting for the seal update of one step
  class clear_rec;
    int step;
    bit channels[];
  endclass

  class hit_model;
    int port;
    int ch_per_port;

    // SETTINGS
    int mask_on = 48;
    int mask_off = 8;
    int release_steps = 128;
    int stuck_steps = 32;
    int clear_depth = 4;  // seal updates that can hold clears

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

    // SEAL OF ONE STEP
    function void seal_step(int gsn);
      seal_rec rec = new();
      bit clear_now[];
      clear_now = new[ch_per_port];
      if (clears.size() > 0 && clears[0].step == gsn) begin
        clear_now = clears[0].channels;
        void'(clears.pop_front());
      end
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

      for (int ch = 0; ch < ch_per_port; ch++) history[gsn%HistSteps][ch] = occupied[ch];

      for (int ch = 0; ch < ch_per_port; ch++) begin
        int count = rate(ch);
        bit same;
        if (auto_mask[ch]) begin
          age[ch]++;
          if (count <= mask_off && age[ch] >= release_steps) auto_mask[ch] = 0;
        end else if (mask_on != 0 && count >= mask_on) begin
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
        if (!stuck_mask[ch] && stuck_steps != 0 && run[ch] >= stuck_steps) begin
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

    // The conditioner takes hits and seals in order unless it is held
    function void cond_run();
      while (!cond_hold && work.size() > 0) begin
        cond_work_t item;
        item = work.pop_front();
        if (item.seal) seal_step(item.gsn);
        else condition(item.ch, item.amp);
      end
    endfunction

    // A software clear waits for the next seal update of the port. Once clear_depth updates
    // hold clears, a clear for a later update joins the newest entry, which moves to it.
    function void stuck_clear(int ch);
      clear_rec rec;
      if (clears.size() > 0 && clears[$].step == open_step) begin
        clears[$].channels[ch] = 1;
      end else if (clears.size() >= clear_depth) begin
        clears[$].step = open_step;
        clears[$].channels[ch] = 1;
      end else begin
        rec = new();
        rec.step = open_step;
        rec.channels = new[ch_per_port];
        rec.channels[ch] = 1;
        clears.push_back(rec);
      end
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
