// Unit testbench of one hit port against the port model.
module tb_hit_port;
  import cb_pkg::*;
  import hit_port_model_pkg::*;

  parameter int Port = 1;
  parameter int NumPorts = NumPortsFull;
  parameter int ChPerPort = ChPerPortFull;
  parameter int NumCores = NumCoresFull;
  parameter int Seed = 1;

  localparam int NumCh = NumPorts * ChPerPort;
  localparam int NumTargets = NumPorts + NumCores;
  localparam int NumTags = 1 << TagW;

  // ==========================================================================
  // CLOCK, RESET AND INTERFACES
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  cb_hit_if hit ();
  cb_timer_if timer ();
  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_tbl_if #(.NumTargets(NumTargets)) tbl ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();
  cb_sample_if smp ();

  cb_hit_port #(
      .Port      (Port),
      .NumPorts  (NumPorts),
      .ChPerPort (ChPerPort),
      .NumCores  (NumCores),
      .NumTargets(NumTargets)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .hit  (hit),
      .timer(timer),
      .cfg  (cfg),
      .tbl  (tbl),
      .stat (stat),
      .smp  (smp)
  );

  for (genvar p = 0; p < NumTargets; p++) begin : g_other_targets
    if (p != Port) begin : g_tie
      assign tbl.ack[p]   = 1'b0;
      assign tbl.rdata[p] = '0;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_other_ports
    if (p != Port) begin : g_tie
      assign stat.hit_accepted[p] = 1'b0;
      assign stat.rej_parity[p] = 1'b0;
      assign stat.rej_range[p] = 1'b0;
      assign stat.rej_timestamp[p] = 1'b0;
      assign stat.rej_duplicate[p] = 1'b0;
      assign stat.rej_threshold[p] = 1'b0;
      assign stat.masked[p] = 1'b0;
      assign stat.stuck_event[p] = 1'b0;
      assign stat.mask_state[p] = '0;
      assign stat.stuck_state[p] = '0;
    end
  end

  assign cfg.paused = 1'b1;
  assign cfg.pq = '0;

  // ==========================================================================
  // CHECK BOOKKEEPING
  // ==========================================================================
  hit_model model = new(Port, ChPerPort);
  int errors;
  int passed;
  int failed;
  string scenario;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR [%s] cycle %0d: %s", scenario, cyc, message);
  endfunction

  // ==========================================================================
  // BEHAVIORAL TIMER
  // ==========================================================================
  typedef struct {
    int tag;
    int t0;
    int period;
    int latency;
    int length;
    int last;  // final last step once closed by eos
    int eos_cycle;  // -1 while not closed early
    int base;
    int started;
  } window_t;

  window_t windows[$];
  int step_seal[$];  // timer seal cycle of every GSN
  int seal_count;
  int cyc;

  // Requests from the scenario, taken in the next cycle
  bit req_open;
  window_t req_window;
  bit req_eos;

  function automatic void timer_reset();
    windows.delete();
    step_seal.delete();
    seal_count = 0;
    req_open = 0;
    req_eos = 0;
  endfunction

  // Timer outputs of cycle c
  function automatic void timer_eval(int c);
    logic [NumTags-1:0] win_valid;
    logic [NumTags-1:0][GsnW-1:0] win_base;
    logic [NumTags-1:0][StepW-1:0] win_last;
    logic rt_valid;
    logic [GsnW-1:0] rt_gsn;
    win_valid = '0;
    win_base = '0;
    win_last = '0;
    rt_valid = 0;
    rt_gsn = '0;

    if (req_open) begin
      req_window.t0 = c;
      req_window.base = step_seal.size();
      req_window.started = 0;
      req_window.eos_cycle = -1;
      windows.push_back(req_window);
      req_open = 0;
    end
    if (req_eos) begin
      window_t w = windows[$];
      if (w.eos_cycle < 0) begin
        int s_eos = (c - w.t0) / w.period;
        w.last = (s_eos + 1 < w.length ? s_eos + 1 : w.length) - 1;
        w.eos_cycle = c;
        windows[$] = w;
      end
      req_eos = 0;
    end

    foreach (windows[i]) begin
      int last_now;
      int started;
      last_now = (windows[i].eos_cycle >= 0 && c > windows[i].eos_cycle) ? windows[i].last :
          windows[i].length - 1;
      if (c >= windows[i].t0 + 1) begin
        win_valid[windows[i].tag] = 1'b1;
        win_base[windows[i].tag] = GsnW'(windows[i].base);
        win_last[windows[i].tag] = StepW'(last_now);
        started = (c - windows[i].t0) / windows[i].period + 1;
        if (started > last_now + 1) started = last_now + 1;
        while (windows[i].started < started) begin
          int t_end;
          int seal;
          t_end = windows[i].t0 + (windows[i].started + 1) * windows[i].period;
          seal  = t_end + windows[i].latency;
          if (step_seal.size() > 0 && step_seal[$] > seal) seal = step_seal[$];
          step_seal.push_back(seal);
          windows[i].started++;
        end
        rt_valid = 1;
        rt_gsn   = GsnW'(windows[i].base + started - 1);
      end
    end
    while (seal_count < step_seal.size() && step_seal[seal_count] <= c) seal_count++;

    timer.now <= TimeW'(c);
    timer.rt_valid <= rt_valid;
    timer.rt_gsn <= rt_gsn;
    timer.seal_ptr <= GsnW'(seal_count);
    timer.win_valid <= win_valid;
    timer.win_base_gsn <= win_base;
    timer.win_last_step <= win_last;
  endfunction

  // ==========================================================================
  // DRIVERS AND MONITOR STATE
  // ==========================================================================
  logic [31:0] hit_queue[$];
  int backpressure;  // percent of cycles with smp.ready low
  bit backpressure_seen;
  glob_cfg_t glob;
  logic [NumCh-1:0] clear_request;
  sample_rec_t dut_samples[$];

  // DUT counter pulses
  int d_accepted;
  int d_parity;
  int d_range;
  int d_timestamp;
  int d_duplicate;
  int d_threshold;
  int d_masked;
  int d_stuck_events;
  int d_seals;
  int accept_cycles[$];

  // Ready drops after init, and seal token delay after the timer seal
  int low_run;
  int low_run_max;
  int low_total;
  int token_delay_max;
  int token_gsn;
  int token_samples;
  int token_delay;

  // ==========================================================================
  // CYCLE TICK
  // ==========================================================================
  // Observes the cycle that ends at this edge, then drives the next one.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (hit.ready) fail("hit_ready high in reset");
      timer_reset();
      model.reset();
      model.settings_reset(settings_of(cfg.glob));
      hit_queue.delete();
      dut_samples.delete();
      d_accepted = 0;
      d_parity = 0;
      d_range = 0;
      d_timestamp = 0;
      d_duplicate = 0;
      d_threshold = 0;
      d_masked = 0;
      d_stuck_events = 0;
      d_seals = 0;
      low_run = 0;
      low_run_max = 0;
      token_delay_max = 0;
      accept_cycles.delete();
      cyc = -1;
    end else begin
      // A clear pulse follows its APB write by one cycle, so it is taken before the timer
      // seals of its own cycle. Timer seals of this cycle come before its hit.
      for (int ch = 0; ch < ChPerPort; ch++) begin
        if (cfg.stuck_clear[Port*ChPerPort+ch]) model.stuck_clear(ch);
      end
      model.settings_seen(settings_of(cfg.glob));
      model.advance_to(int'(timer.seal_ptr));

      if (cfg.init_busy && hit.ready) fail("hit_ready high during init");
      if (hit.valid && hit.ready) begin
        hit_word_t w;
        w = hit.data;
        model.hit(hit.data, timer.win_valid[w.tag], int'(timer.win_base_gsn[w.tag]),
                  int'(timer.win_last_step[w.tag]), timer.rt_valid, int'(timer.rt_gsn));
        accept_cycles.push_back(cyc);
        void'(hit_queue.pop_front());
      end

      if (!cfg.init_busy && cyc > InitCycles) begin
        if (!hit.ready) begin
          low_run++;
          low_total++;
          if (low_run > low_run_max) low_run_max = low_run;
        end else begin
          low_run = 0;
        end
      end

      d_accepted += int'(stat.hit_accepted[Port]);
      d_parity += int'(stat.rej_parity[Port]);
      d_range += int'(stat.rej_range[Port]);
      d_timestamp += int'(stat.rej_timestamp[Port]);
      d_duplicate += int'(stat.rej_duplicate[Port]);
      d_threshold += int'(stat.rej_threshold[Port]);
      d_masked += int'(stat.masked[Port]);
      d_stuck_events += int'(stat.stuck_event[Port]);

      if (smp.valid && smp.ready) begin
        if (smp.data.kind == SmpData) begin
          dut_samples.push_back('{int'(smp.data.input_idx), int'(smp.data.value),
                                int'(smp.data.hits)});
        end else begin
          token_gsn = int'(smp.data.gsn);
          token_samples = dut_samples.size();
          if (!backpressure_seen && token_gsn < step_seal.size()) begin
            token_delay = cyc - step_seal[token_gsn] - token_samples;
            if (token_delay > token_delay_max) token_delay_max = token_delay;
          end
          compare_seal(int'(smp.data.gsn), int'(smp.data.hits));
          d_seals++;
        end
      end
    end

    if (backpressure != 0) backpressure_seen = 1;
    cyc++;
    timer_eval(cyc);
    cfg.init_busy <= !rst_n || (cyc < InitCycles);
    cfg.glob <= glob;
    cfg.stuck_clear <= clear_request;
    clear_request = '0;
    smp.ready <= ($urandom_range(99) >= backpressure);
    if (hit_queue.size() > 0 && rst_n) begin
      hit.valid <= 1'b1;
      hit.data  <= hit_queue[0];
    end else begin
      hit.valid <= 1'b0;
      hit.data  <= '0;
    end
  end

  function automatic void sort_samples(ref sample_rec_t list[$]);
    list.sort() with (item.input_idx * 65536 * 256 + item.value * 65536 + item.hits);
  endfunction

  function automatic void compare_seal(int gsn, int masked);
    seal_rec rec;
    if (model.expected.size() == 0) begin
      fail($sformatf("seal of step %0d not expected", gsn));
      dut_samples.delete();
      return;
    end
    rec = model.expected.pop_front();
    if (rec.gsn % 65536 != gsn) fail($sformatf("seal of step %0d, expected %0d", gsn, rec.gsn));
    if (rec.masked != masked) begin
      fail($sformatf("step %0d masked hits %0d, expected %0d", gsn, masked, rec.masked));
    end
    sort_samples(dut_samples);
    sort_samples(rec.samples);
    if (dut_samples.size() != rec.samples.size()) begin
      fail($sformatf(
           "step %0d has %0d samples, expected %0d", gsn, dut_samples.size(), rec.samples.size()));
    end else begin
      foreach (rec.samples[i]) begin
        if (dut_samples[i] != rec.samples[i]) begin
          fail($sformatf(
               "step %0d sample in %0d val %0d hits %0d, expected in %0d val %0d hits %0d",
               gsn,
               dut_samples[i].input_idx,
               dut_samples[i].value,
               dut_samples[i].hits,
               rec.samples[i].input_idx,
               rec.samples[i].value,
               rec.samples[i].hits
               ));
        end
      end
    end
    dut_samples.delete();
    model.token_seen(rec.gsn);
  endfunction

  function automatic mask_settings_t settings_of(glob_cfg_t value);
    return '{int'(value.mask_on), int'(value.mask_off), int'(value.release_steps),
             int'(value.stuck_steps)};
  endfunction

  // ==========================================================================
  // SCENARIO HELPERS
  // ==========================================================================
  // Scenario code runs at the falling edge, so a request made in cycle c acts in cycle c + 1.
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_until(int c);
    while (cyc < c) @(negedge clk);
  endtask

  function automatic logic [31:0] make_hit(int tag, int channel, int ts, int amp,
                                           bit bad_parity = 0);
    logic [31:0] word;
    word = {1'b0, TagW'(tag), ChW'(channel), TsW'(ts), AmpW'(amp)};
    word[31] = (^word[30:0]) ^ bad_parity;
    return word;
  endfunction

  // Hit on a channel of this port
  task automatic send(int tag, int ch, int ts, int amp);
    hit_queue.push_back(make_hit(tag, Port * ChPerPort + ch % ChPerPort, ts, amp));
  endtask

  task automatic open_window(int tag, int length, int period, int latency, output int t0);
    req_window.tag = tag;
    req_window.length = length;
    req_window.period = period;
    req_window.latency = latency;
    req_window.last = length - 1;
    req_open = 1;
    t0 = cyc + 1;
  endtask

  task automatic request_eos();
    req_eos = 1;
  endtask

  task automatic tbl_access(bit write, int index, logic [TblDataW-1:0] wdata,
                            output logic [TblDataW-1:0] rdata, output bit acked);
    int waited = 0;
    tbl.req = 1'b1;
    tbl.we = write;
    tbl.sel = TblChannel;
    tbl.index = TblIdxW'(index);
    tbl.wdata = wdata;
    acked = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!tbl.ack[Port] && waited < 8);
    acked   = tbl.ack[Port];
    rdata   = tbl.rdata[Port];
    tbl.req = 1'b0;
    tbl.we  = 1'b0;
  endtask

  function automatic logic [TblDataW-1:0] channel_word(int ped, int thr, int inp, bit map_bit,
                                                       bit en_bit);
    logic [TblDataW-1:0] word;
    word = '0;
    word[ChPedLsb+:8] = 8'(ped);
    word[ChThrLsb+:8] = 8'(thr);
    word[ChInputLsb+:8] = 8'(inp);
    word[ChMappedBit] = map_bit;
    word[ChEnableBit] = en_bit;
    return word;
  endfunction

  task automatic write_channel(int ch, int ped, int thr, int inp, bit map_bit, bit en_bit);
    logic [TblDataW-1:0] rdata;
    bit acked;
    tbl_access(1, Port * ChPerPort + ch, channel_word(ped, thr, inp, map_bit, en_bit), rdata,
               acked);
    if (!acked) fail($sformatf("no acknowledge for a write of channel %0d", ch));
    model.write_channel(ch, ped, thr, inp, map_bit, en_bit);
  endtask

  task automatic check_channel(int ch);
    logic [TblDataW-1:0] rdata;
    logic [TblDataW-1:0] expect_word;
    bit acked;
    tbl_access(0, Port * ChPerPort + ch, '0, rdata, acked);
    expect_word = channel_word(
        model.pedestal[ch],
        model.threshold[ch],
        model.input_idx[ch],
        model.mapped[ch],
        model.enable[ch]
    );
    if (!acked) fail($sformatf("no acknowledge for a read of channel %0d", ch));
    else if (!model.enable[ch] && !model.mapped[ch]) begin
      if (rdata[ChEnableBit] || rdata[ChMappedBit]) fail("enable or mapped set after reset");
    end else if (rdata != expect_word) begin
      fail($sformatf("channel %0d reads %h, expected %h", ch, rdata[31:0], expect_word[31:0]));
    end
  endtask

  // Default table: a few channels disabled or unmapped, two channels per input.
  task automatic load_table();
    for (int ch = 0; ch < ChPerPort; ch++) begin
      write_channel(ch, ch % 4, 2 + ch % 5, ((Port * ChPerPort + ch) / 2) % 256,
                    ch != ChPerPort - 2, ch != ChPerPort - 1);
    end
  endtask

  task automatic set_masking(int mask_on, int mask_off, int release_steps, int stuck_steps);
    glob.mask_on = 7'(mask_on);
    glob.mask_off = 7'(mask_off);
    glob.release_steps = 16'(release_steps);
    glob.stuck_steps = 8'(stuck_steps);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
  endtask

  // Reset, wait out init and load the table.
  task automatic start(string name);
    scenario = name;
    errors = 0;
    backpressure = 0;
    backpressure_seen = 0;
    set_masking(48, 8, 128, 32);
    do_reset();
    wait_until(InitCycles + 2);
    load_table();
  endtask

  // Wait for every step to be sealed and flushed, then compare the totals.
  task automatic finish();
    int last_seal;
    last_seal = step_seal.size() > 0 ? step_seal[$] : 0;
    foreach (windows[i]) begin
      int t_end;
      t_end = windows[i].t0 + windows[i].period *
          ((windows[i].eos_cycle >= 0 ? windows[i].last : windows[i].length - 1) + 1);
      if (t_end + windows[i].latency > last_seal) last_seal = t_end + windows[i].latency;
    end
    while (hit_queue.size() > 0) wait_cycles(1);
    wait_until(last_seal + 4);
    backpressure = 0;
    wait_cycles(300);

    if (seal_count != step_seal.size()) fail("timer still has unsealed steps");
    if (model.expected.size() != 0) begin
      fail($sformatf(
           "%0d seals missing, first is step %0d", model.expected.size(), model.expected[0].gsn));
    end
    if (d_seals != model.n_seals)
      fail($sformatf("%0d seals, expected %0d", d_seals, model.n_seals));
    if (d_accepted != model.n_accepted)
      fail($sformatf("accepted %0d, expected %0d", d_accepted, model.n_accepted));
    if (d_parity != model.n_parity)
      fail($sformatf("parity %0d, expected %0d", d_parity, model.n_parity));
    if (d_range != model.n_range)
      fail($sformatf("range %0d, expected %0d", d_range, model.n_range));
    if (d_timestamp != model.n_timestamp) begin
      fail($sformatf("timestamp %0d, expected %0d", d_timestamp, model.n_timestamp));
    end
    if (d_duplicate != model.n_duplicate) begin
      fail($sformatf("duplicate %0d, expected %0d", d_duplicate, model.n_duplicate));
    end
    if (d_threshold != model.n_threshold) begin
      fail($sformatf("threshold %0d, expected %0d", d_threshold, model.n_threshold));
    end
    if (d_masked != model.n_masked)
      fail($sformatf("masked %0d, expected %0d", d_masked, model.n_masked));
    if (d_stuck_events != model.n_stuck_events) begin
      fail($sformatf("stuck events %0d, expected %0d", d_stuck_events, model.n_stuck_events));
    end
    check_channel_state();

    // The expected values after such a change cannot be told, so the scenario cannot pass
    if (model.undetermined != 0) begin
      fail($sformatf("%0d changes met four held updates undetermined, first a %s",
                     model.undetermined, model.undetermined_note));
    end

    if (errors == 0) begin
      passed++;
      $display("PASS %s (%0d hits, %0d seals, ready low up to %0d cycles, token delay up to %0d,%s",
               scenario, model.n_accepted, model.n_seals, low_run_max, token_delay_max,
               $sformatf(" %0d clears merged at a full queue, %0d settings changes merged)",
                         dut.u_conditioner.u_hit_conditioner_chk.limit_merges,
                         model.settings_merges));
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", scenario, errors);
    end
  endtask

  task automatic check_channel_state();
    for (int ch = 0; ch < ChPerPort; ch++) begin
      if (stat.mask_state[Port][ch] != model.auto_mask[ch]) begin
        fail($sformatf(
             "channel %0d auto mask %0b, expected %0b",
             ch,
             stat.mask_state[Port][ch],
             model.auto_mask[ch]
             ));
      end
      if (stat.stuck_state[Port][ch] != model.stuck_mask[ch]) begin
        fail($sformatf(
             "channel %0d stuck mask %0b, expected %0b",
             ch,
             stat.stuck_state[Port][ch],
             model.stuck_mask[ch]
             ));
      end
    end
  endtask

  // Start of step s of a window opened at t0, plus a margin for the table entry
  function automatic int step_at(int t0, int period, int s, int offset = 2);
    return t0 + s * period + offset;
  endfunction

  `include "hit_port_scenarios.svh"

  // ==========================================================================
  // RUN
  // ==========================================================================
  initial begin
    int unsigned assertion_failures;
    void'($urandom(Seed));
    hit.valid = 1'b0;
    hit.data = '0;
    tbl.req = 1'b0;
    tbl.we = 1'b0;
    tbl.sel = TblChannel;
    tbl.index = '0;
    tbl.wdata = '0;
    clear_request = '0;
    glob = '0;
    passed = 0;
    failed = 0;

    run_scenarios();

    scenario = "assertions";
    assertion_failures = dut.u_hit_port_chk.failures + dut.u_ingest.u_hit_ingest_chk.failures +
        dut.u_conditioner.u_hit_conditioner_chk.failures;
    if (assertion_failures == 0) begin
      passed++;
      $display("PASS assertions");
    end else begin
      failed++;
      $display("FAIL assertions (%0d failures)", assertion_failures);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    #(400_000_000);
    $display("FAIL watchdog in %s", scenario);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
