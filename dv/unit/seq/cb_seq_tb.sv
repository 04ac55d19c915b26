// Unit testbench of the step sequencer with behavioral pools, descriptor queue and cores.
module cb_seq_tb
  import cb_pkg::*;
#(
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    parameter int CoreLanes = CoreLanesFull,
    parameter int Seed = 1
);

  localparam int NumLanes = NumPorts;
  localparam int NumInputs = NumPorts * ChPerPort;
  localparam int NumL1 = NumCores * CoreLanes;
  localparam int NumL2 = NumCores / 2 * CoreLanes;
  localparam bit FullSize = (NumPorts == NumPortsFull) && (ChPerPort == ChPerPortFull)
      && (NumCores == NumCoresFull) && (CoreLanes == CoreLanesFull);

  // ==========================================================================
  // CLOCK, RESET, DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  cb_cfg_if #(.NumCh(NumInputs)) cfg ();
  cb_desc_if desc ();
  cb_pool_rd_if pool[NumLanes] ();
  cb_evbus_if #(
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) bus ();
  cb_readout_if #(.CoreLanes(CoreLanes)) ro ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();

  cb_step_sequencer #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .desc (desc),
      .pool (pool),
      .bus  (bus),
      .ro   (ro),
      .stat (stat)
  );

  assign cfg.init_busy   = 1'b0;
  assign cfg.paused      = 1'b0;
  assign cfg.glob        = '0;
  assign cfg.stuck_clear = '0;

  // ==========================================================================
  // STEP SPECIFICATION
  // ==========================================================================
  class step_spec;
    int unsigned             release_at;
    desc_t                   d;
    pool_entry_t             lane                                                  [NumLanes][$];
    logic        [NumL1-1:0] spk1;
    logic        [NumL1-1:0] spk2;  // upper cores carry noise that must be ignored
  endclass

  typedef struct {
    int unsigned cycle;
    phase_e      phase;
    int unsigned src;
    int unsigned value;
    bit          carry;
  } event_t;

  typedef struct {
    int unsigned cycle;
    phase_e      phase;
    bit          last;
    int unsigned pq;
  } fire_t;

  typedef struct {
    int unsigned cycle;
    int unsigned gsn;
    int unsigned start;
    int unsigned cycles;
    bit          shed;
    int unsigned n_in;
    int unsigned n_s1;
    int unsigned n_s2;
    int unsigned binned;
    int unsigned shed_hits;
    int unsigned dropped;
    int unsigned win_seq;
    int unsigned step;
    bit          last;
    bit          eos;
    int unsigned pq;
    int unsigned t_end;
    int unsigned masked;
    int unsigned free_sum;
  } done_t;

  step_spec    steps                                                 [       $];
  win_params_t pq_cfg                                                [ PqDepth];

  event_t      exp_ev                                                [       $];
  event_t      got_ev                                                [       $];
  fire_t       exp_fire                                              [       $];
  fire_t       got_fire                                              [       $];
  done_t       exp_done                                              [       $];
  done_t       got_done                                              [       $];

  int unsigned cyc;
  int unsigned head_idx;
  int unsigned current;  // step whose spikes the cores model returns
  int unsigned pops;
  int unsigned bad_reads;
  int unsigned idle_activity;
  pool_entry_t pool_mem                                              [NumLanes] [PoolDepth];

  int unsigned tests_passed;
  int unsigned tests_failed;
  int unsigned measured_nominal;
  int unsigned measured_dense;

  for (genvar q = 0; q < PqDepth; q++) begin : g_cfg
    assign cfg.pq[q] = pq_cfg[q];
  end

  // ==========================================================================
  // POOL MODEL
  // ==========================================================================
  // Macro read, then the lane's output flop
  pool_entry_t array_data[NumLanes];

  for (genvar k = 0; k < NumLanes; k++) begin : g_pool
    always @(posedge clk) begin
      if (pool[k].rd_en) array_data[k] <= pool_mem[k][pool[k].rd_addr];
      pool[k].rd_data <= array_data[k];
    end
  end

  // ==========================================================================
  // DESCRIPTOR QUEUE, CORE MODEL AND MONITOR
  // ==========================================================================
  // A step is written into the pools when it becomes the head, over entries already read
  function automatic void write_pool(int unsigned idx);
    for (int k = 0; k < NumLanes; k++) begin
      pool_entry_t lane_list[$];
      lane_list = steps[idx].lane[k];
      foreach (lane_list[i]) begin
        pool_mem[k][(int'(steps[idx].d.lane_base[k])+i)%PoolDepth] = lane_list[i];
      end
    end
  endfunction

  function automatic void drive_desc(int unsigned next_cycle);
    int unsigned backlog;
    backlog = 0;
    if (head_idx < steps.size()) write_pool(head_idx);
    if (head_idx < steps.size() && steps[head_idx].release_at <= next_cycle) begin
      desc.valid <= 1'b1;
      desc.head  <= steps[head_idx].d;
      for (int unsigned h = head_idx + 1; h < steps.size(); h++) begin
        if (steps[h].release_at <= next_cycle) backlog++;
      end
    end else begin
      desc.valid <= 1'b0;
      desc.head  <= '0;
    end
    desc.backlog <= 6'(backlog > 63 ? 63 : backlog);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cyc <= 0;
      head_idx = 0;
      pops     = 0;
      drive_desc(0);
      bus.spk_bits <= '0;
    end else begin
      // monitor, values of cycle cyc
      if (bus.ev_valid) begin
        got_ev.push_back('{cyc, bus.ev_phase, bus.ev_src, bus.ev_value, bus.ev_carry});
      end
      if (bus.fire_valid) begin
        got_fire.push_back('{cyc, bus.fire_phase, bus.fire_last, bus.fire_pq});
      end
      if (!stat.seq_busy && (bus.ev_valid || bus.fire_valid)) idle_activity++;
      if (stat.step_done) begin
        done_t got;
        got.cycle     = cyc;
        got.gsn       = dut.step_q.gsn;
        got.start     = dut.start_q;
        got.cycles    = dut.cycles_q;
        got.shed      = dut.shed_q;
        got.n_in      = dut.n_in_q;
        got.n_s1      = dut.n_s1_q;
        got.n_s2      = dut.n_s2_q;
        got.binned    = stat.binned_hits;
        got.shed_hits = stat.shed_hits;
        got.dropped   = stat.spikes_dropped;
        got.win_seq   = ro.win_seq;
        got.step      = ro.step;
        got.last      = ro.last;
        got.eos       = ro.eos;
        got.pq        = ro.pq_idx;
        got.t_end     = ro.t_end;
        got.masked    = ro.masked_hits;
        got.free_sum  = 0;
        if (!desc.free_valid || !dut.step_end || stat.step_cycles != dut.cycles_q
            || stat.shed_step != dut.shed_q || ro.shed_mode != dut.shed_q
            || ro.shed_hits != stat.shed_hits) begin
          got.free_sum = 32'hdead;
        end else begin
          for (int k = 0; k < MaxLanes; k++) got.free_sum += desc.free_count[k] << (8 * k);
        end
        got_done.push_back(got);
      end

      // cores register their spike rows at the end of each compare
      if (bus.fire_valid && current < steps.size()) begin
        unique case (bus.fire_phase)
          PhaseL1: bus.spk_bits <= steps[current].spk1;
          PhaseL2: bus.spk_bits <= steps[current].spk2;
          default: bus.spk_bits <= NumL1'({$urandom, $urandom, $urandom, $urandom});
        endcase
      end

      check_reads();
      if (desc.valid && desc.ready) begin
        current = head_idx;
        head_idx++;
        pops++;
      end
      cyc <= cyc + 1;
      drive_desc(cyc + 1);
    end
  end

  logic [NumLanes-1:0]             rd_en_seen;
  logic [NumLanes-1:0][PoolAw-1:0] rd_addr_seen;

  for (genvar k = 0; k < NumLanes; k++) begin : g_read_seen
    assign rd_en_seen[k]   = pool[k].rd_en;
    assign rd_addr_seen[k] = pool[k].rd_addr;
  end

  // Pool reads must stay inside the step being read
  function automatic void check_reads();
    for (int k = 0; k < NumLanes; k++) begin
      if (rd_en_seen[k]) begin
        int unsigned idx;
        idx = (desc.valid && desc.ready) ? head_idx : current;
        if (idx >= steps.size()) begin
          bad_reads++;
        end else begin
          int unsigned offset;
          offset = (int'(rd_addr_seen[k]) - int'(steps[idx].d.lane_base[k])) & (PoolDepth - 1);
          if (offset >= steps[idx].lane[k].size()) bad_reads++;
        end
      end
    end
  endfunction

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================
  function automatic int unsigned count_ones(logic [NumL1-1:0] row);
    int unsigned n = 0;
    for (int i = 0; i < NumL1; i++) n += row[i];
    return n;
  endfunction

  function automatic void build_expected();
    int unsigned step_end_prev = 0;
    exp_ev.delete();
    exp_fire.delete();
    exp_done.delete();
    for (int unsigned g = 0; g < steps.size(); g++) begin
      step_spec    sp;
      win_params_t par;
      int unsigned s;
      int unsigned waiting;
      bit          shed;
      int unsigned total;
      int unsigned n_in, n_s1, n_s2, ones1, ones2, d, binned;
      int unsigned             key  [$];
      logic        [NumL1-1:0] row2;
      done_t                   res;

      sp      = steps[g];
      par     = pq_cfg[sp.d.pq_idx];
      waiting = 0;
      key.delete();
      s = (sp.release_at > step_end_prev) ? sp.release_at : step_end_prev;
      for (int unsigned h = g + 1; h < steps.size(); h++) begin
        if (steps[h].release_at <= s) waiting++;
      end
      shed = waiting >= ShedBacklog;

      // Merged order: value descending, then lane, then position in the lane
      for (int k = 0; k < NumLanes; k++) begin
        for (int i = 0; i < sp.lane[k].size(); i++) begin
          key.push_back(((255 - sp.lane[k][i].value) << 16) | (k << 8) | i);
        end
      end
      key.sort();
      total = key.size();
      n_in  = (shed && total > par.shed_inputs) ? par.shed_inputs : total;

      ones1 = count_ones(sp.spk1);
      n_s1  = (shed && ones1 > par.shed_spikes1) ? par.shed_spikes1 : ones1;
      row2  = '0;
      for (int i = 0; i < NumL2; i++) row2[i] = sp.spk2[i];
      ones2  = count_ones(row2);
      n_s2   = (shed && ones2 > par.shed_spikes2) ? par.shed_spikes2 : ones2;
      d      = StepOverhead + n_in + n_s1 + n_s2;

      binned = 0;
      for (int unsigned i = 0; i < n_in; i++) begin
        int unsigned k;
        int unsigned position;
        pool_entry_t lane_list[$];
        pool_entry_t e;
        // Indexing the class's array of queues directly reads zero here, so copy the lane
        k         = (key[i] >> 8) & 8'hff;
        position  = key[i] & 8'hff;
        lane_list = sp.lane[k];
        e         = lane_list[position];
        binned += e.hits;
        exp_ev.push_back('{s + 3 + i, PhaseL1, e.input_idx, e.value, 1'b0});
      end
      exp_fire.push_back('{s + n_in + 6, PhaseL1, sp.d.last, sp.d.pq_idx});
      begin
        int unsigned j;
        j = 0;
        for (int i = 0; i < NumL1 && j < n_s1; i++) begin
          if (sp.spk1[i]) begin
            exp_ev.push_back('{s + n_in + 8 + j, PhaseL2, i, 0, 1'b0});
            j++;
          end
        end
      end
      exp_fire.push_back('{s + n_in + n_s1 + 11, PhaseL2, sp.d.last, sp.d.pq_idx});
      begin
        int unsigned j;
        j = 0;
        for (int i = 0; i < NumL2 && j < n_s2; i++) begin
          if (row2[i]) begin
            exp_ev.push_back('{s + n_in + n_s1 + 13 + j, PhaseRo, i, 0, par.recur_en && !sp.d.last
                             });
            j++;
          end
        end
      end
      exp_fire.push_back('{s + d - 2, PhaseRo, sp.d.last, sp.d.pq_idx});

      res.cycle     = s + d - 1;
      res.gsn       = sp.d.gsn;
      res.start     = s;
      res.cycles    = d;
      res.shed      = shed;
      res.n_in      = n_in;
      res.n_s1      = n_s1;
      res.n_s2      = n_s2;
      res.binned    = binned;
      res.shed_hits = sp.d.total_hits - binned;
      res.dropped   = ones1 - n_s1 + ones2 - n_s2;
      res.win_seq   = sp.d.win_seq;
      res.step      = sp.d.step;
      res.last      = sp.d.last;
      res.eos       = sp.d.eos;
      res.pq        = sp.d.pq_idx;
      res.t_end     = sp.d.t_end;
      res.masked    = sp.d.masked_hits;
      res.free_sum  = 0;
      for (int k = 0; k < NumLanes; k++) res.free_sum += sp.lane[k].size() << (8 * k);
      exp_done.push_back(res);
      step_end_prev = s + d;
    end
  endfunction

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  int unsigned next_base[NumLanes];
  int unsigned next_gsn;

  function automatic logic [NumL1-1:0] pick_bits(int unsigned width, int unsigned ones);
    logic [NumL1-1:0] row = '0;
    int unsigned placed = 0;
    if (ones > width) ones = width;
    while (placed < ones) begin
      int unsigned i;
      i = $urandom_range(width - 1, 0);
      if (!row[i]) begin
        row[i] = 1'b1;
        placed++;
      end
    end
    return row;
  endfunction

  // One step with the given counts per lane, where a narrow value span forces ties
  function automatic step_spec make_step(int unsigned release_at, int unsigned per_lane[NumLanes],
                                         int unsigned s1, int unsigned s2, int unsigned pq,
                                         bit last, int unsigned value_span);
    step_spec sp = new();
    int unsigned total_hits = 0;
    sp.release_at = release_at;
    sp.d = '0;
    for (int k = 0; k < NumLanes; k++) begin
      bit used[];
      int unsigned n;
      used = new[ChPerPort];
      n = per_lane[k] > ChPerPort ? ChPerPort : per_lane[k];
      while (sp.lane[k].size() < n) begin
        int unsigned in;
        in = $urandom_range(ChPerPort - 1, 0);
        if (!used[in]) begin
          pool_entry_t e;
          used[in]    = 1'b1;
          e.input_idx = InW'(k * ChPerPort + in);
          e.value     = ValW'(255 - $urandom_range(value_span - 1, 0));
          e.hits      = HitsW'($urandom_range(9, 1));
          total_hits += e.hits;
          sp.lane[k].push_back(e);
        end
      end
      // lanes write their lists in descending value, equal values by input
      sp.lane[k].sort() with ((255 - item.value) * 256 + item.input_idx);
      sp.d.lane_base[k] = PoolAw'(next_base[k]);
      sp.d.lane_count[k] = PoolCntW'(n);
      next_base[k] = (next_base[k] + n) % PoolDepth;
    end
    sp.d.gsn        = GsnW'(next_gsn);
    sp.d.win_seq    = WseqW'(next_gsn / 5);
    sp.d.step       = StepW'(next_gsn % 5);
    sp.d.last       = last;
    sp.d.eos        = last && $urandom_range(1, 0);
    sp.d.pq_idx     = PqW'(pq);
    sp.d.t_end      = TimeW'(release_at + 1000);
    sp.d.t_release  = TimeW'(release_at);
    sp.d.total_hits = HitsW'(total_hits);
    sp.spk1         = pick_bits(NumL1, s1);
    sp.spk2         = pick_bits(NumL2, s2);
    for (int i = NumL2; i < NumL1; i++) sp.spk2[i] = $urandom_range(1, 0);
    next_gsn++;
    return sp;
  endfunction

  function automatic void spread(int unsigned total, output int unsigned per_lane[NumLanes]);
    for (int k = 0; k < NumLanes; k++) per_lane[k] = total / NumLanes;
    for (int k = 0; k < total % NumLanes; k++) per_lane[k]++;
  endfunction

  function automatic win_params_t default_params();
    win_params_t p = '0;
    p.recur_en     = 1'b1;
    p.shed_inputs  = 9'd40;
    p.shed_spikes1 = 8'd16;
    p.shed_spikes2 = 7'd8;
    if (!FullSize) begin
      p.shed_inputs  = 9'd6;
      p.shed_spikes1 = 8'd3;
      p.shed_spikes2 = 7'd2;
    end
    return p;
  endfunction

  function automatic void new_test();
    steps.delete();
    got_ev.delete();
    got_fire.delete();
    got_done.delete();
    bad_reads     = 0;
    idle_activity = 0;
    next_gsn      = $urandom_range(65535, 0);
    for (int k = 0; k < NumLanes; k++) next_base[k] = $urandom_range(PoolDepth - 1, 0);
    for (int q = 0; q < PqDepth; q++) pq_cfg[q] = default_params();
  endfunction

  // ==========================================================================
  // RUN AND COMPARE
  // ==========================================================================
  task automatic pulse_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic run_and_check(string name);
    int unsigned errors = 0;
    int unsigned limit;
    int unsigned shed_steps = 0;
    int unsigned checker_before = dut.u_seq_chk.failures;
    build_expected();
    limit = 0;
    if (exp_done.size() != 0) limit = exp_done[exp_done.size()-1].cycle;
    limit += 200;

    pulse_reset();
    got_ev.delete();
    got_fire.delete();
    got_done.delete();
    bad_reads     = 0;
    idle_activity = 0;
    while (cyc < limit) @(posedge clk);

    if (got_ev.size() != exp_ev.size()) begin
      $display("  %s: %0d events, expected %0d", name, got_ev.size(), exp_ev.size());
      errors++;
    end
    for (int i = 0; i < exp_ev.size() && i < got_ev.size(); i++) begin
      if (got_ev[i] != exp_ev[i]) begin
        if (errors < 8) begin
          $display("  %s: event %0d got cycle %0d %s src %0d value %0d carry %0d,", name, i,
                   got_ev[i].cycle, got_ev[i].phase.name(), got_ev[i].src, got_ev[i].value,
                   got_ev[i].carry);
          $display("      expected cycle %0d %s src %0d value %0d carry %0d", exp_ev[i].cycle,
                   exp_ev[i].phase.name(), exp_ev[i].src, exp_ev[i].value, exp_ev[i].carry);
        end
        errors++;
      end
    end
    if (got_fire.size() != exp_fire.size()) begin
      $display("  %s: %0d compares, expected %0d", name, got_fire.size(), exp_fire.size());
      errors++;
    end
    for (int i = 0; i < exp_fire.size() && i < got_fire.size(); i++) begin
      if (got_fire[i] != exp_fire[i]) begin
        if (errors < 8) begin
          $display("  %s: compare %0d got cycle %0d %s last %0d pq %0d, expected %0d %s %0d %0d",
                   name, i, got_fire[i].cycle, got_fire[i].phase.name(), got_fire[i].last,
                   got_fire[i].pq, exp_fire[i].cycle, exp_fire[i].phase.name(), exp_fire[i].last,
                   exp_fire[i].pq);
        end
        errors++;
      end
    end
    if (got_done.size() != exp_done.size()) begin
      $display("  %s: %0d steps done, expected %0d", name, got_done.size(), exp_done.size());
      errors++;
    end
    for (int i = 0; i < exp_done.size() && i < got_done.size(); i++) begin
      if (got_done[i] != exp_done[i]) begin
        if (errors < 8) begin
          $display("  %s: step %0d got %p", name, i, got_done[i]);
          $display("      expected %p", exp_done[i]);
        end
        errors++;
      end
    end
    if (bad_reads != 0) begin
      $display("  %s: %0d pool reads outside the step", name, bad_reads);
      errors++;
    end
    if (idle_activity != 0) begin
      $display("  %s: %0d bus cycles while idle", name, idle_activity);
      errors++;
    end
    if (dut.u_seq_chk.failures != checker_before) begin
      $display("  %s: %0d assertion failures", name, dut.u_seq_chk.failures - checker_before);
      errors++;
    end

    if (errors == 0) begin
      tests_passed++;
      foreach (exp_done[i]) shed_steps += exp_done[i].shed;
      $display("PASS %s (%0d steps, %0d shed)", name, exp_done.size(), shed_steps);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  int unsigned nominal_in;
  int unsigned nominal_s1;
  int unsigned nominal_s2;

  task automatic test_nominal();
    int unsigned per_lane[NumLanes];
    new_test();
    spread(nominal_in, per_lane);
    steps.push_back(make_step(5, per_lane, nominal_s1, nominal_s2, 0, 1'b0, 256));
    run_and_check("nominal step");
    if (got_done.size() == 1) measured_nominal = got_done[0].cycles;
  endtask

  task automatic test_dense();
    int unsigned per_lane[NumLanes];
    new_test();
    spread(NumInputs, per_lane);
    steps.push_back(make_step(0, per_lane, NumL1, NumL2, 1, 1'b0, 256));
    run_and_check("dense step");
    if (got_done.size() == 1) measured_dense = got_done[0].cycles;
  endtask

  task automatic test_empty();
    int unsigned per_lane[NumLanes];
    new_test();
    spread(0, per_lane);
    for (int i = 0; i < 4; i++) begin
      steps.push_back(make_step(0, per_lane, 0, 0, i, i == 3, 256));
    end
    steps.push_back(make_step(200, per_lane, 0, 0, 0, 1'b1, 256));
    run_and_check("empty steps");
  endtask

  task automatic test_back_to_back();
    int unsigned per_lane[NumLanes];
    new_test();
    for (int i = 0; i < 7; i++) begin
      spread(nominal_in, per_lane);
      steps.push_back(make_step(2, per_lane, nominal_s1, nominal_s2, i % PqDepth, i == 6, 256));
    end
    pq_cfg[1].recur_en = 1'b0;
    run_and_check("back-to-back steps");
  endtask

  task automatic test_idle_gaps();
    int unsigned per_lane[NumLanes];
    new_test();
    for (int i = 0; i < 6; i++) begin
      spread($urandom_range(NumInputs, 0), per_lane);
      steps.push_back(make_step(
                      i * 150 + $urandom_range(
                          20, 0
                      ),
                      per_lane,
                      $urandom_range(
                          NumL1, 0
                      ),
                      $urandom_range(
                          NumL2, 0
                      ),
                      0,
                      1'b0,
                      256
                      ));
    end
    run_and_check("idle gaps");
  endtask

  task automatic test_ties();
    int unsigned per_lane[NumLanes];
    new_test();
    for (int i = 0; i < 5; i++) begin
      for (int k = 0; k < NumLanes; k++) per_lane[k] = $urandom_range(ChPerPort, 0);
      steps.push_back(make_step(i * 5, per_lane, 2, 1, 0, 1'b0, 3));
    end
    // a shed cut among equal values
    for (int i = 0; i < 10; i++) begin
      spread(NumInputs, per_lane);
      steps.push_back(make_step(1000, per_lane, 3, 2, 2, 1'b0, 2));
    end
    run_and_check("value ties");
  endtask

  task automatic test_shed();
    int unsigned per_lane[NumLanes];
    new_test();
    // twelve dense steps released together, the first four start with eight or more waiting
    for (int i = 0; i < 12; i++) begin
      spread(NumInputs, per_lane);
      steps.push_back(make_step(10, per_lane, NumL1, NumL2, i % 3, i == 11, 256));
    end
    pq_cfg[1].shed_inputs  = '0;
    pq_cfg[1].shed_spikes1 = '0;
    pq_cfg[1].shed_spikes2 = '0;
    pq_cfg[2].shed_inputs  = 9'(NumInputs);
    pq_cfg[2].shed_spikes1 = 8'(NumL1);
    pq_cfg[2].shed_spikes2 = 7'(NumL2);
    run_and_check("shed caps");
  endtask

  task automatic test_random(int unsigned count);
    int unsigned per_lane[NumLanes];
    int unsigned release_at = 0;
    int unsigned typical = StepOverhead + NumInputs / 8 + NumL1 / 4 + NumL2 / 4;
    new_test();
    for (int q = 0; q < PqDepth; q++) begin
      pq_cfg[q].recur_en     = $urandom_range(1, 0);
      pq_cfg[q].shed_inputs  = 9'($urandom_range(NumInputs, 0));
      pq_cfg[q].shed_spikes1 = 8'($urandom_range(NumL1, 0));
      pq_cfg[q].shed_spikes2 = 7'($urandom_range(NumL2, 0));
    end
    for (int i = 0; i < count; i++) begin
      for (int k = 0; k < NumLanes; k++) per_lane[k] = $urandom_range(ChPerPort, 0) / 4;
      if ($urandom_range(7, 0) == 0) spread(NumInputs, per_lane);
      // bursts build a backlog, longer gaps drain it
      release_at += $urandom_range(
          3, 0
      ) == 0 ? $urandom_range(
          2, 0
      ) : $urandom_range(
          2 * typical, 0
      );
      steps.push_back(make_step(
                      release_at,
                      per_lane,
                      $urandom_range(
                          NumL1, 0
                      ) / 2,
                      $urandom_range(
                          NumL2, 0
                      ) / 2,
                      $urandom_range(
                          PqDepth - 1, 0
                      ),
                      $urandom_range(
                          4, 0
                      ) == 0,
                      1 + $urandom_range(
                          255, 0)
                      ));
    end
    run_and_check($sformatf("random traffic, %0d steps", count));
  endtask

  // A dense step left running for the given cycles, until the reset of the next run
  task automatic start_dense_step(int unsigned cycles);
    int unsigned per_lane[NumLanes];
    new_test();
    spread(NumInputs, per_lane);
    steps.push_back(make_step(0, per_lane, NumL1, NumL2, 0, 1'b0, 256));
    pulse_reset();
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // The reset at the start of the second run lands in the first phase of a dense step
  task automatic test_reset_mid_step();
    int unsigned per_lane[NumLanes];
    start_dense_step(NumInputs / 2 + 5);

    new_test();
    for (int i = 0; i < 4; i++) begin
      spread(nominal_in, per_lane);
      steps.push_back(make_step(i, per_lane, nominal_s1, nominal_s2, i, i == 3, 256));
    end
    run_and_check("steps after a reset in mid-step");
  endtask

  // Isolated steps with at most three entries per lane, so every head lands straight into the
  // merge in the cycles after the pop
  task automatic test_heads_after_pop();
    int unsigned per_lane[NumLanes];
    new_test();
    for (int i = 0; i < 8; i++) begin
      for (int k = 0; k < NumLanes; k++) per_lane[k] = $urandom_range(3, i == 0 ? 1 : 0);
      steps.push_back(make_step(i * 120 + 7, per_lane, 1, 1, 0, 1'b0, 256));
    end
    run_and_check("heads after a pop");
  endtask

  task automatic test_one_event_lanes();
    int unsigned per_lane[NumLanes];
    new_test();
    for (int i = 0; i < 6; i++) begin
      for (int k = 0; k < NumLanes; k++) per_lane[k] = 1;
      steps.push_back(make_step(3, per_lane, 0, 0, 0, 1'b0, 256));
    end
    for (int i = 0; i < 10; i++) begin
      for (int k = 0; k < NumLanes; k++) per_lane[k] = $urandom_range(1, 0);
      if (i % 3 == 2) spread(0, per_lane);
      steps.push_back(make_step(3, per_lane, $urandom_range(2, 0), $urandom_range(1, 0), 0,
                                i == 9, i % 2 ? 256 : 2));
    end
    run_and_check("back-to-back one-event and empty lanes");
  endtask

  // Lists start near the top of the pool so that reads pass from the last entry to the first
  task automatic test_pool_wrap();
    int unsigned per_lane[NumLanes];
    new_test();
    for (int k = 0; k < NumLanes; k++) next_base[k] = PoolDepth - 1 - k;
    for (int i = 0; i < 4; i++) begin
      for (int k = 0; k < NumLanes; k++) per_lane[k] = $urandom_range(5, 1);
      steps.push_back(make_step(2, per_lane, 1, 1, 0, 1'b0, 256));
    end
    for (int k = 0; k < NumLanes; k++) next_base[k] = PoolDepth - 2;
    for (int k = 0; k < NumLanes; k++) per_lane[k] = 2;
    steps.push_back(make_step(40, per_lane, 0, 0, 0, 1'b0, 256));
    spread(NumInputs, per_lane);
    steps.push_back(make_step(41, per_lane, 2, 1, 0, 1'b1, 4));
    run_and_check("pool reads across the last entry");
  endtask

  // Caps of one to three inputs cut the merge while later entries are still landing
  task automatic test_shed_cut();
    int unsigned per_lane[NumLanes];
    new_test();
    for (int i = 0; i < 12; i++) begin
      spread(NumInputs, per_lane);
      steps.push_back(make_step(10, per_lane, 2, 1, i % 3, i == 11, i % 2 ? 256 : 2));
    end
    pq_cfg[0].shed_inputs = 9'd1;
    pq_cfg[1].shed_inputs = 9'd2;
    pq_cfg[2].shed_inputs = 9'd3;
    run_and_check("shed caps cutting the merge");
  endtask

  // Each release falls on the end of the step before, one cycle after it, or into idle time
  task automatic test_release_on_end();
    int unsigned per_lane[NumLanes];
    int unsigned release_at = 4;
    new_test();
    for (int i = 0; i < 9; i++) begin
      for (int k = 0; k < NumLanes; k++) per_lane[k] = $urandom_range(4, 0);
      steps.push_back(make_step(release_at, per_lane, $urandom_range(3, 0), $urandom_range(2, 0),
                                0, 1'b0, 256));
      build_expected();
      release_at = exp_done[exp_done.size()-1].cycle + 1 + (i % 3);
    end
    run_and_check("releases on the step end");
  endtask

  // Reset while the first pool reads of a step are in the macro or landing
  task automatic test_reset_after_pop(int unsigned delay);
    int unsigned per_lane[NumLanes];
    start_dense_step(delay);

    new_test();
    for (int i = 0; i < 3; i++) begin
      for (int k = 0; k < NumLanes; k++) per_lane[k] = $urandom_range(2, 0);
      steps.push_back(make_step(i, per_lane, 1, 1, 0, i == 2, 256));
    end
    run_and_check($sformatf("reset %0d cycles after a pop", delay));
  endtask

  initial begin
    int unsigned seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d", seed);
    tests_passed = 0;
    tests_failed = 0;
    current      = 0;
    nominal_in   = FullSize ? 48 : NumInputs / 2;
    nominal_s1   = FullSize ? 16 : NumL1 / 2;
    nominal_s2   = FullSize ? 8 : NumL2 / 2;
    for (int q = 0; q < PqDepth; q++) pq_cfg[q] = default_params();

    test_nominal();
    test_dense();
    test_empty();
    test_back_to_back();
    test_idle_gaps();
    test_ties();
    test_shed();
    test_reset_mid_step();
    test_heads_after_pop();
    test_one_event_lanes();
    test_pool_wrap();
    test_shed_cut();
    test_release_on_end();
    for (int delay = 1; delay <= 3; delay++) test_reset_after_pop(delay);
    test_nominal();
    for (int i = 0; i < 4; i++) test_random(40);

    $display("measured step cycles: nominal (%0d, %0d, %0d) D = %0d, dense (%0d, %0d, %0d) D = %0d",
             nominal_in, nominal_s1, nominal_s2, measured_nominal, NumInputs, NumL1, NumL2,
             measured_dense);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
