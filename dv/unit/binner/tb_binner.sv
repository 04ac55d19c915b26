// Unit testbench of the time binner with a cycle model of windows, steps, pooling and release.
module tb_binner;
  import cb_pkg::*;

  parameter int NumPorts = NumPortsFull;
  parameter int ChPerPort = ChPerPortFull;
  parameter int Seed = 1;

  localparam int NumCh = NumPorts * ChPerPort;
  localparam int NumLanes = NumPorts;
  localparam int NumTags = 1 << TagW;
  localparam int Watchdog = 400_000;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;
  logic window_start;
  logic [TagW-1:0] window_tag;
  logic eos;

  always #5 clk = ~clk;

  cb_timer_if timer ();
  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_sample_if smp[NumPorts] ();
  cb_desc_if desc ();
  cb_pool_rd_if pool[NumPorts] ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (2)
  ) stat ();

  cb_time_binner #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (2)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .window_start(window_start),
      .window_tag  (window_tag),
      .eos         (eos),
      .timer       (timer),
      .cfg         (cfg),
      .smp         (smp),
      .desc        (desc),
      .pool        (pool),
      .stat        (stat)
  );

  // ==========================================================================
  // FLAT VIEWS
  // ==========================================================================
  logic [NumPorts-1:0] smp_valid;
  logic [NumPorts-1:0] smp_ready;
  sample_t smp_data[NumPorts];
  logic [NumLanes-1:0] rd_en;
  logic [NumLanes-1:0][PoolAw-1:0] rd_addr;
  pool_entry_t rd_data[NumLanes];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign smp[p].valid = smp_valid[p];
    assign smp[p].data = smp_data[p];
    assign smp_ready[p] = smp[p].ready;
    assign pool[p].rd_en = rd_en[p];
    assign pool[p].rd_addr = rd_addr[p];
    assign rd_data[p] = pool[p].rd_data;
  end

  // REGISTER SIDE
  logic init_busy;
  logic ws_pause;
  logic commit_pending;
  logic pq_full;
  logic [PqW-1:0] pq_newest;
  fe_params_t shadow;
  logic free_valid;
  logic [MaxLanes-1:0][PoolCntW-1:0] free_count;
  logic desc_ready;

  assign cfg.init_busy = init_busy;
  assign cfg.paused = 1'b0;
  assign cfg.glob = '0;
  assign cfg.pq = '0;
  assign cfg.ws_pause = ws_pause;
  assign cfg.ws_commit_pending = commit_pending;
  assign cfg.ws_pq_full = pq_full;
  assign cfg.ws_pq_idx = commit_pending ? pq_newest + 1'b1 : pq_newest;
  assign cfg.ws_fe = shadow;
  assign cfg.rec_done = 1'b0;
  assign cfg.rec_pq_idx = '0;
  assign cfg.stuck_clear = '0;
  assign desc.ready = desc_ready;
  assign desc.free_valid = free_valid;
  assign desc.free_count = free_count;

  // ==========================================================================
  // MODEL STATE
  // ==========================================================================
  typedef struct {
    longint t0;
    int length;
    int period;
    int hit_latency;
    int release_delay;
    int tag;
    int seq;
    int pq;
    int last;  // -1 until known
    bit eos;
    int base_gsn;
    int nsteps;
  } win_t;

  typedef struct {
    int win;
    int step;
    longint t_start;
    longint t_end;
    longint t_seal;
    longint t_release;
    bit strict;
    int lane_count[NumLanes];
    int lane_base[NumLanes];
    int total_hits;
    int masked;
  } step_t;

  win_t wins[$];
  step_t steps[$];
  int open_win = -1;

  // Timing pins as the window timer registers them, acted on one cycle after the pins
  bit start_pin_q;
  int tag_pin_q;
  bit eos_pin_q;

  longint cyc;
  int errors = 0;
  int err_prints = 0;

  // Scenario settings, changed only while the binner is drained
  int map[NumCh];
  int density_pct = 30;
  int value_max = 255;
  int hits_max = 3;
  int seq_delay = 4;
  bit strict = 1'b1;
  bit jitter = 1'b1;
  int flush_lag = 0;  // cycles from the timer seal to a late port's first sample
  int early_lag = 0;  // cycles from the step end to an early port's first sample
  bit [NumPorts-1:0] early_ports = '0;  // ports whose steps are sealed at the step end
  bit [NumPorts-1:0] quiet_ports = '0;  // ports that send seal tokens only

  // Ports
  sample_t port_q[NumPorts][$];
  longint port_due[NumPorts][$];
  int seal_next = 0;

  // Pools, in pool order per lane
  pool_entry_t expect_pool[NumLanes][$];
  int ring_ptr[NumLanes];

  // Sequencer
  typedef enum int {
    SeqIdle,
    SeqRead,
    SeqWait
  } seq_state_e;
  seq_state_e seq_state = SeqIdle;
  int seq_gsn = 0;  // step being read
  int pop_next = 0;  // next step to pop
  int seq_count[NumLanes];
  int seq_base[NumLanes];
  int seq_index;
  int seq_wait;
  bit cmp1_valid[NumLanes];
  bit cmp2_valid[NumLanes];
  bit cmp3_valid[NumLanes];
  pool_entry_t cmp1[NumLanes];
  pool_entry_t cmp2[NumLanes];
  pool_entry_t cmp3[NumLanes];
  longint pop_cycle[int];
  longint last_seal[int];  // cycle of the last seal token of a step taken by the binner
  longint first_seen[int];

  // Statistics
  int miss_count = 0;
  int stall_count = 0;
  longint wait_max = 0;  // latest held sample of step g after the timer seal of g - 2
  int max_backlog = 0;
  int accepted_count = 0;
  int refused_count = 0;

  task automatic fail(input string msg);
    errors++;
    if (err_prints < 40) begin
      $display("ERROR cycle %0d: %s", cyc, msg);
      err_prints++;
    end
  endtask

  function automatic longint max_time(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // MODEL: WINDOWS AND STEPS
  // ==========================================================================
  task automatic create_step(input int w, input longint c);
    step_t  s;
    longint prev_seal;
    longint prev_release;
    s.win = w;
    s.step = wins[w].nsteps;
    s.t_start = c;
    s.t_end = c + wins[w].period;
    prev_seal = (steps.size() > 0) ? steps[$].t_seal : 0;
    prev_release = (steps.size() > 0) ? steps[$].t_release : 0;
    s.t_seal = max_time(s.t_end + wins[w].hit_latency, prev_seal);
    s.t_release = max_time(s.t_end + wins[w].release_delay, prev_release);
    s.strict = strict;
    s.total_hits = 0;
    s.masked = 0;
    for (int k = 0; k < NumLanes; k++) begin
      s.lane_count[k] = 0;
      s.lane_base[k]  = 0;
    end
    steps.push_back(s);
    wins[w].nsteps++;
  endtask

  function automatic bit tag_live(input int tag, input longint c);
    for (int w = 0; w < wins.size(); w++) begin
      if (wins[w].tag != tag) continue;
      if (w == open_win) return 1'b1;
      if (c < steps[wins[w].base_gsn+wins[w].last].t_seal) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic model_boundary(input longint c);
    int w;
    w = open_win;
    if (w < 0) return;
    if (c != wins[w].t0 + longint'(wins[w].nsteps) * wins[w].period) return;
    if (wins[w].last >= 0 && wins[w].nsteps - 1 == wins[w].last) begin
      open_win = -1;
    end else if (wins[w].nsteps == wins[w].length) begin
      wins[w].last = wins[w].nsteps - 1;
      open_win = -1;
    end else begin
      create_step(w, c);
    end
  endtask

  task automatic model_window_start(input longint c);
    bit   accept;
    win_t nw;
    if (!start_pin_q) begin
      if (cfg.ws_accept || cfg.ws_refuse) fail("start decided without a strobe one cycle before");
      return;
    end
    accept = (open_win < 0) && !ws_pause && !init_busy && !tag_live(tag_pin_q, c) && !pq_full;
    if (cfg.ws_accept !== accept || cfg.ws_refuse !== !accept)
      fail($sformatf(
           "window_start tag %0d: accept %0b refuse %0b, expected accept %0b", tag_pin_q,
           cfg.ws_accept, cfg.ws_refuse, accept));
    if (stat.win_opened !== accept || stat.win_refused !== !accept) fail("win_opened/win_refused");
    if (!accept) begin
      refused_count++;
      return;
    end
    accepted_count++;
    if (commit_pending) begin
      nw.length = shadow.length;
      nw.period = shadow.period;
      nw.hit_latency = shadow.hit_latency;
      nw.release_delay = shadow.release_delay;
      commit_pending <= 1'b0;
      pq_newest <= pq_newest + 1'b1;
    end else begin
      nw.length = wins[$].length;
      nw.period = wins[$].period;
      nw.hit_latency = wins[$].hit_latency;
      nw.release_delay = wins[$].release_delay;
    end
    nw.t0 = c;
    nw.tag = tag_pin_q;
    nw.seq = wins.size() % 256;
    nw.pq = cfg.ws_pq_idx;
    nw.last = -1;
    nw.eos = 1'b0;
    nw.base_gsn = steps.size();
    nw.nsteps = 0;
    wins.push_back(nw);
    open_win = wins.size() - 1;
    create_step(open_win, c);
  endtask

  task automatic model_eos(input longint c);
    if (!eos_pin_q || open_win < 0) return;
    if (wins[open_win].last >= 0) return;
    wins[open_win].last = wins[open_win].nsteps - 1;
    wins[open_win].eos  = 1'b1;
  endtask

  // ==========================================================================
  // MODEL: TIMER OUTPUTS
  // ==========================================================================
  task automatic check_timer(input longint c);
    int seal_exp;
    int rt_exp;
    if (timer.now !== TimeW'(c)) fail($sformatf("now %0d", timer.now));

    rt_exp = steps.size() - 1;
    if (timer.rt_valid !== (rt_exp >= 0)) fail("rt_valid");
    if (rt_exp >= 0 && timer.rt_gsn !== GsnW'(rt_exp))
      fail($sformatf("rt_gsn %0d expected %0d", timer.rt_gsn, rt_exp));

    seal_exp = 0;
    while (seal_exp < steps.size() && steps[seal_exp].t_seal <= c) seal_exp++;
    if (timer.seal_ptr !== GsnW'(seal_exp))
      fail($sformatf("seal_ptr %0d expected %0d", timer.seal_ptr, seal_exp));

    for (int t = 0; t < NumTags; t++) begin
      int w;
      int last_exp;
      w = -1;
      for (int i = wins.size() - 1; i >= 0; i--) begin
        if (wins[i].tag == t) begin
          w = i;
          break;
        end
      end
      if (w < 0) begin
        if (timer.win_valid[t] !== 1'b0) fail($sformatf("win_valid[%0d] set", t));
        continue;
      end
      last_exp = (w == open_win) ? wins[w].length - 1 : wins[w].last;
      if (timer.win_valid[t] !== 1'b1 || timer.win_base_gsn[t] !== GsnW'(wins[w].base_gsn)
          || timer.win_last_step[t] !== StepW'(last_exp))
        fail($sformatf(
             "tag %0d entry %0b %0d %0d expected base %0d last %0d",
             t,
             timer.win_valid[t],
             timer.win_base_gsn[t],
             timer.win_last_step[t],
             wins[w].base_gsn,
             last_exp
             ));
    end

    if (stat.window_open !== (open_win >= 0)) fail("window_open");
  endtask

  // ==========================================================================
  // MODEL: STEP CONTENT AT THE SEAL
  // ==========================================================================
  task automatic emit_step(input int g);
    int value_sum[int];
    int hits_sum[int];
    pool_entry_t lane_ev[NumLanes][$];
    sample_t list[$];
    for (int p = 0; p < NumPorts; p++) begin
      sample_t seal;
      list.delete();
      for (int ch = p * ChPerPort; ch < (p + 1) * ChPerPort; ch++) begin
        sample_t s;
        if (map[ch] < 0 || quiet_ports[p] || int'($urandom_range(99)) >= density_pct) continue;
        s.kind = SmpData;
        s.gsn = GsnW'(g);
        s.input_idx = InW'(map[ch]);
        s.value = ValW'($urandom_range(value_max, 1));
        s.hits = HitsW'($urandom_range(hits_max, 1));
        list.push_back(s);
        if (!value_sum.exists(map[ch])) begin
          value_sum[map[ch]] = 0;
          hits_sum[map[ch]]  = 0;
        end
        value_sum[map[ch]] += s.value;
        hits_sum[map[ch]] += s.hits;
        steps[g].total_hits += s.hits;
      end
      list.shuffle();
      seal = '0;
      seal.kind = SmpSeal;
      seal.gsn = GsnW'(g);
      seal.hits = HitsW'($urandom_range(3));
      steps[g].masked += seal.hits;
      list.push_back(seal);
      foreach (list[i]) begin
        port_q[p].push_back(list[i]);
        port_due[p].push_back(port_due_cycle(g, p));
      end
    end

    // Expected events: ascending input first, then a stable descending sort by value
    foreach (value_sum[input_idx]) begin
      pool_entry_t e;
      int k;
      k = input_idx / ChPerPort;
      e.input_idx = InW'(input_idx);
      e.value = ValW'((value_sum[input_idx] > 255) ? 255 : value_sum[input_idx]);
      e.hits = HitsW'(hits_sum[input_idx]);
      lane_ev[k].push_back(e);
    end
    for (int k = 0; k < NumLanes; k++) begin
      for (int i = 1; i < lane_ev[k].size(); i++) begin
        for (int j = i; j > 0 && lane_ev[k][j].value > lane_ev[k][j-1].value; j--) begin
          pool_entry_t tmp;
          tmp = lane_ev[k][j];
          lane_ev[k][j] = lane_ev[k][j-1];
          lane_ev[k][j-1] = tmp;
        end
      end
      steps[g].lane_count[k] = lane_ev[k].size();
      steps[g].lane_base[k] = ring_ptr[k];
      ring_ptr[k] = (ring_ptr[k] + lane_ev[k].size()) % PoolDepth;
      foreach (lane_ev[k][i]) expect_pool[k].push_back(lane_ev[k][i]);
    end
  endtask

  // First cycle in which a port may offer its samples of step g
  function automatic longint port_due_cycle(input int g, input int p);
    return early_ports[p] ? steps[g].t_end + early_lag : steps[g].t_seal + flush_lag;
  endfunction

  function automatic longint step_due_cycle(input int g);
    longint due;
    due = port_due_cycle(g, 0);
    for (int p = 1; p < NumPorts; p++) if (port_due_cycle(g, p) < due) due = port_due_cycle(g, p);
    return due;
  endfunction

  task automatic drive_ports();
    for (int p = 0; p < NumPorts; p++) begin
      bit offer;
      if (smp_valid[p] && !smp_ready[p]) begin
        int g;
        g = int'(smp_data[p].gsn);
        if (g >= 2 && cyc - steps[g-2].t_seal > wait_max) wait_max = cyc - steps[g-2].t_seal;
        continue;
      end
      if (smp_valid[p]) begin
        if (smp_data[p].kind == SmpSeal) last_seal[int'(smp_data[p].gsn)] = cyc;
        void'(port_q[p].pop_front());
        void'(port_due[p].pop_front());
      end
      offer = port_q[p].size() > 0 && port_due[p][0] <= cyc + 1;
      if (offer && !(jitter && $urandom_range(9) == 0)) begin
        smp_valid[p] <= 1'b1;
        smp_data[p]  <= port_q[p][0];
      end else begin
        smp_valid[p] <= 1'b0;
        smp_data[p]  <= '0;
      end
    end
  endtask

  // ==========================================================================
  // MODEL: SEQUENCER SIDE
  // ==========================================================================
  function automatic bit strict_now(input longint c);
    for (int g = pop_next; g < steps.size(); g++) begin
      if (!steps[g].strict) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_desc_head(input int g);
    step_t s;
    win_t w;
    desc_t d;
    int total;
    s = steps[g];
    w = wins[s.win];
    d = desc.head;
    total = 0;
    if (d.gsn !== GsnW'(g) || d.win_seq !== WseqW'(w.seq) || d.step !== StepW'(s.step)
        || d.last !== (s.step == w.last) || d.eos !== (s.step == w.last && w.eos)
        || d.pq_idx !== PqW'(w.pq) || d.t_end !== TimeW'(s.t_end)
        || d.t_release !== TimeW'(s.t_release))
      fail($sformatf(
           "descriptor %0d header: gsn %0d seq %0d step %0d last %0b eos %0b t_end %0d rel %0d",
           g,
           d.gsn,
           d.win_seq,
           d.step,
           d.last,
           d.eos,
           d.t_end,
           d.t_release
           ));
    for (int k = 0; k < MaxLanes; k++) begin
      int count_exp;
      int base_exp;
      count_exp = (k < NumLanes) ? s.lane_count[k] : 0;
      base_exp  = (k < NumLanes) ? s.lane_base[k] : 0;
      if (d.lane_count[k] !== PoolCntW'(count_exp) || d.lane_base[k] !== PoolAw'(base_exp))
        fail($sformatf(
             "descriptor %0d lane %0d count %0d base %0d expected %0d %0d",
             g,
             k,
             d.lane_count[k],
             d.lane_base[k],
             count_exp,
             base_exp
             ));
    end
    if (d.total_hits !== HitsW'(s.total_hits) || d.masked_hits !== HitsW'(s.masked))
      fail($sformatf(
           "descriptor %0d hits %0d masked %0d expected %0d %0d",
           g,
           d.total_hits,
           d.masked_hits,
           s.total_hits,
           s.masked
           ));
  endtask

  task automatic run_sequencer(input longint c);
    int released;
    bit reading;

    // Pool data of the reads issued three edges ago, behind the lane's output flop
    for (int k = 0; k < NumLanes; k++) begin
      if (cmp3_valid[k] && rd_data[k] !== cmp3[k])
        fail($sformatf("lane %0d pool entry %h expected %h", k, rd_data[k], cmp3[k]));
      cmp3_valid[k] = cmp2_valid[k];
      cmp3[k] = cmp2[k];
      cmp2_valid[k] = cmp1_valid[k];
      cmp2[k] = cmp1[k];
      cmp1_valid[k] = 1'b0;
    end

    // Release and backlog
    if (desc.valid) begin
      if (desc.head.gsn !== GsnW'(pop_next)) fail($sformatf("head gsn %0d", desc.head.gsn));
      else if (!first_seen.exists(pop_next)) first_seen[pop_next] = c;
      if (pop_next < steps.size() && c < steps[pop_next].t_release)
        fail($sformatf("descriptor %0d valid before its release", pop_next));
    end
    released = 0;
    for (int g = pop_next; g < steps.size() && steps[g].t_release <= c; g++) released++;
    if (strict_now(c)) begin
      if (desc.valid !== (released > 0))
        fail($sformatf("desc.valid %0b with %0d released", desc.valid, released));
      if (desc.backlog !== 6'((released > 0) ? released - 1 : 0))
        fail($sformatf("backlog %0d expected %0d", desc.backlog, (released > 0) ? released - 1 : 0
             ));
    end
    if (stat.backlog !== desc.backlog) fail("stat.backlog");
    if (int'(desc.backlog) > max_backlog) max_backlog = desc.backlog;

    free_valid <= 1'b0;
    rd_en <= '0;
    unique case (seq_state)
      SeqIdle: begin
        if (desc.valid && desc_ready) begin
          seq_gsn = pop_next;
          pop_next++;
          check_desc_head(seq_gsn);
          pop_cycle[seq_gsn] = c;
          if (steps[seq_gsn].strict) begin
            longint expect_first;
            expect_first = steps[seq_gsn].t_release;
            if (pop_cycle.exists(seq_gsn - 1))
              expect_first = max_time(expect_first, pop_cycle[seq_gsn-1] + 1);
            if (first_seen[seq_gsn] != expect_first)
              fail($sformatf(
                   "descriptor %0d released at %0d expected %0d",
                   seq_gsn,
                   first_seen[seq_gsn],
                   expect_first
                   ));
          end
          for (int k = 0; k < NumLanes; k++) begin
            seq_count[k] = steps[seq_gsn].lane_count[k];
            seq_base[k]  = steps[seq_gsn].lane_base[k];
          end
          seq_index = 0;
          seq_state = SeqRead;
          desc_ready <= 1'b0;
        end
      end
      SeqRead: begin
        reading = 1'b0;
        for (int k = 0; k < NumLanes; k++) begin
          if (seq_index < seq_count[k]) begin
            reading = 1'b1;
            rd_en[k]   <= 1'b1;
            rd_addr[k] <= PoolAw'(seq_base[k] + seq_index);
            cmp1_valid[k] = 1'b1;
            cmp1[k] = expect_pool[k].pop_front();
          end
        end
        seq_index++;
        if (!reading) begin
          seq_wait  = seq_delay;
          seq_state = SeqWait;
        end
      end
      SeqWait: begin
        if (seq_wait > 0) begin
          seq_wait--;
        end else begin
          free_valid <= 1'b1;
          for (int k = 0; k < MaxLanes; k++) begin
            free_count[k] <= PoolCntW'((k < NumLanes) ? seq_count[k] : 0);
          end
          seq_state = SeqIdle;
          desc_ready <= 1'b1;
        end
      end
      default: seq_state = SeqIdle;
    endcase
  endtask

  // ==========================================================================
  // MODEL CLOCK
  // ==========================================================================
  task automatic model_reset();
    wins.delete();
    steps.delete();
    open_win  = -1;
    start_pin_q = 1'b0;
    tag_pin_q = 0;
    eos_pin_q = 1'b0;
    seal_next = 0;
    pop_next  = 0;
    seq_gsn   = 0;
    seq_state = SeqIdle;
    pop_cycle.delete();
    first_seen.delete();
    last_seal.delete();
    for (int p = 0; p < NumPorts; p++) begin
      port_q[p].delete();
      port_due[p].delete();
    end
    for (int k = 0; k < NumLanes; k++) begin
      expect_pool[k].delete();
      ring_ptr[k]   = 0;
      cmp1_valid[k] = 1'b0;
      cmp2_valid[k] = 1'b0;
      cmp3_valid[k] = 1'b0;
    end
    smp_valid <= '0;
    rd_en <= '0;
    free_valid <= 1'b0;
    desc_ready <= 1'b1;
    init_busy <= 1'b1;
    commit_pending <= 1'b1;
    pq_newest <= '1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cyc <= 0;
      model_reset();
    end else begin
      cyc <= cyc + 1;
      init_busy <= (cyc + 1 < InitCycles);
      model_boundary(cyc);
      check_timer(cyc);
      model_window_start(cyc);
      model_eos(cyc);
      start_pin_q = window_start;
      tag_pin_q = int'(window_tag);
      eos_pin_q = eos;
      while (seal_next < steps.size()) begin
        if (step_due_cycle(seal_next) > cyc + 1) break;
        emit_step(seal_next);
        seal_next++;
      end
      drive_ports();
      run_sequencer(cyc);
      if (stat.release_miss) miss_count++;
      if (stat.pool_stall) stall_count++;
      if (cyc > Watchdog) begin
        fail("watchdog");
        $display("0 passed, 1 failed");
        $finish;
      end
    end
  end

  // ==========================================================================
  // SAMPLE QUEUE MONITORS
  // ==========================================================================
  localparam int QueueCapacity = cb_bin_pkg::queue_rows(ChPerPort) + cb_bin_pkg::HeadDepth;
  localparam int QueueSteps = cb_bin_pkg::queue_steps(ChPerPort);
  localparam int QueueLimit = QueueSteps * (ChPerPort + 1);

  int     queue_entries                                                                  [NumPorts];
  logic   queue_full                                                                     [NumPorts];
  logic   queue_pop                                                                      [NumPorts];
  logic   queue_row_read                                                                 [NumPorts];
  int     queue_peak                                                                     [NumPorts];
  int     ready_low_cycles;
  int     desc_full_cycles;
  int     restart_max;  // cycles from a pop at a full queue until it takes samples again
  longint full_pop_cycle                                                                 [NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_queue_view
    assign queue_entries[p] = int'(u_dut.u_front.g_queue[p].u_queue.rows_q)
        + int'(u_dut.u_front.g_queue[p].u_queue.read_pending_q)
        + int'(u_dut.u_front.g_queue[p].u_queue.head_count_q);
    assign queue_full[p] = u_dut.u_front.g_queue[p].u_queue.full_q;
    assign queue_pop[p] = u_dut.u_front.g_queue[p].u_queue.pop;
    assign queue_row_read[p] = u_dut.u_front.g_queue[p].u_queue.row_read;
  end

  task automatic clear_queue_stats();
    ready_low_cycles = 0;
    desc_full_cycles = 0;
    restart_max = 0;
    for (int p = 0; p < NumPorts; p++) begin
      queue_peak[p] = 0;
      full_pop_cycle[p] = -1;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_front.u_desc_queue.full) desc_full_cycles++;
      for (int p = 0; p < NumPorts; p++) begin
        if (queue_entries[p] > queue_peak[p]) queue_peak[p] = queue_entries[p];
        if (smp_valid[p] && !smp_ready[p]) ready_low_cycles++;
        if (queue_full[p] && queue_pop[p] && full_pop_cycle[p] < 0) full_pop_cycle[p] = cyc;
        if (!queue_full[p] && full_pop_cycle[p] >= 0) begin
          if (int'(cyc - full_pop_cycle[p]) > restart_max)
            restart_max = int'(cyc - full_pop_cycle[p]);
          full_pop_cycle[p] = -1;
        end
      end
    end
  end

  // ==========================================================================
  // POOL SCOREBOARD
  // ==========================================================================
  // A lane's pool holds the events of whole steps, from the high pass that reserves them until
  // the sequencer frees them. The steps up to the last one taken from the done queues are held,
  // and at most DoneDepth later ones can be, so the lane's count must equal one of those sums.
  // A stall is allowed only while the next step finds no room, and is required once that lasts.
  localparam int DoneDepth = cb_bin_pkg::DoneDepth;
  localparam int StallSettle = 4 * ChPerPort + 40;

  logic [NumLanes-1:0] lane_stall;
  logic [NumLanes-1:0] lane_pop;
  int lane_used[NumLanes];
  int lane_pop_count[NumLanes];

  for (genvar k = 0; k < NumLanes; k++) begin : g_pool_view
    assign lane_stall[k] = u_dut.lane_stall[k];
    assign lane_pop[k] = u_dut.done_valid[k] & u_dut.done_ready[k];
    assign lane_used[k] = int'(u_dut.g_lane[k].u_lane.used_q);
    assign lane_pop_count[k] = int'(u_dut.done_data[k].count);
  end

  int pool_freed = 0;  // steps freed, in GSN order
  int pool_popped = 0;  // steps taken from the done queues
  int pool_held[NumLanes];  // events of the steps from pool_freed to pool_popped
  int lane_last_used[NumLanes];
  int lane_still[NumLanes];  // cycles without a change of the lane's pool state
  int lane_stall_cycles[NumLanes];
  int lane_stall_due[NumLanes];  // cycles in which the model requires a stall
  int lane_stall_peak[NumLanes];  // most events held during a stall
  bit [2:0] lane_reported[NumLanes];
  bit [2:0] lane_failing[NumLanes];

  function automatic int step_events(input int g, input int k);
    return (g >= 0 && g < steps.size()) ? steps[g].lane_count[k] : 0;
  endfunction

  task automatic clear_pool_stats();
    for (int k = 0; k < NumLanes; k++) begin
      lane_stall_cycles[k] = 0;
      lane_stall_due[k] = 0;
      lane_stall_peak[k] = 0;
    end
  endtask

  // A mismatch that persists is counted every cycle and printed once
  task automatic fail_once(input int k, input int kind, input string msg);
    if (lane_reported[k][kind]) errors++;
    else fail(msg);
    lane_failing[k][kind] = 1'b1;
  endtask

  task automatic check_lane_pool(input int k);
    int held;
    int top;
    int last_q;
    bit found;
    bit room_short;
    string sums;
    held  = pool_held[k];
    top   = -1;
    found = 1'b0;
    room_short = 1'b0;
    sums  = "";
    last_q = pool_popped + DoneDepth;
    if (last_q > seal_next) last_q = seal_next;
    for (int q = pool_popped; q <= last_q; q++) begin
      sums = {sums, $sformatf(" %0d", held)};
      if (held == lane_used[k]) begin
        found = 1'b1;
        top = q;
        if (q < seal_next && held + step_events(q, k) > PoolDepth) room_short = 1'b1;
      end
      held += step_events(q, k);
    end

    lane_failing[k] = '0;
    if (lane_used[k] > PoolDepth)
      fail_once(k, 0, $sformatf("lane %0d pool holds %0d events", k, lane_used[k]));
    if (!found)
      fail_once(k, 0, $sformatf(
                "lane %0d pool holds %0d events (free %0d), expected one of%s", k, lane_used[k],
                PoolDepth - lane_used[k], sums));
    if (lane_stall[k] && !room_short)
      fail_once(k, 1, $sformatf("lane %0d stalls with %0d free, next step %0d needs %0d", k,
                                PoolDepth - lane_used[k], top, step_events(top, k)));

    if (lane_used[k] != lane_last_used[k]) lane_still[k] = 0;
    else if (lane_still[k] < StallSettle) lane_still[k]++;
    lane_last_used[k] = lane_used[k];
    if (lane_stall[k]) begin
      lane_stall_cycles[k]++;
      if (lane_used[k] > lane_stall_peak[k]) lane_stall_peak[k] = lane_used[k];
    end

    // Required stall: the newest matching step lacks room, has a done place and is long sealed
    if (found && top < seal_next && top - pool_popped < DoneDepth
        && lane_used[k] + step_events(top, k) > PoolDepth && lane_still[k] >= StallSettle
        && last_seal.exists(top) && cyc - last_seal[top] >= StallSettle) begin
      lane_stall_due[k]++;
      if (!lane_stall[k])
        fail_once(k, 2, $sformatf("lane %0d holds %0d events and does not stall for %0d more",
                                  k, lane_used[k], step_events(top, k)));
    end
    lane_reported[k] = lane_failing[k];
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      pool_freed  = 0;
      pool_popped = 0;
      for (int k = 0; k < NumLanes; k++) begin
        pool_held[k] = 0;
        lane_last_used[k] = 0;
        lane_still[k] = 0;
        lane_reported[k] = '0;
      end
    end else begin
      for (int k = 0; k < NumLanes; k++) check_lane_pool(k);
      if (stat.pool_stall !== |lane_stall)
        fail($sformatf("POOL_STALL %0b with lane stalls %b", stat.pool_stall, lane_stall));

      // Done queues are taken together, in GSN order
      if (lane_pop != '0 && lane_pop != '1)
        fail($sformatf("done queues taken by lanes %b only", lane_pop));
      if (lane_pop[0]) begin
        for (int k = 0; k < NumLanes; k++) begin
          if (lane_pop_count[k] != step_events(pool_popped, k))
            fail($sformatf("lane %0d done entry of step %0d counts %0d, expected %0d", k,
                           pool_popped, lane_pop_count[k], step_events(pool_popped, k)));
          pool_held[k] = pool_held[k] + step_events(pool_popped, k);
        end
        pool_popped = pool_popped + 1;
      end

      if (free_valid) begin
        for (int k = 0; k < NumLanes; k++) begin
          if (int'(free_count[k]) != step_events(pool_freed, k))
            fail($sformatf("testbench frees %0d in lane %0d for step %0d of %0d", free_count[k],
                           k, pool_freed, step_events(pool_freed, k)));
          pool_held[k] = pool_held[k] - step_events(pool_freed, k);
        end
        pool_freed = pool_freed + 1;
      end
    end
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  int tests_passed = 0;
  int tests_failed = 0;
  int phase_errors;
  string phase_name;

  int accepted_before;
  int refused_before;

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic begin_test(input string name);
    phase_name = name;
    phase_errors = errors;
    accepted_before = accepted_count;
    refused_before = refused_count;
  endtask

  // Passes when no check failed and the window counts match (-1 skips a count)
  task automatic end_test(input int accepted_exp = -1, input int refused_exp = -1,
                          input bit ok = 1'b1);
    if (accepted_exp >= 0 && accepted_count - accepted_before != accepted_exp) begin
      ok = 1'b0;
      $display("%s: %0d windows accepted, expected %0d", phase_name,
               accepted_count - accepted_before, accepted_exp);
    end
    if (refused_exp >= 0 && refused_count - refused_before != refused_exp) begin
      ok = 1'b0;
      $display("%s: %0d windows refused, expected %0d", phase_name, refused_count - refused_before,
               refused_exp);
    end
    if (errors == phase_errors && ok) begin
      tests_passed++;
      $display("PASS %s", phase_name);
    end else begin
      tests_failed++;
      $display("FAIL %s", phase_name);
    end
  endtask

  // Between edges cyc is the cycle whose inputs are being set
  task automatic wait_cycle(input longint c);
    if (cyc > c) fail($sformatf("%s: cycle %0d already passed", phase_name, c));
    while (cyc < c) tick();
  endtask

  // Pins driven in cycle c act in c + 1. The tag is inverted as the pins drop, so a start that
  // reads the pin instead of its register takes the wrong tag.
  task automatic drive_pins(input longint c, input bit start, input int tag, input bit end_seq);
    wait_cycle(c);
    window_start = start;
    if (start) window_tag = TagW'(tag);
    eos = end_seq;
    tick();
    window_start = 1'b0;
    window_tag = ~window_tag;
    eos = 1'b0;
  endtask

  // Window with start cycle t0, returning after the start is decided
  task automatic start_window_at(input longint t0, input int tag, input bit with_eos = 1'b0);
    drive_pins(t0 - 1, 1'b1, tag, with_eos);
    tick();
  endtask

  // Start with PAUSE and a full parameter queue set per cycle, bit 0 in the strobe cycle and
  // bit 1 in the start cycle
  task automatic start_with_flags(input longint t0, input int tag, input bit [1:0] pause,
                                  input bit [1:0] full);
    wait_cycle(t0 - 1);
    ws_pause = pause[0];
    pq_full  = full[0];
    drive_pins(t0 - 1, 1'b1, tag, 1'b0);
    ws_pause = pause[1];
    pq_full  = full[1];
    tick();
    ws_pause = 1'b0;
    pq_full  = 1'b0;
  endtask

  // eos that acts in cycle c
  task automatic eos_at(input longint c);
    drive_pins(c - 1, 1'b0, 0, 1'b1);
    tick();
  endtask

  task automatic commit(input int length, input int period, input int latency, input int delay);
    shadow.length = LenW'(length);
    shadow.period = PeriodW'(period);
    shadow.hit_latency = HitLatW'(latency);
    shadow.release_delay = RelDelayW'(delay);
    commit_pending = 1'b1;
    tick();
  endtask

  // Lane pipeline: a step can be released 3n + 14 cycles after its last seal token
  localparam int LanePipe = 14;
  localparam int PortFlushLag = 6;  // seal to first sample in the conditioner

  function automatic bit latency_exact(input int w);
    bit ok;
    ok = 1'b1;
    for (int g = wins[w].base_gsn; g < wins[w].base_gsn + wins[w].nsteps; g++) begin
      int n;
      n = 0;
      for (int k = 0; k < NumLanes; k++) if (steps[g].lane_count[k] > n) n = steps[g].lane_count[k];
      if (first_seen[g] != last_seal[g] + 3 * n + LanePipe) begin
        $display("step %0d: %0d events, released %0d cycles after its last seal", g, n,
                 first_seen[g] - last_seal[g]);
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // End of the window assuming no further eos
  function automatic longint planned_end(input int w);
    if (wins[w].last >= 0) return wins[w].t0 + longint'(wins[w].last + 1) * wins[w].period;
    return wins[w].t0 + longint'(wins[w].length) * wins[w].period;
  endfunction

  task automatic wait_closed();
    while (open_win >= 0) tick();
  endtask

  task automatic drain();
    wait_closed();
    while (pop_next < steps.size() || seq_state != SeqIdle) tick();
    repeat (4) tick();
  endtask

  task automatic identity_map();
    for (int ch = 0; ch < NumCh; ch++) map[ch] = ch;
  endtask

  // ==========================================================================
  // DESCRIPTOR QUEUE CORNERS
  // ==========================================================================
  // Queue cases around the macro heads, counted over the whole run. The model checks the
  // content and release of every popped descriptor, and the bound checker every head.
  localparam int QueueAw = $clog2(DescDepth);
  localparam int InfoAw = $clog2(cb_bin_pkg::InfoDepth);

  int queue_full_held = 0;  // lanes done while the queue is full
  int queue_push_pop = 0;
  int queue_pop_fresh = 0;  // pop of an entry pushed in the cycle before
  int queue_pop_wrap = 0;  // pop of the last row, the next head from the first
  int queue_pop_forward = 0;  // next head written in the cycle before the pop
  int info_pop_wrap = 0;
  int queue_level_max = 0;
  logic queue_pushed_q = 1'b0;
  logic [QueueAw:0] queue_pushed_at_q;

  always @(posedge clk) begin
    if (rst_n) begin
      logic push;
      logic pop;
      logic [QueueAw:0] wr;
      logic [QueueAw:0] rd;
      push = u_dut.u_front.u_desc_queue.push;
      pop  = u_dut.u_front.u_desc_queue.pop;
      wr   = u_dut.u_front.u_desc_queue.wr_q;
      rd   = u_dut.u_front.u_desc_queue.rd_q;
      if (u_dut.u_front.u_desc_queue.full && (&u_dut.u_front.u_desc_queue.done_valid))
        queue_full_held++;
      if (push && pop) queue_push_pop++;
      if (pop && queue_pushed_q && queue_pushed_at_q == rd) queue_pop_fresh++;
      if (pop && rd[QueueAw-1:0] == QueueAw'(DescDepth - 1) && wr - rd > 1) queue_pop_wrap++;
      if (pop && u_dut.u_front.u_desc_queue.last_sel_q) queue_pop_forward++;
      if (u_dut.u_front.u_desc_queue.info_pop &&
          u_dut.u_front.u_desc_queue.info_rd_q[InfoAw-1:0] == '1)
        info_pop_wrap++;
      if (int'(wr - rd) > queue_level_max) queue_level_max = int'(wr - rd);
      queue_pushed_q <= push;
      queue_pushed_at_q <= wr;
    end else begin
      queue_pushed_q <= 1'b0;
    end
  end

  // Empty steps released at once against a sequencer one cycle slower than the step period,
  // so the pop drifts over every cycle of the step and meets the push of the next entry. Then
  // sparse steps against a sequencer three times slower fill the queue.
  task automatic queue_corner_test();
    begin_test("queue_corners");
    strict = 1'b0;
    density_pct = 0;
    seq_delay = 64 - 2;
    // The ports offer their seal tokens without gaps here, because a random gap delays a push
    // and lets the pop fall back into step with it before it has drifted a whole period.
    jitter = 1'b0;
    commit(100, 64, 0, 0);
    start_window_at(cyc + 5, next_tag());
    drain();
    jitter = 1'b1;
    density_pct = 5;
    seq_delay   = 3 * 64;
    commit(72, 64, 0, 320);
    start_window_at(cyc + 5, next_tag());
    while (wins[$].nsteps < 72) tick();
    seq_delay = 2;
    drain();
    strict = 1'b1;
    $display("queue_corners: level %0d, full with lanes done %0d, push and pop %0d",
             queue_level_max, queue_full_held, queue_push_pop);
    $display("queue_corners: fresh pops %0d, forwarded heads %0d, wraps %0d, info wraps %0d",
             queue_pop_fresh, queue_pop_forward, queue_pop_wrap, info_pop_wrap);
    end_test(2, 0,
             queue_level_max == DescDepth && queue_full_held > 0 && queue_push_pop > 0 &&
             queue_pop_fresh > 0 && queue_pop_forward > 0 && queue_pop_wrap > 0 &&
             info_pop_wrap > 0);
  endtask

  // ==========================================================================
  // UNEVEN POOLS
  // ==========================================================================
  localparam int UnevenSteps = PoolDepth / ChPerPort + 12;

  // Stalling lanes must stall with their pool full of dense steps, the others never
  function automatic bit lanes_stalled(input string what, input logic [NumLanes-1:0] expected);
    bit ok;
    ok = 1'b1;
    for (int k = 0; k < NumLanes; k++) begin
      $display("%s: lane %0d stalled %0d cycles, required in %0d, holding up to %0d", what, k,
               lane_stall_cycles[k], lane_stall_due[k], lane_stall_peak[k]);
      if (expected[k])
        ok &= lane_stall_cycles[k] > 0 && lane_stall_due[k] > 0 && lane_stall_peak[k] == PoolDepth;
      else ok &= lane_stall_cycles[k] == 0;
    end
    return ok;
  endfunction

  // A window of 24 dense steps behind a sequencer that takes delay cycles per step, then drained
  task automatic slow_sequencer_window(input int delay);
    seq_delay = delay;
    commit(24, 96, 0, 0);
    start_window_at(cyc + 5, next_tag());
    while (wins[$].nsteps < 24) tick();
    seq_delay = 2;
    drain();
    strict = 1'b1;
  endtask

  // Every channel feeds the last lane, then lane 0, and the other lanes stay empty. A window of
  // more dense steps than a pool holds must run without a stall behind a fast sequencer. Behind
  // a stopped one the dense lane fills its pool with whole steps of ChPerPort events to exactly
  // PoolDepth at full size and must stall for the next step, while the empty lanes never stall.
  // At small size the descriptor queue holds the lanes first, so no lane may stall.
  task automatic pool_uneven_test();
    bit ok;
    int dense;
    logic [NumLanes-1:0] expected;
    begin_test("pool_uneven");
    ok = 1'b1;
    density_pct = 100;
    value_max = 255;
    for (int pass = 0; pass < 2; pass++) begin
      dense = (pass == 0) ? NumLanes - 1 : 0;
      for (int ch = 0; ch < NumCh; ch++) map[ch] = dense * ChPerPort + ch % ChPerPort;

      clear_pool_stats();
      strict = 1'b1;
      seq_delay = 2;
      commit(UnevenSteps, 96, 96, 96 + 4 * ChPerPort + 32);
      start_window_at(cyc + 5, next_tag());
      drain();
      ok &= lanes_stalled($sformatf("pool_uneven lane %0d, fast", dense), '0);

      clear_pool_stats();
      strict = 1'b0;
      slow_sequencer_window(3000);
      expected = '0;
      if (PoolDepth / ChPerPort <= DescDepth) expected[dense] = 1'b1;
      ok &= lanes_stalled($sformatf("pool_uneven lane %0d, stopped", dense), expected);
    end
    identity_map();
    end_test(4, 0, ok);
  endtask

  int free_tag = 0;
  function automatic int next_tag();
    free_tag = (free_tag + 1) % NumTags;
    return free_tag;
  endfunction

  // Smallest release delay for a window after one with HIT_LATENCY 1023, one step apart
  function automatic int release_after_longest(input int steps_between);
    int latency;
    latency = 1023 - 3 * steps_between;
    return latency + 4 * ChPerPort + 32;
  endfunction

  task automatic run_queue_tests();
    int miss_before;
    int w;
    bit ok;

    // Port 0 hits every channel from each step's end while the other ports are quiet and
    // sealed by the timer at HIT_LATENCY 1023 and P = 72, so port 0's queue runs about 13 steps
    // ahead and never refuses a sample.
    begin_test("queue_quiet_port_full_depth");
    identity_map();
    density_pct = 100;
    jitter = 1'b0;
    strict = 1'b1;
    early_ports = NumPorts'(1);
    quiet_ports = ~NumPorts'(1);
    clear_queue_stats();
    commit(24, 72, 1023, 1023 + 4 * ChPerPort + 32);
    start_window_at(cyc + 5, next_tag());
    drain();
    $display("queue_quiet_port_full_depth: peak %0d of %0d, limit %0d, refused cycles %0d",
             queue_peak[0], QueueCapacity, QueueLimit, ready_low_cycles);
    end_test(1, 0,
             ready_low_cycles == 0 && queue_peak[0] <= QueueLimit
             && queue_peak[0] >= QueueLimit - 2 * (ChPerPort + 1));

    // Back-to-back windows: the early port's backlog from HIT_LATENCY 1023 meets a window with
    // HIT_LATENCY 96 whose steps are sealed together with the stragglers of the first. At the
    // HL_eff minimum every release is exact. One cycle below it in a third window after a
    // second backlog, steps are late, counted and still complete.
    begin_test("queue_back_to_back_stragglers");
    quiet_ports = '0;
    density_pct = 60;
    clear_queue_stats();
    miss_before = miss_count;
    commit(20, 72, 1023, release_after_longest(0));
    start_window_at(cyc + 5, next_tag());
    commit(30, 72, 96, release_after_longest(1));
    start_window_at(planned_end(wins.size() - 1), next_tag());
    drain();
    ok = (miss_count == miss_before && ready_low_cycles == 0);
    $display("queue_back_to_back_stragglers: %0d misses at the minimum", miss_count - miss_before);
    strict = 1'b0;
    miss_before = miss_count;
    commit(20, 72, 1023, release_after_longest(0));
    start_window_at(cyc + 5, next_tag());
    commit(30, 72, 96, 96 + 4 * ChPerPort + 32);
    start_window_at(planned_end(wins.size() - 1), next_tag());
    drain();
    strict = 1'b1;
    $display("queue_back_to_back_stragglers: %0d misses below the minimum",
             miss_count - miss_before);
    ok &= (miss_count > miss_before && ready_low_cycles == 0);
    end_test(4, 0, ok);

    // A sequencer that stops holds the lanes (a full pool at full size, a full descriptor queue
    // at small size), every port's queue fills and refuses, and after the restart a queue takes
    // samples again two cycles after the lanes take its head.
    begin_test("queue_full_pool_stall");
    early_ports = '0;
    density_pct = 100;
    seq_delay = 20_000;
    strict = 1'b0;
    clear_queue_stats();
    commit(60, 72, 0, 0);
    start_window_at(cyc + 5, next_tag());
    w = wins.size() - 1;
    while (!(queue_full[0] && wins[w].nsteps >= 50)) tick();
    seq_delay = 2;
    drain();
    strict = 1'b1;
    $display("queue_full_pool_stall: peak %0d of %0d, refused cycles %0d, restart %0d cycles",
             queue_peak[0], QueueCapacity, ready_low_cycles, restart_max);
    end_test(1, 0, queue_peak[0] == QueueCapacity && ready_low_cycles > 0 && restart_max == 2);

    // One-cycle reset in the cycle after a macro read of a queue holding rows, so the read
    // returns in the reset cycle, then a window checked in full
    begin_test("queue_reset_read_in_flight");
    density_pct = 100;
    jitter = 1'b0;
    early_ports = NumPorts'(1);
    quiet_ports = ~NumPorts'(1);
    commit(24, 72, 1023, 1023 + 4 * ChPerPort + 32);
    start_window_at(cyc + 5, next_tag());
    while (!(queue_row_read[0] && queue_entries[0] > 2 * (ChPerPort + 1))) tick();
    tick();
    ok = (u_dut.u_front.g_queue[0].u_queue.read_pending_q == 1'b1);
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    early_ports = '0;
    quiet_ports = '0;
    jitter = 1'b1;
    density_pct = 50;
    shadow.length = 9'd3;
    start_window_at(InitCycles + 4, 9);
    drain();
    end_test(2, 0, ok && wins.size() == 1);
  endtask

  // Port 0 hits every channel from each step's end. The other ports are sealed by the timer at
  // HIT_LATENCY 1023 and P = 72, hit every channel too and present their last seal token of each
  // step ChPerPort + 6 cycles after the timer seal, the latest the conditioner may. The lanes
  // then free port 0's tables as late as they can outside a queue hold. The peak must hold
  // entries of every step that the depth count allows. At full size it stays below the count's
  // 975 entries, because step g + 14 starts to arrive only at T_end(g - 2) + 16 * 72, a few
  // cycles before the tables of g - 2 are free.
  task automatic queue_peak_test();
    localparam int TablesFree = 1023 + 2 * ChPerPort + 24;
    localparam int LastStepStart = (QueueSteps + 1) * 72;
    localparam int PeakBound = (QueueSteps - 1) * (ChPerPort + 1)
        + ((TablesFree > LastStepStart) ? TablesFree - LastStepStart : 0);
    int miss_before;
    int stall_before;
    longint seal_lag;
    int w;
    begin_test("queue_late_ports_peak");
    identity_map();
    density_pct = 100;
    jitter = 1'b0;
    strict = 1'b1;
    early_ports = NumPorts'(1);
    quiet_ports = '0;
    flush_lag = PortFlushLag;
    miss_before = miss_count;
    stall_before = stall_count;
    clear_queue_stats();
    commit(24, 72, 1023, 1023 + 4 * ChPerPort + 32);
    start_window_at(cyc + 5, next_tag());
    w = wins.size() - 1;
    drain();
    flush_lag = 0;
    early_ports = '0;
    jitter = 1'b1;

    seal_lag = 0;
    for (int g = wins[w].base_gsn; g < wins[w].base_gsn + wins[w].nsteps; g++)
      seal_lag = max_time(seal_lag, last_seal[g] - steps[g].t_seal);
    $display("queue_late_ports_peak: peak %0d of %0d, limit %0d, refused cycles %0d",
             queue_peak[0], QueueCapacity, (PeakBound < QueueLimit) ? PeakBound : QueueLimit,
             ready_low_cycles);
    $display("queue_late_ports_peak: last seal token %0d cycles after the timer seal", seal_lag);
    $display("queue_late_ports_peak: pool stall %0d, descriptor queue full %0d, misses %0d",
             stall_count - stall_before, desc_full_cycles, miss_count - miss_before);
    end_test(1, 0,
             ready_low_cycles == 0 && queue_peak[0] <= QueueLimit && queue_peak[0] <= PeakBound
             && queue_peak[0] > (QueueSteps - 1) * (ChPerPort + 1) && seal_lag == ChPerPort + 6
             && stall_count == stall_before && desc_full_cycles == 0 && miss_count == miss_before);
  endtask

  initial begin
    int miss_before;
    int w;
    int base;
    longint t0;
    bit ok;
    void'($urandom(Seed));
    rst_n = 1'b0;
    window_start = 1'b0;
    window_tag = '0;
    eos = 1'b0;
    init_busy = 1'b1;
    ws_pause = 1'b0;
    commit_pending = 1'b1;
    pq_full = 1'b0;
    pq_newest = '1;
    shadow.length = 9'd256;
    shadow.period = 10'd96;
    shadow.hit_latency = 10'd96;
    shadow.release_delay = 12'd768;
    free_valid = 1'b0;
    free_count = '0;
    desc_ready = 1'b1;
    rd_en = '0;
    rd_addr = '0;
    smp_valid = '0;
    for (int p = 0; p < NumPorts; p++) smp_data[p] = '0;
    for (int k = 0; k < NumLanes; k++) ring_ptr[k] = 0;
    identity_map();
    repeat (4) tick();
    rst_n = 1'b1;

    // Refused while the start cycle is in init. Strobes in the last two init cycles start in
    // cycles 127 and 128, so the first is refused and the second opens the first window.
    begin_test("init_refusal");
    commit(4, 96, 96, 768);
    start_window_at(20, 0);
    drive_pins(InitCycles - 2, 1'b1, 0, 1'b0);
    drive_pins(InitCycles - 1, 1'b1, 0, 1'b0);
    tick();
    drain();
    end_test(1, 2, wins.size() == 1 && wins[0].t0 == InitCycles);

    // Back-to-back windows, one started exactly at the end of the previous one
    begin_test("basic_back_to_back");
    start_window_at(cyc + 50, next_tag());
    start_window_at(planned_end(wins.size() - 1), 0);
    w = wins.size() - 1;
    start_window_at(wins[w].t0 + 100, next_tag());
    start_window_at(planned_end(w), next_tag());
    drain();
    end_test(3, 1);

    // Channels ChPerPort-2 .. ChPerPort+1 pooled into one input across two ports
    begin_test("cross_group_map");
    identity_map();
    for (int ch = ChPerPort - 2; ch < ChPerPort + 2; ch++) map[ch] = ChPerPort - 2;
    density_pct = 80;
    value_max   = 90;
    commit(3, 96, 96, 768);
    start_window_at(cyc + 5, next_tag());
    drain();
    end_test(1, 0);

    // Every channel into the inputs of one lane, every channel hit
    begin_test("one_lane_dense");
    for (int ch = 0; ch < NumCh; ch++) map[ch] = (NumLanes / 2) * ChPerPort + ch % ChPerPort;
    density_pct = 100;
    value_max   = 255;
    start_window_at(cyc + 5, next_tag());
    drain();
    end_test(1, 0);

    // Dense step with the identity map, small values for many ties
    begin_test("dense_identity_ties");
    identity_map();
    density_pct = 100;
    value_max = 40;
    hits_max = 1;
    start_window_at(cyc + 5, next_tag());
    drain();
    hits_max  = 3;
    value_max = 255;
    end_test(1, 0);

    // One-step windows back to back while earlier tags are still live. Two pairs of strobes
    // in consecutive cycles: a start refused on a live tag lets the next one be decided on its
    // own, and an accepted start refuses the next because its window is open.
    begin_test("one_step_windows");
    density_pct = 20;
    commit(1, 64, 200, 768);
    start_window_at(cyc + 5, next_tag());
    for (int i = 0; i < 8; i++) begin
      w = wins.size() - 1;
      if (i == 3) begin
        drive_pins(planned_end(w) - 1, 1'b1, wins[w-1].tag, 1'b0);
        drive_pins(planned_end(w), 1'b1, next_tag(), 1'b0);
        tick();
      end else if (i == 5) begin
        drive_pins(planned_end(w) - 1, 1'b1, next_tag(), 1'b0);
        drive_pins(planned_end(w), 1'b1, next_tag(), 1'b0);
        tick();
      end else begin
        start_window_at(planned_end(w), next_tag());
      end
    end
    drain();
    end_test(9, 2, wins[$-4].t0 == wins[$-5].t0 + 65 && wins[$-2].t0 == wins[$-3].t0 + 64);

    // End of sequence with the strobe, in step 0, at a step's last cycle, while closed, in the
    // last programmed step, in the start cycle, in the first cycle of step 1 and in the cycle
    // the window closed, which must not shorten the next window
    begin_test("eos_cases");
    commit(6, 96, 96, 768);
    start_window_at(cyc + 5, next_tag(), 1'b1);
    start_window_at(planned_end(wins.size() - 1) + 3, next_tag());
    eos_at(wins[$].t0 + 10);
    eos_at(planned_end(wins.size() - 1) + 5);
    start_window_at(cyc + 5, next_tag());
    eos_at(wins[$].t0 + 2 * 96 - 1);
    start_window_at(planned_end(wins.size() - 1) + 5, next_tag());
    eos_at(wins[$].t0 + 5 * 96 + 7);

    t0 = planned_end(wins.size() - 1) + 5;
    drive_pins(t0 - 1, 1'b1, next_tag(), 1'b0);
    drive_pins(t0, 1'b0, 0, 1'b1);
    tick();
    start_window_at(planned_end(wins.size() - 1) + 5, next_tag());
    eos_at(wins[$].t0 + 96);
    eos_at(planned_end(wins.size() - 1));
    start_window_at(cyc + 5, next_tag());
    drain();
    ok = (wins[$-6].last == 0 && wins[$-5].last == 0 && wins[$-4].last == 1
          && wins[$-3].last == 5 && wins[$-4].eos && wins[$-3].eos);
    ok &= (wins[$-2].t0 == t0 && wins[$-2].last == 0 && wins[$-2].eos);
    ok &= (wins[$-1].last == 1 && wins[$-1].eos && wins[$].last == 5 && !wins[$].eos);
    end_test(7, 0, ok);

    // Pause and a full parameter queue refuse the strobe
    begin_test("refusals");
    ws_pause = 1'b1;
    start_window_at(cyc + 3, next_tag());
    ws_pause = 1'b0;
    commit(2, 96, 96, 768);
    pq_full = 1'b1;
    start_window_at(cyc + 3, next_tag());
    pq_full = 1'b0;
    start_window_at(cyc + 3, next_tag());
    w = wins.size() - 1;
    start_window_at(cyc + 20, next_tag());
    drain();
    ok = (wins[w].pq != wins[w-1].pq);

    // PAUSE and a full queue refuse only in the start cycle, not in the strobe cycle
    start_with_flags(cyc + 3, next_tag(), 2'b10, 2'b00);
    start_with_flags(cyc + 3, next_tag(), 2'b01, 2'b00);
    drain();
    start_with_flags(cyc + 3, next_tag(), 2'b00, 2'b10);
    start_with_flags(cyc + 3, next_tag(), 2'b00, 2'b01);
    drain();
    end_test(3, 5, ok);

    // A slow sequencer builds a backlog past the shed level
    begin_test("shed_backlog");
    density_pct = 5;
    seq_delay   = 3 * 64;
    commit(40, 64, 0, 320);
    start_window_at(cyc + 5, next_tag());
    while (wins[$].nsteps < 24) tick();
    seq_delay = 2;
    drain();
    end_test(1, 0, max_backlog >= ShedBacklog);

    // A release delay below the minimum counts every step as a miss
    begin_test("release_miss");
    strict = 1'b0;
    density_pct = 50;
    miss_before = miss_count;
    repeat (1200) tick();
    commit(3, 96, 0, 0);
    start_window_at(cyc + 5, next_tag());
    drain();
    end_test(1, 0, miss_count - miss_before == 3 && latency_exact(wins.size() - 1));

    // Dense one-lane steps at exactly the minimum release delay, then one cycle below it
    begin_test("min_release_delay");
    for (int ch = 0; ch < NumCh; ch++) map[ch] = (NumLanes / 2) * ChPerPort + ch % ChPerPort;
    density_pct = 100;
    jitter = 1'b0;
    strict = 1'b1;
    miss_before = miss_count;
    commit(3, 96, 40, 40 + ChPerPort + 3 * ChPerPort + LanePipe);
    start_window_at(cyc + 5, next_tag());
    drain();
    ok = (miss_count == miss_before);
    strict = 1'b0;
    commit(3, 96, 40, 40 + ChPerPort + 3 * ChPerPort + LanePipe - 1);
    start_window_at(cyc + 5, next_tag());
    drain();
    jitter = 1'b1;
    identity_map();
    if (!ok || miss_count - miss_before != 3)
      $display(
          "release misses %0d at the minimum, %0d one below", ok ? 0 : 1, miss_count - miss_before
      );
    void'(latency_exact(wins.size() - 1));
    end_test(2, 0, ok && miss_count - miss_before == 3);

    // Four channels of a port into each input, taken back to back, so that pile-ups hit the
    // entry written one and two samples earlier
    begin_test("pileup_back_to_back");
    for (int ch = 0; ch < NumCh; ch++) map[ch] = ch - ch % 4;
    density_pct = 100;
    jitter = 1'b0;
    value_max = 90;
    commit(3, 96, 96, 768);
    start_window_at(cyc + 5, next_tag());
    drain();
    value_max = 255;
    start_window_at(cyc + 5, next_tag());
    drain();
    jitter = 1'b1;
    identity_map();
    end_test(2, 0);

    // A long release delay followed by a short one clamps several releases to the same cycle
    begin_test("equal_releases");
    density_pct = 30;
    commit(2, 96, 0, 1000);
    start_window_at(cyc + 5, next_tag());
    commit(10, 96, 0, 300);
    start_window_at(planned_end(wins.size() - 1), next_tag());
    drain();
    w  = wins.size() - 1;
    ok = 1'b1;
    for (int g = wins[w].base_gsn + 1; g < wins[w].base_gsn + 7; g++)
    ok &= (steps[g].t_release == steps[g-1].t_release);
    end_test(2, 0, ok);

    // A long hit latency followed by a short one clamps the seals of ten steps to the last seal
    // of the window before, the tenth exactly at it, so the timer seals eleven steps at once
    begin_test("equal_seals");
    density_pct = 30;
    commit(2, 96, 960, 1400);
    start_window_at(cyc + 5, next_tag());
    commit(12, 96, 0, 1400);
    start_window_at(planned_end(wins.size() - 1), next_tag());
    drain();
    w = wins.size() - 1;
    base = wins[w].base_gsn;
    ok = (steps[base+9].t_end == steps[base-1].t_seal);
    ok &= (steps[base+10].t_seal > steps[base+9].t_seal);
    for (int g = base; g < base + 10; g++) ok &= (steps[g].t_seal == steps[g-1].t_seal);
    end_test(2, 0, ok);

    // Port 0 seals every step at its end and offers its samples at the conditioner's pace,
    // while the other ports seal at the timer and flush every channel. The lanes keep port 0's
    // tables of g - 2 until the last seal token of g - 2, and port 0's queue takes its samples
    // of g meanwhile, so no sample is ever held.
    begin_test("table_wait");
    identity_map();
    density_pct = 100;
    jitter = 1'b0;
    flush_lag = PortFlushLag;
    early_lag = PortFlushLag;
    early_ports = NumPorts'(1);
    wait_max = 0;
    commit(8, 96, 300, 600);
    start_window_at(cyc + 5, next_tag());
    drain();
    flush_lag = 0;
    early_lag = 0;
    early_ports = '0;
    jitter = 1'b1;
    $display("table_wait: last held cycle %0d after the timer seal of g - 2, queue peak %0d",
             wait_max, queue_peak[0]);
    end_test(1, 0, wait_max == 0 && queue_peak[0] > 0);

    // A sequencer too slow for dense steps fills the pools
    begin_test("pool_stall");
    clear_pool_stats();
    density_pct = 100;
    slow_sequencer_window(1500);
    // Only the full-size pool holds fewer dense steps than the descriptor queue, so there every
    // lane must stall and at small size none
    ok = stall_count > 0 || PoolDepth / ChPerPort > DescDepth;
    ok &= lanes_stalled("pool_stall", (PoolDepth / ChPerPort > DescDepth) ? '0 : '1);
    end_test(1, 0, ok);

    pool_uneven_test();

    // Reset in the middle of a window with samples and descriptors in flight, then a normal
    // window. A strobe in the last reset cycle is lost, and one in the first cycle after reset
    // starts in init and is refused.
    begin_test("reset_mid_traffic");
    density_pct = 50;
    commit(8, 96, 96, 768);
    start_window_at(cyc + 5, next_tag());
    while (!(wins[$].nsteps == 6 && port_q[0].size() > 0)) tick();
    rst_n = 1'b0;
    repeat (2) tick();
    window_start = 1'b1;
    window_tag = TagW'(7);
    tick();
    rst_n = 1'b1;
    start_window_at(1, 7);
    shadow.length = 9'd2;
    start_window_at(InitCycles + 4, 9);
    drain();
    end_test(2, 1, wins.size() == 1 && wins[0].length == 2);

    // SAMPLE QUEUE TESTS
    run_queue_tests();

    queue_corner_test();

    queue_peak_test();

    $display("max backlog %0d, release misses %0d, pool stall cycles %0d", max_backlog, miss_count,
             stall_count);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
