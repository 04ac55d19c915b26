// Unit testbench of the cores against an arithmetic model of the neuron and synapse semantics.
module tb_core;
  import cb_pkg::*;

`ifdef CB_SMALL
  localparam int NumPorts = 2;
  localparam int ChPerPort = 8;
  localparam int NumCores = 2;
  localparam int CoreLanes = 4;
`else
  localparam int NumPorts = NumPortsFull;
  localparam int ChPerPort = ChPerPortFull;
  localparam int NumCores = NumCoresFull;
  localparam int CoreLanes = CoreLanesFull;
`endif

  localparam int NumInputs = NumPorts * ChPerPort;
  localparam int L1Neurons = NumCores * CoreLanes;
  localparam int L2Neurons = NumCores / 2 * CoreLanes;
  localparam int Classes = CoreLanes;
  localparam int RoCore = NumCores / 2;
  localparam int NumTargets = NumPorts + NumCores;
  localparam int W2Base = NumInputs;
  localparam int WrecBase = NumInputs + L1Neurons;
  localparam int W3Base = NumInputs;
  localparam int MaxRows = 512;
  localparam int HalfLanes = 8;

  typedef logic [CoreLanes-1:0][MemW-1:0] row_t;
  typedef logic [CoreLanes-1:0] spikes_t;

  typedef struct {
    layer_e  layer;
    spikes_t spikes;
  } fire_exp_t;

  typedef struct {
    layer_e layer;
    row_t   row;
  } wb_exp_t;

  typedef struct {
    row_t    v;
    spikes_t spikes;
  } ro_exp_t;

  // ==========================================================================
  // CLOCK, RESET, BOOKKEEPING
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   passed = 0;
  int   cycles = 0;
  int   spikes1 = 0;
  int   spikes2 = 0;

  always @(posedge clk) cycles++;
  int failed = 0;

  always #5 clk = ~clk;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // ==========================================================================
  // INTERFACES AND DEVICE
  // ==========================================================================
  cb_cfg_if #(.NumCh(NumInputs)) cfg ();
  cb_tbl_if #(.NumTargets(NumTargets)) tbl ();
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

  logic        init_busy = 1'b0;
  logic        paused = 1'b1;
  logic        scrub_en = 1'b0;
  win_params_t pq_tb            [PqDepth];

  assign cfg.init_busy = init_busy;
  assign cfg.paused = paused;
  assign cfg.stuck_clear = '0;
  always_comb begin
    cfg.glob = '0;
    cfg.glob.scrub_en = scrub_en;
    for (int i = 0; i < PqDepth; i++) cfg.pq[i] = pq_tb[i];
  end

  logic             tbl_req = 1'b0;
  logic             tbl_we = 1'b0;
  tbl_sel_e         tbl_sel = TblWeight;
  logic     [ 11:0] tbl_index = '0;
  logic     [127:0] tbl_wdata = '0;

  assign tbl.req = tbl_req;
  assign tbl.we = tbl_we;
  assign tbl.sel = tbl_sel;
  assign tbl.index = tbl_index;
  assign tbl.wdata = tbl_wdata;
  for (genvar p = 0; p < NumPorts; p++) begin : g_other_targets
    assign tbl.ack[p]   = 1'b0;
    assign tbl.rdata[p] = '0;
  end

  logic             ev_valid = 1'b0;
  phase_e           ev_phase = PhaseIdle;
  logic   [    7:0] ev_src = '0;
  logic   [    7:0] ev_value = '0;
  logic             ev_carry = 1'b0;
  logic             fire_valid = 1'b0;
  phase_e           fire_phase = PhaseIdle;
  logic             fire_last = 1'b0;
  logic   [PqW-1:0] fire_pq = '0;

  assign bus.ev_valid = ev_valid;
  assign bus.ev_phase = ev_phase;
  assign bus.ev_src = ev_src;
  assign bus.ev_value = ev_value;
  assign bus.ev_carry = ev_carry;
  assign bus.fire_valid = fire_valid;
  assign bus.fire_phase = fire_phase;
  assign bus.fire_last = fire_last;
  assign bus.fire_pq = fire_pq;

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    cb_core_slice #(
        .Core      (c),
        .NumPorts  (NumPorts),
        .ChPerPort (ChPerPort),
        .NumCores  (NumCores),
        .CoreLanes (CoreLanes),
        .NumTargets(NumTargets)
    ) u_core (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (cfg),
        .tbl  (tbl),
        .bus  (bus),
        .ro   (ro),
        .stat (stat)
    );
  end

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  // The counter bank takes the cores' error pulses, and every other source is held at zero
  localparam int CntSecCorrected = 22;
  localparam int CntDed = 23;
  localparam int CntScrubCorrected = 25;
  localparam int CntScrubDed = 26;

  logic [28:0][31:0] counters;
  logic [IrqW-1:0] irq_status;

  assign stat.hit_accepted   = '0;
  assign stat.rej_parity     = '0;
  assign stat.rej_range      = '0;
  assign stat.rej_timestamp  = '0;
  assign stat.rej_duplicate  = '0;
  assign stat.rej_threshold  = '0;
  assign stat.masked         = '0;
  assign stat.stuck_event    = '0;
  assign stat.mask_state     = '0;
  assign stat.stuck_state    = '0;
  assign stat.win_opened     = 1'b0;
  assign stat.win_refused    = 1'b0;
  assign stat.release_miss   = 1'b0;
  assign stat.pool_stall     = 1'b0;
  assign stat.window_open    = 1'b0;
  assign stat.backlog        = '0;
  assign stat.step_done      = 1'b0;
  assign stat.step_cycles    = '0;
  assign stat.shed_step      = 1'b0;
  assign stat.binned_hits    = '0;
  assign stat.shed_hits      = '0;
  assign stat.spikes_dropped = '0;
  assign stat.seq_busy       = 1'b0;
  assign stat.rec_written    = 1'b0;
  assign stat.rec_dropped    = 1'b0;
  assign stat.trig_issued    = 1'b0;
  assign stat.trig_late      = 1'b0;
  assign stat.trig_dropped   = 1'b0;
  assign stat.degraded       = 1'b0;

  cb_counters #(
      .NumPorts(NumPorts),
      .NumCores(NumCores)
  ) u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .stat        (stat),
      .step_budget (16'hFFFF),
      .irq_clear_en(1'b0),
      .irq_clear   ('0),
      .counters    (counters),
      .irq_status  (irq_status)
  );

  // ==========================================================================
  // MODEL STATE
  // ==========================================================================
  logic      [127:0] wrow         [ NumCores] [MaxRows];
  bit                ded_half     [ NumCores] [MaxRows] [2];
  int                thr_tbl      [        3] [    256];
  int                decay_tbl    [        3] [    256];
  int                m1           [L1Neurons];
  int                m2           [L2Neurons];
  int                mro          [  Classes];
  int                carry        [L2Neurons];

  fire_exp_t         exp_fire     [ NumCores] [      $];
  wb_exp_t           exp_wb       [ NumCores] [      $];
  ro_exp_t           exp_ro       [        $];
  spikes_t           exp_spk      [ NumCores] [      $];

  bit                single_flip  [ NumCores] [MaxRows];
  int                exp_sec      [ NumCores];
  int                cnt_sec      [ NumCores];
  int                cnt_ded      [ NumCores];
  int                cnt_parity   [ NumCores];
  int                cnt_scrub_sec[ NumCores];
  int                cnt_scrub_ded[ NumCores];

  function automatic void clear_model_state();
    foreach (m1[n]) m1[n] = 0;
    foreach (m2[n]) begin
      m2[n] = 0;
      carry[n] = 0;
    end
    foreach (mro[n]) mro[n] = 0;
  endfunction

  function automatic int rows_of(input int core);
    if (core < RoCore) return NumInputs + L1Neurons + L2Neurons;
    if (core == RoCore) return NumInputs + L2Neurons;
    return NumInputs;
  endfunction

  function automatic int rhe(input int num, input int shift);
    int quotient;
    int remainder;
    int half;
    quotient = num >>> shift;
    remainder = num - (quotient <<< shift);
    half = 1 << (shift - 1);
    if (remainder > half || (remainder == half && (quotient & 1) != 0)) quotient++;
    return quotient;
  endfunction

  function automatic int sat(input int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic int weight(input int core, input int row, input int lane);
    logic signed [7:0] w;
    if (ded_half[core][row][lane/HalfLanes]) return 0;
    w = wrow[core][row][8*lane+:8];
    return int'(w);
  endfunction

  // Extended Hamming check bits by position sums
  function automatic logic [7:0] ecc(input logic [63:0] data);
    logic [7:0] check;
    int index;
    check = '0;
    index = 0;
    for (int pos = 1; pos < 72; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        if (data[index]) check[6:0] ^= 7'(pos);
        index++;
      end
    end
    check[7] = ^data ^ ^check[6:0];
    return check;
  endfunction

  // One neuron update. Returns the stored value, v and spike through the outputs.
  function automatic int lif(input layer_cfg_t lc, input int layer, input int neuron, input int m,
                             input int acc, input bit counts, input bit last, output int v,
                             output bit spike);
    int thr;
    int beta;
    int reset_v;
    thr = lc.per_neuron_thr ? thr_tbl[layer][neuron] : int'(lc.thr);
    beta = lc.per_neuron_decay ? decay_tbl[layer][neuron] : int'(lc.decay);
    v = sat(m + acc);
    spike = counts && v >= thr;
    if (!spike) reset_v = v;
    else if (lc.reset_zero) reset_v = 0;
    else reset_v = sat(v - thr);
    if (last) return 0;
    if (lc.if_mode) return reset_v;
    return rhe(beta * reset_v, 8);
  endfunction

  // ==========================================================================
  // MONITORS
  // ==========================================================================
  // Cycle c ends at the edge where cyc still reads c
  int cyc = 0;
  int cmp_cycle[NumCores][3];
  int parity_cycles[NumCores][$];

  always @(posedge clk) cyc <= cyc + 1;

  for (genvar c = 0; c < NumCores; c++) begin : g_mon
    logic    fire_valid_c;
    layer_e  fire_layer_c;
    spikes_t fire_spikes_c;
    logic    wb_valid_c;
    layer_e  wb_layer_c;
    row_t    wb_row_c;

    assign fire_valid_c  = g_core[c].u_core.u_neuron.fire_now;
    assign fire_layer_c  = g_core[c].u_core.u_neuron.fire_layer;
    assign fire_spikes_c = g_core[c].u_core.u_neuron.fire_spike;
    assign wb_valid_c    = g_core[c].u_core.u_neuron.wb_valid & ~init_busy;
    assign wb_layer_c    = g_core[c].u_core.u_neuron.wb_layer;
    assign wb_row_c      = g_core[c].u_core.u_neuron.wb_row;

    always @(posedge clk) begin
      if (rst_n && fire_valid_c) cmp_cycle[c][int'(fire_layer_c)] = cyc;
      if (rst_n && stat.parity[c]) parity_cycles[c].push_back(cyc);
      if (rst_n && fire_valid_c) begin
        if (exp_fire[c].size() == 0) check(0, $sformatf("core %0d unexpected compare", c));
        else begin
          fire_exp_t e;
          e = exp_fire[c].pop_front();
          check(e.layer == fire_layer_c && e.spikes == fire_spikes_c, $sformatf(
                "core %0d %s spikes %h expected %h", c, e.layer.name(), fire_spikes_c, e.spikes));
        end
      end
      if (rst_n && wb_valid_c) begin
        if (exp_wb[c].size() == 0) check(0, $sformatf("core %0d unexpected write-back", c));
        else begin
          wb_exp_t e;
          e = exp_wb[c].pop_front();
          check(e.layer == wb_layer_c && e.row == wb_row_c, $sformatf(
                "core %0d %s write-back %h expected %h", c, e.layer.name(), wb_row_c, e.row));
        end
      end
      if (rst_n) begin
        cnt_sec[c] += $countones(stat.sec[c]);
        cnt_ded[c] += $countones(stat.ded[c]);
        cnt_parity[c] += int'(stat.parity[c]);
        cnt_scrub_sec[c] += int'(stat.scrub_sec[c]);
        cnt_scrub_ded[c] += int'(stat.scrub_ded[c]);
      end
    end
  end

  // Spike rows are checked in the cycle after every compare
  logic fire_seen = 1'b0;
  always @(posedge clk) begin
    fire_seen <= fire_valid;
    if (rst_n && fire_seen) begin
      for (int c = 0; c < NumCores; c++) begin
        spikes_t e;
        e = exp_spk[c].size() > 0 ? exp_spk[c].pop_front() : 'x;
        check(bus.spk_bits[c] === e, $sformatf(
              "core %0d spk_bits %h expected %h", c, bus.spk_bits[c], e));
      end
    end
    if (rst_n && ro.ro_valid) begin
      if (exp_ro.size() == 0) check(0, "unexpected readout row");
      else begin
        ro_exp_t e;
        e = exp_ro.pop_front();
        check(e.v == ro.ro_v && e.spikes == ro.ro_spike, $sformatf(
              "readout v %h spikes %h expected %h %h", ro.ro_v, ro.ro_spike, e.v, e.spikes));
      end
    end
  end

  // ==========================================================================
  // SCRUB MONITOR
  // ==========================================================================
  // The samples of cycle n are taken at the edge that ends it, with mon_cycle still n
  typedef struct {
    int cycle;
    int value;
  } change_t;

  int      mon_cycle = 0;
  int      scrub_read_cycle [NumCores][$];
  int      scrub_read_row   [NumCores][$];
  int      scrub_write_cycle[NumCores][$];
  change_t sec_count_change [$];
  change_t ded_count_change [$];
  int      irq_sec_first = -1;
  int      irq_ded_first = -1;
  logic [31:0] last_sec_count = '0;
  logic [31:0] last_ded_count = '0;

  always @(posedge clk) mon_cycle <= mon_cycle + 1;

  for (genvar c = 0; c < NumCores; c++) begin : g_scrub_mon
    always @(posedge clk) begin
      if (rst_n && g_core[c].u_core.u_syn.scrub_grant) begin
        if (g_core[c].u_core.u_syn.scrub_wr_req) scrub_write_cycle[c].push_back(mon_cycle);
        else begin
          scrub_read_cycle[c].push_back(mon_cycle);
          scrub_read_row[c].push_back(int'(g_core[c].u_core.u_syn.scrub_row));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (counters[CntScrubCorrected] != last_sec_count) begin
        sec_count_change.push_back('{mon_cycle, int'(counters[CntScrubCorrected])});
      end
      if (counters[CntScrubDed] != last_ded_count) begin
        ded_count_change.push_back('{mon_cycle, int'(counters[CntScrubDed])});
      end
      if (irq_status[IrqSec] && irq_sec_first < 0) irq_sec_first = mon_cycle;
      if (irq_status[IrqDed] && irq_ded_first < 0) irq_ded_first = mon_cycle;
    end
    last_sec_count <= counters[CntScrubCorrected];
    last_ded_count <= counters[CntScrubDed];
  end

  task automatic clear_scrub_log();
    for (int c = 0; c < NumCores; c++) begin
      scrub_read_cycle[c].delete();
      scrub_read_row[c].delete();
      scrub_write_cycle[c].delete();
    end
    sec_count_change.delete();
    ded_count_change.delete();
    irq_sec_first = -1;
    irq_ded_first = -1;
  endtask

  // ==========================================================================
  // HALF ROW MONITOR
  // ==========================================================================
  // While half_log is set, every layer 1 bus event, every half row flag and dropped lane of
  // each core, and every step of SEC_CORRECTED and DED is logged with its cycle
  typedef struct {
    int cycle;
    logic [1:0] sec;
    logic [1:0] ded;
  } half_flag_t;

  typedef struct {
    int cycle;
    spikes_t drop;
  } lane_drop_t;

  bit          half_log = 1'b0;
  int          l1_event_cycle[$];
  int          l1_event_row  [$];
  half_flag_t  flag_seen     [NumCores][$];
  lane_drop_t  drop_seen     [NumCores][$];
  change_t     dp_sec_step   [$];
  change_t     dp_ded_step   [$];
  logic [31:0] last_dp_sec = '0;
  logic [31:0] last_dp_ded = '0;

  for (genvar c = 0; c < NumCores; c++) begin : g_half_mon
    always @(posedge clk) begin
      if (rst_n && half_log) begin
        if (stat.sec[c] != '0 || stat.ded[c] != '0)
          flag_seen[c].push_back('{cyc, stat.sec[c], stat.ded[c]});
        if (g_core[c].u_core.wgt.valid && g_core[c].u_core.wgt.drop != '0)
          drop_seen[c].push_back('{cyc, g_core[c].u_core.wgt.drop});
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && half_log) begin
      if (bus.ev_valid && bus.ev_phase == PhaseL1) begin
        l1_event_cycle.push_back(cyc);
        l1_event_row.push_back(int'(bus.ev_src));
      end
      if (counters[CntSecCorrected] != last_dp_sec)
        dp_sec_step.push_back('{cyc, int'(counters[CntSecCorrected] - last_dp_sec)});
      if (counters[CntDed] != last_dp_ded)
        dp_ded_step.push_back('{cyc, int'(counters[CntDed] - last_dp_ded)});
    end
    last_dp_sec <= counters[CntSecCorrected];
    last_dp_ded <= counters[CntDed];
  end

  task automatic clear_half_log();
    l1_event_cycle.delete();
    l1_event_row.delete();
    for (int c = 0; c < NumCores; c++) begin
      flag_seen[c].delete();
      drop_seen[c].delete();
    end
    dp_sec_step.delete();
    dp_ded_step.delete();
  endtask

  function automatic string flag_text(input half_flag_t flags[$]);
    string text;
    text = "";
    foreach (flags[i]) text = {text, $sformatf(" %0d:%b/%b", flags[i].cycle, flags[i].sec,
                                               flags[i].ded)};
    return (text == "") ? " none" : text;
  endfunction

  function automatic string drop_text(input lane_drop_t drops[$]);
    string text;
    text = "";
    foreach (drops[i]) text = {text, $sformatf(" %0d:%h", drops[i].cycle, drops[i].drop)};
    return (text == "") ? " none" : text;
  endfunction

  function automatic string step_text(input change_t steps[$]);
    string text;
    text = "";
    foreach (steps[i]) text = {text, $sformatf(" %0d:+%0d", steps[i].cycle, steps[i].value)};
    return (text == "") ? " none" : text;
  endfunction

  // ==========================================================================
  // TABLE ACCESS
  // ==========================================================================
  task automatic tbl_access(input bit we, input tbl_sel_e sel, input int index,
                            input logic [127:0] wdata, output logic [127:0] rdata);
    int waited;
    int target;
    @(posedge clk);
    tbl_req   <= 1'b1;
    tbl_we    <= we;
    tbl_sel   <= sel;
    tbl_index <= 12'(index);
    tbl_wdata <= wdata;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (tbl.ack == '0 && waited < 64);
    check($countones(tbl.ack) == 1, $sformatf(
          "table %s %0d acknowledged by %b", sel.name(), index, tbl.ack));
    target = 0;
    for (int t = 0; t < NumTargets; t++) if (tbl.ack[t]) target = t;
    rdata = tbl.rdata[target];
    tbl_req <= 1'b0;
  endtask

  task automatic load_row(input int core, input int row, input logic [127:0] data);
    logic [127:0] unused;
    tbl_access(1'b1, TblWeight, core * 512 + row, data, unused);
    wrow[core][row] = data;
    ded_half[core][row] = '{0, 0};
  endtask

  task automatic load_neuron(input int layer, input int neuron, input int thr, input int decay);
    logic [127:0] unused;
    logic [127:0] word;
    word = '0;
    word[NrnThrLsb+:ThrW] = ThrW'(thr);
    word[NrnDecayLsb+:DecayW] = DecayW'(decay);
    tbl_access(1'b1, TblNeuron, layer * 256 + neuron, word, unused);
    thr_tbl[layer][neuron]   = thr;
    decay_tbl[layer][neuron] = decay;
  endtask

  task automatic load_neurons(input int thr_min, input int thr_max);
    for (int n = 0; n < L1Neurons; n++)
    load_neuron(0, n, $urandom_range(thr_max, thr_min), $urandom_range(255, 0));
    for (int n = 0; n < L2Neurons; n++)
    load_neuron(1, n, $urandom_range(thr_max, thr_min), $urandom_range(255, 0));
    for (int n = 0; n < Classes; n++)
    load_neuron(2, n, $urandom_range(thr_max, thr_min), $urandom_range(255, 0));
  endtask

  // Stored bit b of a row: 0-63 data of half 0, 64-71 its check bits, 72-135 data of half 1,
  // 136-143 its check bits.
  int flip_core;
  int flip_row;
  int flip_pos;
  int raw_bad[NumCores];
  event flip_event;
  event verify_event;

  for (genvar c = 0; c < NumCores; c++) begin : g_raw
    always @(flip_event) begin
      if (flip_core == c) begin
        if (flip_pos < 64)
          g_core[c].u_core.u_syn.u_ram_data0.g_behav.mem[flip_row][flip_pos] ^= 1'b1;
        else if (flip_pos < 72)
          g_core[c].u_core.u_syn.u_ram_check.g_behav.mem[flip_row][flip_pos-64] ^= 1'b1;
        else if (flip_pos < 136)
          g_core[c].u_core.u_syn.u_ram_data1.g_behav.mem[flip_row][flip_pos-72] ^= 1'b1;
        else g_core[c].u_core.u_syn.u_ram_check.g_behav.mem[flip_row][flip_pos-128] ^= 1'b1;
      end
    end

    always @(verify_event) begin
      raw_bad[c] = 0;
      for (int r = 0; r < rows_of(c); r++) begin
        logic [63:0] data0;
        logic [63:0] data1;
        logic [15:0] check_bits;
        data0 = g_core[c].u_core.u_syn.u_ram_data0.g_behav.mem[r];
        data1 = g_core[c].u_core.u_syn.u_ram_data1.g_behav.mem[r];
        check_bits = g_core[c].u_core.u_syn.u_ram_check.g_behav.mem[r];
        if ({data1, data0} != wrow[c][r] || check_bits != {ecc(data1), ecc(data0)}) raw_bad[c]++;
      end
    end
  end

  task automatic flip_bit(input int core, input int row, input int pos);
    flip_core = core;
    flip_row  = row;
    flip_pos  = pos;
    ->flip_event;
    @(posedge clk);
  endtask

  // The scrubber is stopped after the given cycles, and its last write-back lands in the next ten
  task automatic stop_scrub_after(input int cycles);
    repeat (cycles) @(posedge clk);
    scrub_en = 1'b0;
    repeat (10) @(posedge clk);
  endtask

  task automatic verify_rows();
    ->verify_event;
    @(posedge clk);
  endtask

  function automatic logic [127:0] random_row();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // ==========================================================================
  // STEP
  // ==========================================================================
  function automatic void expect_compare(input int core, input layer_e layer, input spikes_t spikes,
                                         input wb_exp_t wb);
    fire_exp_t fe;
    fe.layer  = layer;
    fe.spikes = spikes;
    exp_fire[core].push_back(fe);
    exp_wb[core].push_back(wb);
  endfunction

  // The bus follows the sequencer's step timeline: compares at S+n_in+6, S+n_in+n_s1+11 and
  // S+D-2, events from S+3, S+n_in+8 and S+n_in+n_s1+13.
  task automatic run_step(input int pq_index, input bit last, input int in_index[$],
                          input int in_value[$]);
    win_params_t p;
    int n_in;
    int s1[$];
    int s2[$];
    int v;
    bit spike;
    bit recur;
    wb_exp_t we;
    ro_exp_t re;
    spikes_t spk_l1[NumCores];
    spikes_t spk_l2[NumCores];
    int new_carry[L2Neurons];
    int duration;

    p = pq_tb[pq_index];
    n_in = in_index.size();
    recur = p.recur_en && !last;

    foreach (in_index[e]) begin
      for (int c = 0; c < NumCores; c++) exp_sec[c] += int'(single_flip[c][in_index[e]]);
    end

    // Layer 1
    for (int c = 0; c < NumCores; c++) begin
      we.layer = LayerL1;
      for (int l = 0; l < CoreLanes; l++) begin
        int n;
        int acc;
        n   = c * CoreLanes + l;
        acc = 0;
        foreach (in_index[e]) acc += rhe(weight(c, in_index[e], l) * in_value[e], 2);
        we.row[l] = 16'(lif(p.l1, 0, n, m1[n], acc, 1'b1, last, v, spike));
        m1[n] = int'($signed(we.row[l]));
        spk_l1[c][l] = spike;
        if (spike) s1.push_back(n);
        spikes1 += int'(spike);
      end
      expect_compare(c, LayerL1, spk_l1[c], we);
      exp_spk[c].push_back(spk_l1[c]);
    end
    s1.sort();

    // Layer 2 with the carry of the previous step
    for (int c = 0; c < NumCores; c++) begin
      spk_l2[c] = '0;
      if (c < RoCore) begin
        we.layer = LayerL2;
        for (int l = 0; l < CoreLanes; l++) begin
          int n;
          int acc;
          n   = c * CoreLanes + l;
          acc = carry[n];
          foreach (s1[e]) acc += weight(c, W2Base + s1[e], l) <<< 6;
          we.row[l] = 16'(lif(p.l2, 1, n, m2[n], acc, 1'b1, last, v, spike));
          m2[n] = int'($signed(we.row[l]));
          spk_l2[c][l] = spike;
          if (spike) s2.push_back(n);
          spikes2 += int'(spike);
        end
        expect_compare(c, LayerL2, spk_l2[c], we);
      end
      exp_spk[c].push_back(spk_l2[c]);
    end
    s2.sort();

    // Readout and the carry for the next step
    we.layer = LayerRo;
    for (int l = 0; l < Classes; l++) begin
      int acc;
      acc = 0;
      foreach (s2[e]) acc += weight(RoCore, W3Base + s2[e], l) <<< 6;
      we.row[l] = 16'(lif(p.ro, 2, l, mro[l], acc, p.ro_spike_mode, last, v, spike));
      mro[l] = int'($signed(we.row[l]));
      re.v[l] = 16'(v);
      re.spikes[l] = spike;
    end
    expect_compare(RoCore, LayerRo, re.spikes, we);
    exp_ro.push_back(re);
    for (int c = 0; c < NumCores; c++) exp_spk[c].push_back(c == RoCore ? re.spikes : '0);

    for (int n = 0; n < L2Neurons; n++) begin
      new_carry[n] = 0;
      if (recur) begin
        foreach (s2[e])
        new_carry[n] += weight(n / CoreLanes, WrecBase + s2[e], n % CoreLanes) <<< 6;
      end
    end
    carry = new_carry;

    // Drive the bus
    duration = StepOverhead + n_in + s1.size() + s2.size();
    for (int t = 0; t < duration; t++) begin
      int l2_first;
      int ro_first;
      l2_first = n_in + 8;
      ro_first = n_in + s1.size() + 13;
      @(posedge clk);
      ev_valid   <= 1'b0;
      ev_phase   <= PhaseIdle;
      ev_carry   <= 1'b0;
      ev_src     <= 8'($urandom);
      ev_value   <= 8'($urandom);
      fire_valid <= 1'b0;
      fire_phase <= PhaseIdle;
      fire_last  <= 1'($urandom);
      // The sequencer holds the step's parameter set on the bus for the whole step
      fire_pq    <= PqW'(pq_index);
      if (t >= 3 && t < 3 + n_in) begin
        ev_valid <= 1'b1;
        ev_phase <= PhaseL1;
        ev_src   <= 8'(in_index[t-3]);
        ev_value <= 8'(in_value[t-3]);
      end else if (t >= l2_first && t < l2_first + s1.size()) begin
        ev_valid <= 1'b1;
        ev_phase <= PhaseL2;
        ev_src   <= 8'(s1[t-l2_first]);
      end else if (t >= ro_first && t < ro_first + s2.size()) begin
        ev_valid <= 1'b1;
        ev_phase <= PhaseRo;
        ev_src   <= 8'(s2[t-ro_first]);
        ev_carry <= recur;
      end
      if (t == n_in + 6 || t == n_in + s1.size() + 11 || t == duration - 2) begin
        fire_valid <= 1'b1;
        fire_last  <= last;
        if (t == n_in + 6) fire_phase <= PhaseL1;
        else if (t == duration - 2) fire_phase <= PhaseRo;
        else fire_phase <= PhaseL2;
      end
    end
    @(posedge clk);
    ev_valid   <= 1'b0;
    fire_valid <= 1'b0;
  endtask

  task automatic random_step(input int pq_index, input bit last, input int max_events);
    int index[  $];
    int value[  $];
    int n;
    bit used [256];
    n = $urandom_range(max_events, 0);
    for (int e = 0; e < n; e++) begin
      int i;
      i = $urandom_range(NumInputs - 1, 0);
      if (!used[i]) begin
        used[i] = 1'b1;
        index.push_back(i);
        value.push_back($urandom_range(255, 1));
      end
    end
    run_step(pq_index, last, index, value);
  endtask

  task automatic run_window(input int pq_index, input int steps, input int max_events);
    for (int s = 0; s < steps; s++) begin
      random_step(pq_index, s == steps - 1, max_events);
      repeat ($urandom_range(3, 0)) @(posedge clk);
    end
    repeat (12) @(posedge clk);
  endtask

  function automatic layer_cfg_t layer_cfg(input int decay, input bit if_mode, input bit reset_zero,
                                           input bit per_decay, input bit per_thr, input int thr);
    layer_cfg_t lc;
    lc.decay = DecayW'(decay);
    lc.if_mode = if_mode;
    lc.reset_zero = reset_zero;
    lc.per_neuron_decay = per_decay;
    lc.per_neuron_thr = per_thr;
    lc.thr = ThrW'(thr);
    return lc;
  endfunction

  function automatic void check_state_zero(input string what);
    bit zero;
    zero = 1'b1;
    foreach (m1[n]) zero &= m1[n] == 0;
    foreach (m2[n]) zero &= m2[n] == 0 && carry[n] == 0;
    foreach (mro[n]) zero &= mro[n] == 0;
    check(zero, {what, ": model state zero after the last step"});
  endfunction

  // ==========================================================================
  // DIRECTED CASES
  // ==========================================================================
  // Rows with fixed weights on every lane, used by the rounding and saturation cases.
  task automatic fill_row(input int row, input int w);
    logic [127:0] data;
    for (int l = 0; l < 16; l++) data[8*l+:8] = 8'(w);
    for (int c = 0; c < NumCores; c++) load_row(c, row, data);
  endtask

  task automatic test_rounding();
    logic [127:0] data;
    int expect_v[8];
    paused = 1'b1;
    // Weights 1, 3, 5, -1, -3, -5, 2, -2 times 2 give the half-way products
    data = '0;
    data[63:0] = {8'hFE, 8'h02, 8'hFB, 8'hFD, 8'hFF, 8'h05, 8'h03, 8'h01};
    for (int c = 0; c < NumCores; c++) load_row(c, 0, data);
    paused = 1'b0;
    pq_tb[3] = pq_tb[0];
    pq_tb[3].l1 = layer_cfg(0, 1'b1, 1'b0, 1'b0, 1'b0, 32767);
    pq_tb[3].recur_en = 1'b0;
    run_step(3, 1'b0, '{0}, '{2});
    // 0.5 -> 0, 1.5 -> 2, 2.5 -> 2, -0.5 -> 0, -1.5 -> -2, -2.5 -> -2, 1 -> 1, -1 -> -1
    expect_v = '{0, 2, 2, 0, -2, -2, 1, -1};
    for (int l = 0; l < 8 && l < CoreLanes; l++) begin
      check(m1[l] == expect_v[l], $sformatf(
            "rounding lane %0d model %0d expected %0d", l, m1[l], expect_v[l]));
    end
    run_step(3, 1'b1, '{0}, '{6});
    repeat (12) @(posedge clk);
    check_state_zero("rounding");
  endtask

  task automatic test_saturation();
    int index[$];
    int value[$];
    paused = 1'b1;
    for (int i = 0; i < 6; i++) fill_row(i, 127);
    for (int i = 6; i < 12; i++) fill_row(i, -128);
    paused = 1'b0;
    for (int i = 0; i < 6; i++) begin
      index.push_back(i);
      value.push_back(255);
    end

    // Subtract reset at threshold 1 on a saturated membrane
    pq_tb[3] = pq_tb[0];
    pq_tb[3].l1 = layer_cfg(8'hC0, 1'b1, 1'b0, 1'b0, 1'b0, 1);
    pq_tb[3].recur_en = 1'b0;
    run_step(3, 1'b0, index, value);
    check(m1[0] == 32766, $sformatf("saturated subtract at threshold 1 gives %0d", m1[0]));

    // and at threshold 32767
    pq_tb[3].l1.thr = 15'd32767;
    run_step(3, 1'b0, index, value);
    check(m1[0] == 0, $sformatf("saturated subtract at threshold 32767 gives %0d", m1[0]));

    // Negative saturation, decayed
    pq_tb[3].l1 = layer_cfg(8'hFF, 1'b0, 1'b0, 1'b0, 1'b0, 1024);
    index = '{6, 7, 8, 9, 10, 11};
    run_step(3, 1'b0, index, value);
    check(m1[0] == -32640, $sformatf("negative saturation decayed to %0d", m1[0]));

    // Zero reset from a saturated membrane
    pq_tb[3].l1 = layer_cfg(8'hC0, 1'b0, 1'b1, 1'b0, 1'b0, 1024);
    index = '{0, 1, 2, 3, 4, 5};
    run_step(3, 1'b0, index, value);
    check(m1[0] == 0, $sformatf("zero reset gives %0d", m1[0]));
    index.delete();
    value.delete();
    run_step(3, 1'b1, index, value);
    repeat (12) @(posedge clk);
    check_state_zero("saturation");
  endtask

  task automatic test_secded();
    int before_sec;
    int before_ded;
    int before_scrub[NumCores];
    int core;
    core = RoCore;
    before_sec = cnt_sec[core];
    before_ded = cnt_ded[core];
    foreach (before_scrub[c]) before_scrub[c] = cnt_scrub_ded[c];

    // One data bit and one check bit in different rows, two bits in a third
    g_core[RoCore].u_core.u_syn.u_ram_data0.g_behav.mem[10][13] ^= 1'b1;
    g_core[RoCore].u_core.u_syn.u_ram_check.g_behav.mem[11][3] ^= 1'b1;
    g_core[RoCore].u_core.u_syn.u_ram_data0.g_behav.mem[12][0] ^= 1'b1;
    g_core[RoCore].u_core.u_syn.u_ram_data0.g_behav.mem[12][40] ^= 1'b1;
    g_core[0].u_core.u_syn.u_ram_data1.g_behav.mem[W2Base][5] ^= 1'b1;
    g_core[0].u_core.u_syn.u_ram_data1.g_behav.mem[W2Base][7] ^= 1'b1;
    ded_half[RoCore][12][0] = 1'b1;
    ded_half[0][W2Base][1]  = 1'b1;

    run_step(0, 1'b0, '{10, 11, 12, 3}, '{200, 150, 255, 90});
    run_step(0, 1'b0, '{12}, '{255});
    repeat (12) @(posedge clk);
    check(cnt_sec[core] - before_sec == 2, $sformatf(
          "corrected reads %0d, expected 2", cnt_sec[core] - before_sec));
    check(cnt_ded[core] - before_ded == 2, $sformatf(
          "uncorrectable reads %0d, expected 2", cnt_ded[core] - before_ded));
    // Core 0 reads its damaged layer 2 row whenever layer 1 neuron 0 fires
    run_window(0, 3, 40);

    // Double errors in datapath reads count as DED only, the scrubber being off
    for (int c = 0; c < NumCores; c++) begin
      check(cnt_scrub_ded[c] == before_scrub[c], $sformatf(
            "core %0d scrub double errors %0d with the scrubber off",
            c,
            cnt_scrub_ded[c] - before_scrub[c]
            ));
    end
  endtask

  task automatic test_scrub();
    int rows;
    int before_sec;
    int before_ded;
    logic [63:0] data;
    logic [15:0] check_bits;
    rows = rows_of(RoCore);
    before_sec = cnt_scrub_sec[RoCore];
    before_ded = cnt_scrub_ded[RoCore];
    paused = 1'b1;
    scrub_en = 1'b1;
    stop_scrub_after(4 * rows + 20);
    // Rows 10 and 11 are written back, row 12 is left as it is
    check(cnt_scrub_sec[RoCore] - before_sec == 2, $sformatf(
          "scrub corrections %0d, expected 2", cnt_scrub_sec[RoCore] - before_sec));
    check(cnt_scrub_ded[RoCore] - before_ded >= 1, "scrub saw the double error");
    for (int r = 10; r < 12; r++) begin
      data = g_core[RoCore].u_core.u_syn.u_ram_data0.g_behav.mem[r];
      check_bits = g_core[RoCore].u_core.u_syn.u_ram_check.g_behav.mem[r];
      check(data == wrow[RoCore][r][63:0] && check_bits[7:0] == ecc(wrow[RoCore][r][63:0]),
            $sformatf("row %0d rewritten by the scrubber", r));
    end
    data = g_core[RoCore].u_core.u_syn.u_ram_data0.g_behav.mem[12];
    check(data == (wrow[RoCore][12][63:0] ^ 64'h0000_0100_0000_0001),
          "double error row left unwritten");
    paused = 1'b0;
  endtask

  task automatic test_scrub_cancel();
    int row;
    int before_sec;
    int waited;
    logic [127:0] fresh;
    logic [63:0] data;
    logic [15:0] check_bits;
    row = 9;
    paused = 1'b1;
    g_core[0].u_core.u_syn.u_ram_data0.g_behav.mem[row][33] ^= 1'b1;
    before_sec = cnt_scrub_sec[0];
    scrub_en = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(g_core[0].u_core.u_syn.scrub_busy &&
                 9'(g_core[0].u_core.u_syn.scrub_row) == 9'(row)) && waited < 8 * MaxRows);
    fresh = random_row();
    load_row(0, row, fresh);
    stop_scrub_after(20);
    check(cnt_scrub_sec[0] == before_sec, "cancelled write-back not counted");
    data = g_core[0].u_core.u_syn.u_ram_data0.g_behav.mem[row];
    check_bits = g_core[0].u_core.u_syn.u_ram_check.g_behav.mem[row];
    check(data == fresh[63:0] && check_bits == {ecc(fresh[127:64]), ecc(fresh[63:0])},
          "loaded row kept after the cancelled write-back");
    paused = 1'b0;
  endtask

  task automatic test_parity();
    int base;
    int core;
    int lane;
    core = NumCores - 1;
    lane = CoreLanes - 1;
    base = cnt_parity[core];
    run_step(0, 1'b0, '{1, 2}, '{100, 200});
    repeat (12) @(posedge clk);
    g_core[NumCores-1].u_core.u_neuron.g_membrane[CoreLanes/4-1].u_membrane.mem[0][17*3+4] ^= 1'b1;
    m1[core*CoreLanes+lane] ^= 16;
    run_step(0, 1'b0, '{3}, '{50});
    run_step(0, 1'b1, '{4}, '{60});
    repeat (12) @(posedge clk);
    check(cnt_parity[core] - base == 1, $sformatf(
          "parity errors %0d, expected 1", cnt_parity[core] - base));
    for (int c = 0; c < NumCores - 1; c++) check(cnt_parity[c] == 0, "no parity error elsewhere");
  endtask

  // ==========================================================================
  // MEMBRANE FLIPS
  // ==========================================================================
  // Row 0 of a core's membrane store is layer 1, row 1 layer 2 or the readout. Lane l sits in
  // store l / 4 at bits 17 * (l % 4) + 16 (parity) down to 17 * (l % 4).
  int mflip_core;
  int mflip_row;
  int mflip_lane;
  int mflip_bit;
  event mflip_event;
  event snap_event;
  logic [MemW:0] mem_snap[NumCores][2][CoreLanes];

  for (genvar c = 0; c < NumCores; c++) begin : g_mflip
    localparam int Rows = (c <= RoCore) ? 2 : 1;
    for (genvar g = 0; g < CoreLanes / 4; g++) begin : g_store
      always @(mflip_event) begin
        if (mflip_core == c && mflip_lane / 4 == g) begin
          g_core[c].u_core.u_neuron.g_membrane[g].u_membrane.mem[mflip_row][
              17*(mflip_lane%4)+mflip_bit] ^= 1'b1;
        end
      end

      always @(snap_event) begin
        for (int r = 0; r < Rows; r++) begin
          for (int k = 0; k < 4; k++) begin
            mem_snap[c][r][4*g+k] = g_core[c].u_core.u_neuron.g_membrane[g].u_membrane.mem[r][
                17*k+:17];
          end
        end
      end
    end
  end

  function automatic int flipped(input int value, input int bit_index);
    logic [MemW-1:0] word;
    word = MemW'(value);
    if (bit_index < MemW) word[bit_index] = ~word[bit_index];
    return int'($signed(word));
  endfunction

  // The flip lands one time unit after the edge that ends cycle c, behind the store's own write
  // of that edge, so it is a change in cycle c
  task automatic flip_membrane(input int cycle, input int core, input int row, input int lane,
                               input int bit_index);
    check(cyc <= cycle + 1, $sformatf("membrane flip for cycle %0d placed in cycle %0d", cycle,
                                      cyc));
    while (cyc < cycle + 1) begin
      @(posedge clk);
      #1;
    end
    mflip_core = core;
    mflip_row  = row;
    mflip_lane = lane;
    mflip_bit  = bit_index;
    ->mflip_event;
    #1;
  endtask

  task automatic wait_compare(input int core, input layer_e layer, output int cycle);
    while (cmp_cycle[core][int'(layer)] < 0) begin
      @(posedge clk);
      #1;
    end
    cycle = cmp_cycle[core][int'(layer)];
  endtask

  task automatic clear_flip_marks();
    foreach (cmp_cycle[c, l]) cmp_cycle[c][l] = -1;
    foreach (parity_cycles[c]) parity_cycles[c].delete();
  endtask

  // Every stored membrane word holds the model's value with even parity
  task automatic check_membranes(input string what);
    int bad;
    bad = 0;
    ->snap_event;
    #1;
    for (int c = 0; c < NumCores; c++) begin
      for (int l = 0; l < CoreLanes; l++) begin
        logic [MemW-1:0] value;
        value = MemW'(m1[c*CoreLanes+l]);
        bad += int'(mem_snap[c][0][l] != {^value, value});
        if (c < RoCore) begin
          value = MemW'(m2[c*CoreLanes+l]);
          bad += int'(mem_snap[c][1][l] != {^value, value});
        end else if (c == RoCore) begin
          value = MemW'(mro[l]);
          bad += int'(mem_snap[c][1][l] != {^value, value});
        end
      end
    end
    check(bad == 0, $sformatf("%s: %0d membrane words differ from the model", what, bad));
  endtask

  function automatic string cycle_list(input int cycles[$]);
    string text;
    text = "";
    foreach (cycles[i]) text = {text, $sformatf(" %0d", cycles[i])};
    return (text == "") ? " none" : text;
  endfunction

  task automatic check_parity_cycles(input string what, input int core, input int expected[$]);
    check(parity_cycles[core] == expected, $sformatf(
          "%s: core %0d parity errors in cycles%s, expected%s", what, core,
          cycle_list(parity_cycles[core]), cycle_list(expected)));
  endtask

  // Flips of core 0's layer 2 row in its compare cycle f2 = f1 + 5, in f1 + 6 and in f2 + 6 are
  // all overwritten by the write-back in f2 + 7, so no core reports them.
  task automatic test_flip_overwritten();
    int none[$];
    int f1;
    int f2;
    string what;
    what = "layer 2 row flipped from its compare to its write-back";
    repeat (12) @(posedge clk);
    clear_flip_marks();
    fork
      run_step(0, 1'b0, none, none);
      begin
        wait_compare(0, LayerL1, f1);
        flip_membrane(f1 + 5, 0, 1, 0, 3);
        flip_membrane(f1 + 6, 0, 1, 1 % CoreLanes, 9);
        wait_compare(0, LayerL2, f2);
        flip_membrane(f2 + 6, 0, 1, 2 % CoreLanes, MemW);
      end
    join
    check(f2 == f1 + 5, $sformatf("%s: compares in %0d and %0d, expected 5 apart", what, f1, f2));
    repeat (12) @(posedge clk);
    check_membranes(what);
    run_step(0, 1'b1, none, none);
    repeat (12) @(posedge clk);
    for (int c = 0; c < NumCores; c++) check_parity_cycles(what, c, none);
    check_membranes({what, ", after the last step"});
  endtask

  // A flip of core 0's layer 2 row in E + 3 of a window's last step is read by the next window's
  // layer 2 compare, which uses the value as read, spikes from it and writes back the decayed
  // reset value with fresh parity. The changed value reaches the window's second step.
  task automatic test_flip_next_window();
    int none[$];
    int f_ro;
    int f2;
    int lane;
    int spiked;
    string what;
    what = "layer 2 row flipped in E + 3";
    lane = 1 % CoreLanes;
    repeat (12) @(posedge clk);
    clear_flip_marks();
    fork
      run_step(0, 1'b1, none, none);
      begin
        wait_compare(RoCore, LayerRo, f_ro);
        flip_membrane(f_ro + 5, 0, 1, lane, 13);
      end
    join
    repeat (4) @(posedge clk);
    ->snap_event;
    #1;
    check(mem_snap[0][1][lane] == 17'h02000, $sformatf(
          "%s: stored word %h after the flip, expected 02000", what, mem_snap[0][1][lane]));
    for (int c = 0; c < NumCores; c++) check_parity_cycles({what, ", first window"}, c, none);
    m2[lane] = flipped(m2[lane], 13);
    clear_flip_marks();
    spiked = spikes2;
    run_step(0, 1'b0, none, none);
    f2 = cmp_cycle[0][int'(LayerL2)];
    check(spikes2 == spiked + 1 && m2[lane] != 0, $sformatf(
          "%s: %0d layer 2 spikes from the changed membrane, which keeps %0d", what,
          spikes2 - spiked, m2[lane]));
    run_step(0, 1'b1, '{0, 1}, '{90, 40});
    repeat (12) @(posedge clk);
    check_parity_cycles(what, 0, '{f2 + 1});
    for (int c = 1; c < NumCores; c++) check_parity_cycles(what, c, none);
    check_membranes({what, ", after the next window"});
  endtask

  // One step with changes that the compares read in different ways: two bits of one layer 1
  // word of the last core before the step (even parity, used as read with no error), two lanes
  // of core 0's layer 2 row in f1 and f1 + 2, before its second compare (one error), core 0's
  // layer 1 row in f1 + 2 (overwritten) and a class of the readout row before the readout
  // compare.
  task automatic test_flip_compares();
    int none[$];
    int f1;
    int f2;
    int f_ro;
    int last_core;
    int last_lane;
    string what;
    what = "flips read by the compares of one step";
    last_core = NumCores - 1;
    last_lane = CoreLanes - 1;
    repeat (12) @(posedge clk);
    clear_flip_marks();
    flip_membrane(cyc, last_core, 0, 2, 3);
    flip_membrane(cyc, last_core, 0, 2, 5);
    m1[last_core*CoreLanes+2] = flipped(flipped(m1[last_core*CoreLanes+2], 3), 5);
    m2[0] = flipped(m2[0], 13);
    m2[last_lane] = flipped(m2[last_lane], 0);
    mro[2] = flipped(mro[2], 12);
    fork
      run_step(0, 1'b0, none, none);
      begin
        wait_compare(0, LayerL1, f1);
        flip_membrane(f1, 0, 1, last_lane, 0);
        flip_membrane(f1 + 2, 0, 1, 0, 13);
        flip_membrane(f1 + 2, 0, 0, 1, 9);
        wait_compare(0, LayerL2, f2);
        flip_membrane(f2 + 2, RoCore, 1, 2, 12);
        wait_compare(RoCore, LayerRo, f_ro);
      end
    join
    repeat (12) @(posedge clk);
    check_membranes(what);
    check_parity_cycles(what, 0, '{f2 + 1});
    check_parity_cycles(what, RoCore, '{f_ro + 1});
    for (int c = 1; c < NumCores; c++) if (c != RoCore) check_parity_cycles(what, c, none);
    clear_flip_marks();
    run_step(0, 1'b1, none, none);
    repeat (12) @(posedge clk);
    for (int c = 0; c < NumCores; c++) check_parity_cycles({what, ", last step"}, c, none);
    check_membranes({what, ", after the last step"});
    check_state_zero(what);
  endtask

  // Every stored bit position is hit in some core and row of layer 1 weights.
  task automatic test_sec_sweep();
    int before_sec  [NumCores];
    int before_scrub[NumCores];
    int before_ded  [NumCores];
    paused = 1'b1;
    for (int c = 0; c < NumCores; c++) begin
      before_sec[c] = cnt_sec[c];
      before_scrub[c] = cnt_scrub_sec[c];
      before_ded[c] = cnt_scrub_ded[c];
      exp_sec[c] = 0;
      for (int r = 0; r < NumInputs; r++) begin
        flip_bit(c, r, (r * 37 + c * 13) % 144);
        single_flip[c][r] = 1'b1;
      end
    end
    paused = 1'b0;
    run_window(0, 4, NumInputs);
    run_window(1, 3, NumInputs);
    for (int c = 0; c < NumCores; c++) begin
      check(cnt_sec[c] - before_sec[c] == exp_sec[c] && exp_sec[c] > 0, $sformatf(
            "core %0d corrected reads %0d expected %0d", c, cnt_sec[c] - before_sec[c], exp_sec[c]
            ));
    end

    // A full walk writes every damaged row back once
    paused   = 1'b1;
    scrub_en = 1'b1;
    stop_scrub_after(4 * MaxRows + 2 * NumInputs);
    verify_rows();
    for (int c = 0; c < NumCores; c++) begin
      check(cnt_scrub_sec[c] - before_scrub[c] == NumInputs, $sformatf(
            "core %0d scrub corrections %0d expected %0d",
            c,
            cnt_scrub_sec[c] - before_scrub[c],
            NumInputs
            ));
      check(cnt_scrub_ded[c] == before_ded[c], $sformatf(
            "core %0d scrub double errors %0d in a walk over single errors",
            c,
            cnt_scrub_ded[c] - before_ded[c]
            ));
      check(raw_bad[c] == 0, $sformatf("core %0d rows differing after the walk: %0d", c, raw_bad[c]
            ));
      for (int r = 0; r < NumInputs; r++) single_flip[c][r] = 1'b0;
    end
    paused = 1'b0;
  endtask

  // ==========================================================================
  // SECDED POSITIONS
  // ==========================================================================
  // Bit b of half h is stored bit 72 * h + b. Every single flip and every pair of flips inside
  // one half is placed in a W1 row of its own, spread over the cores, and each round reads
  // every W1 row once in one step.
  localparam int HalfBits = 72;
  localparam int Slots = NumCores * NumInputs;

  logic [143:0] damage[NumCores][NumInputs];
  event damage_event;

  for (genvar c = 0; c < NumCores; c++) begin : g_damage
    always @(damage_event) begin
      for (int r = 0; r < NumInputs; r++) begin
        if (damage[c][r] == '0) continue;
        g_core[c].u_core.u_syn.u_ram_data0.g_behav.mem[r] ^= damage[c][r][63:0];
        g_core[c].u_core.u_syn.u_ram_data1.g_behav.mem[r] ^= damage[c][r][135:72];
        g_core[c].u_core.u_syn.u_ram_check.g_behav.mem[r] ^=
            {damage[c][r][143:136], damage[c][r][71:64]};
      end
    end
  end

  // Damages the rows by their masks, runs one step over every input and restores the rows.
  // Every row read with one flip counts one SEC and every row read with two flips in a half one
  // DED, and the model zeroes that half's weights.
  // Damaged W1 rows back to their loaded contents
  task automatic restore_damage(string what);
    paused = 1'b1;
    ->damage_event;
    @(posedge clk);
    for (int c = 0; c < NumCores; c++) begin
      for (int r = 0; r < NumInputs; r++) begin
        damage[c][r] = '0;
        ded_half[c][r] = '{0, 0};
      end
    end
    verify_rows();
    for (int c = 0; c < NumCores; c++)
      check(raw_bad[c] == 0, $sformatf("%s: core %0d rows differ after the restore", what, c));
    paused = 1'b0;
  endtask

  task automatic secded_round(input logic [143:0] masks[$], input string what);
    int before_sec[NumCores];
    int before_ded[NumCores];
    int before_scrub[NumCores];
    int sec_exp[NumCores];
    int ded_exp[NumCores];
    int index[$];
    int value[$];
    paused = 1'b1;
    for (int c = 0; c < NumCores; c++) begin
      before_sec[c] = cnt_sec[c];
      before_ded[c] = cnt_ded[c];
      before_scrub[c] = cnt_scrub_sec[c] + cnt_scrub_ded[c];
      sec_exp[c] = 0;
      ded_exp[c] = 0;
      for (int r = 0; r < NumInputs; r++) damage[c][r] = '0;
    end
    foreach (masks[i]) begin
      int c;
      int r;
      c = i % NumCores;
      r = i / NumCores;
      damage[c][r] = masks[i];
      for (int h = 0; h < 2; h++) begin
        int flips;
        flips = $countones(masks[i][HalfBits*h+:HalfBits]);
        if (flips == 1) sec_exp[c]++;
        if (flips == 2) begin
          ded_exp[c]++;
          ded_half[c][r][h] = 1'b1;
        end
      end
    end
    ->damage_event;
    @(posedge clk);
    paused = 1'b0;

    for (int i = 0; i < NumInputs; i++) begin
      index.push_back(i);
      value.push_back($urandom_range(255, 1));
    end
    run_step(0, 1'b0, index, value);
    repeat (12) @(posedge clk);
    for (int c = 0; c < NumCores; c++) begin
      check(cnt_sec[c] - before_sec[c] == sec_exp[c] && cnt_ded[c] - before_ded[c] == ded_exp[c],
            $sformatf("%s: core %0d SEC %0d and DED %0d reads, expected %0d and %0d", what, c,
                      cnt_sec[c] - before_sec[c], cnt_ded[c] - before_ded[c], sec_exp[c],
                      ded_exp[c]));
      check(cnt_scrub_sec[c] + cnt_scrub_ded[c] == before_scrub[c],
            $sformatf("%s: core %0d scrub events with the scrubber off", what, c));
    end

    restore_damage(what);
  endtask

  task automatic test_secded_positions();
    logic [143:0] masks[$];
    int rounds;

    // Single flips, all 144 stored bits
    rounds = 0;
    for (int pos = 0; pos < 2 * HalfBits; pos++) begin
      logic [143:0] mask;
      mask = '0;
      mask[pos] = 1'b1;
      masks.push_back(mask);
      if (masks.size() == Slots || pos == 2 * HalfBits - 1) begin
        secded_round(masks, $sformatf("single flips, round %0d", rounds++));
        masks.delete();
      end
    end

    // Double flips, every pair inside each half
    rounds = 0;
    for (int h = 0; h < 2; h++) begin
      for (int i = 0; i < HalfBits; i++) begin
        for (int j = i + 1; j < HalfBits; j++) begin
          logic [143:0] mask;
          mask = '0;
          mask[HalfBits*h+i] = 1'b1;
          mask[HalfBits*h+j] = 1'b1;
          masks.push_back(mask);
          if (masks.size() == Slots || (h == 1 && i == HalfBits - 2)) begin
            secded_round(masks, $sformatf("double flips, round %0d", rounds++));
            masks.delete();
          end
        end
      end
    end
    run_step(0, 1'b1, '{0}, '{1});
    repeat (12) @(posedge clk);
    check_state_zero("SECDED positions");
  endtask

  // ==========================================================================
  // ERRORS IN BOTH HALVES
  // ==========================================================================
  // The last five W1 rows of every core get one of five kinds of damage, rotated by the core
  // number, so one event finds different kinds in different cores in the same cycle. Two steps
  // read every row, back to back. A bus event in cycle t must flag each damaged half row of
  // every core in t + 3, drop its lanes in t + 2 and step SEC_CORRECTED or DED in t + 5 by the
  // flagged half rows of all cores.
  localparam int HalfKinds = 5;

  // Flipped bits of half row h for each kind: one in each half, two in each, one and two, two
  // and one, none
  function automatic int kind_flips(input int kind, input int half);
    case (kind)
      0: return 1;
      1: return 2;
      2: return half == 0 ? 1 : 2;
      3: return half == 0 ? 2 : 1;
      default: return 0;
    endcase
  endfunction

  task automatic test_secded_halves();
    int base;
    int index[$];
    int value[$];
    logic [1:0] row_sec[NumCores][HalfKinds];
    logic [1:0] row_ded[NumCores][HalfKinds];
    int before_sec[NumCores];
    int before_ded[NumCores];
    int before_scrub[NumCores];
    int sec_exp[NumCores];
    int ded_exp[NumCores];
    int events;
    half_flag_t flag_exp[NumCores][$];
    lane_drop_t drop_exp[NumCores][$];
    change_t sec_step_exp[$];
    change_t ded_step_exp[$];
    string what;
    what = "errors in both halves";
    base = NumInputs - HalfKinds;

    // Damage
    paused = 1'b1;
    for (int c = 0; c < NumCores; c++) begin
      for (int r = 0; r < NumInputs; r++) damage[c][r] = '0;
      for (int k = 0; k < HalfKinds; k++) begin
        int kind;
        kind = (k + c) % HalfKinds;
        for (int h = 0; h < 2; h++) begin
          int flips;
          int first;
          int second;
          flips = kind_flips(kind, h);
          first = $urandom_range(HalfBits - 1, 0);
          second = (first + $urandom_range(HalfBits - 1, 1)) % HalfBits;
          if (flips >= 1) damage[c][base+k][HalfBits*h+first] = 1'b1;
          if (flips == 2) damage[c][base+k][HalfBits*h+second] = 1'b1;
          row_sec[c][k][h] = flips == 1;
          row_ded[c][k][h] = flips == 2;
          ded_half[c][base+k][h] = flips == 2;
        end
      end
    end
    ->damage_event;
    @(posedge clk);

    for (int c = 0; c < NumCores; c++) begin
      before_sec[c] = cnt_sec[c];
      before_ded[c] = cnt_ded[c];
      before_scrub[c] = cnt_scrub_sec[c] + cnt_scrub_ded[c];
      sec_exp[c] = 0;
      ded_exp[c] = 0;
    end
    clear_half_log();
    half_log = 1'b1;
    paused = 1'b0;

    // Every damaged row once in a random order, then once more in the reverse order
    for (int k = 0; k < HalfKinds; k++) begin
      index.push_back(base + k);
      value.push_back($urandom_range(255, 1));
    end
    index.shuffle();
    run_step(0, 1'b0, index, value);
    index.reverse();
    run_step(0, 1'b1, index, value);
    repeat (12) @(posedge clk);
    half_log = 1'b0;

    // Expected flags, dropped lanes and counter steps from the logged bus events
    events = 0;
    foreach (l1_event_cycle[e]) begin
      int t;
      int k;
      int sec_total;
      int ded_total;
      t = l1_event_cycle[e];
      k = l1_event_row[e] - base;
      if (k < 0 || k >= HalfKinds) continue;
      events++;
      sec_total = 0;
      ded_total = 0;
      for (int c = 0; c < NumCores; c++) begin
        spikes_t drop;
        if (row_sec[c][k] != '0 || row_ded[c][k] != '0)
          flag_exp[c].push_back('{t + 3, row_sec[c][k], row_ded[c][k]});
        for (int l = 0; l < CoreLanes; l++) drop[l] = row_ded[c][k][l/HalfLanes];
        if (drop != '0) drop_exp[c].push_back('{t + 2, drop});
        sec_exp[c] += $countones(row_sec[c][k]);
        ded_exp[c] += $countones(row_ded[c][k]);
        sec_total += $countones(row_sec[c][k]);
        ded_total += $countones(row_ded[c][k]);
      end
      if (sec_total > 0) sec_step_exp.push_back('{t + 5, sec_total});
      if (ded_total > 0) ded_step_exp.push_back('{t + 5, ded_total});
    end
    check(events == 2 * HalfKinds && l1_event_cycle.size() == 2 * HalfKinds, $sformatf(
          "%s: %0d of %0d layer 1 events on the damaged rows", what, events,
          l1_event_cycle.size()));

    for (int c = 0; c < NumCores; c++) begin
      check(flag_text(flag_seen[c]) == flag_text(flag_exp[c]), $sformatf(
            "%s: core %0d SEC/DED half flags in cycles%s, expected%s", what, c,
            flag_text(flag_seen[c]), flag_text(flag_exp[c])));
      check(drop_text(drop_seen[c]) == drop_text(drop_exp[c]), $sformatf(
            "%s: core %0d dropped lanes in cycles%s, expected%s", what, c,
            drop_text(drop_seen[c]), drop_text(drop_exp[c])));
      check(cnt_sec[c] - before_sec[c] == sec_exp[c] && cnt_ded[c] - before_ded[c] == ded_exp[c],
            $sformatf("%s: core %0d SEC %0d and DED %0d half rows, expected %0d and %0d", what, c,
                      cnt_sec[c] - before_sec[c], cnt_ded[c] - before_ded[c], sec_exp[c],
                      ded_exp[c]));
      check(cnt_scrub_sec[c] + cnt_scrub_ded[c] == before_scrub[c],
            $sformatf("%s: core %0d scrub events with the scrubber off", what, c));
    end
    check(step_text(dp_sec_step) == step_text(sec_step_exp), $sformatf(
          "%s: SEC_CORRECTED steps%s, expected%s", what, step_text(dp_sec_step),
          step_text(sec_step_exp)));
    check(step_text(dp_ded_step) == step_text(ded_step_exp), $sformatf(
          "%s: DED steps%s, expected%s", what, step_text(dp_ded_step), step_text(ded_step_exp)));
    check_state_zero(what);

    restore_damage(what);
  endtask

  // The walk covers the rows above W1 in every core, up to the last row it holds
  task automatic test_scrub_upper_rows();
    int before_sec[NumCores];
    int before_ded[NumCores];
    paused = 1'b1;
    for (int c = 0; c < NumCores; c++) begin
      before_sec[c] = cnt_scrub_sec[c];
      before_ded[c] = cnt_scrub_ded[c];
      for (int r = NumInputs; r < rows_of(c); r++) flip_bit(c, r, (r * 53 + c * 7) % 144);
    end
    scrub_en = 1'b1;
    stop_scrub_after(4 * MaxRows + 16);
    verify_rows();
    for (int c = 0; c < NumCores; c++) begin
      check(cnt_scrub_sec[c] - before_sec[c] == rows_of(c) - NumInputs, $sformatf(
            "core %0d corrections above W1 %0d expected %0d", c, cnt_scrub_sec[c] - before_sec[c],
            rows_of(c) - NumInputs));
      check(cnt_scrub_ded[c] == before_ded[c], $sformatf("core %0d double errors above W1", c));
      check(raw_bad[c] == 0, $sformatf("core %0d rows differing after the upper walk: %0d", c,
                                       raw_bad[c]));
    end
    paused = 1'b0;
  endtask

  // A row is reloaded through the table port in cycle t + d of its scrub read t. A load up to
  // the decision in t + 2, or up to the write-back, cancels the row's event, and a reloaded row
  // never reports again.
  task automatic test_scrub_reload();
    int core;
    int row;
    int before_sec;
    int before_ded;
    int waited;
    bit ded_row;
    bit written;
    logic [127:0] fresh;
    core = NumCores - 1;
    row = NumInputs - 3;
    paused = 1'b1;
    for (int kind = 0; kind < 2; kind++) begin
      for (int d = 1; d <= 4; d++) begin
        ded_row = kind == 1;
        if (ded_row) begin
          flip_bit(core, row, 72 + 9);
          flip_bit(core, row, 72 + 50);
        end else flip_bit(core, row, 136 + 2);
        before_sec = cnt_scrub_sec[core];
        before_ded = cnt_scrub_ded[core];

        // Reach the row's scrub read, then load the row d cycles later
        @(negedge clk);
        scrub_en = 1'b1;
        waited = 0;
        while (!(g_core[NumCores-1].u_core.u_syn.scrub_grant &&
                 !g_core[NumCores-1].u_core.u_syn.scrub_wr_req &&
                 int'(g_core[NumCores-1].u_core.u_syn.scrub_row) == row) &&
               waited < 8 * MaxRows) begin
          @(negedge clk);
          waited++;
        end
        check(waited < 8 * MaxRows, $sformatf("scrub read of row %0d of core %0d", row, core));
        repeat (d - 1) @(negedge clk);
        fresh = random_row();
        written = 1'b0;
        fork
          load_row(core, row, fresh);
          begin
            // The scrubber's write-back of this row, if it comes before the load
            repeat (6) begin
              @(posedge clk);
              if (g_core[NumCores-1].u_core.u_syn.scrub_grant &&
                  g_core[NumCores-1].u_core.u_syn.scrub_wr_req &&
                  int'(g_core[NumCores-1].u_core.u_syn.scrub_row) == row)
                written = 1'b1;
            end
          end
        join

        // One more walk over every row of the core with the row as loaded
        stop_scrub_after(4 * rows_of(core) + 20);
        verify_rows();
        check(raw_bad[core] == 0, $sformatf("%s row reloaded in t + %0d: %0d rows differ",
                                            ded_row ? "DED" : "SEC", d, raw_bad[core]));
        if (ded_row) begin
          check(cnt_scrub_ded[core] - before_ded == (d <= 2 ? 0 : 1), $sformatf(
                "DED row reloaded in t + %0d: %0d scrub double errors", d,
                cnt_scrub_ded[core] - before_ded));
          check(cnt_scrub_sec[core] == before_sec, $sformatf(
                "DED row reloaded in t + %0d: corrections counted", d));
        end else begin
          check(cnt_scrub_sec[core] - before_sec == int'(written), $sformatf(
                "SEC row reloaded in t + %0d: %0d corrections, write-back %0b", d,
                cnt_scrub_sec[core] - before_sec, written));
          check(written == (d == 4), $sformatf("SEC row reloaded in t + %0d: write-back %0b", d,
                                               written));
          check(cnt_scrub_ded[core] == before_ded, $sformatf(
                "SEC row reloaded in t + %0d: double errors counted", d));
        end
      end
    end
    paused = 1'b0;
  endtask

  // Row 4 of core 0 holds one flipped bit, and a table read or write of row 20 starts in t + d of
  // the scrub read t of row 4. The write-back of row 4 can then be granted while the table access
  // waits for its acknowledgement, and it must store row 4's own corrected data and check bits.
  int meet_write_backs = 0;

  always @(posedge clk) begin
    if (rst_n && g_core[0].u_core.u_syn.scrub_grant && g_core[0].u_core.u_syn.scrub_wr_req &&
        g_core[0].u_core.u_syn.tbl_req && g_core[0].u_core.u_syn.tbl_busy_q)
      meet_write_backs++;
  end

  task automatic test_scrub_meets_table();
    int row;
    int other;
    int waited;
    int reads;
    int bad;
    int met[2];
    int flip_at[4];
    int before_sec[NumCores];
    int before_ded[NumCores];
    int before_dp_sec[NumCores];
    int before_dp_ded[NumCores];
    int before_met;
    string access;
    string what;
    logic [127:0] stale;
    logic [127:0] data;
    row = 4;
    other = 20;
    flip_at = '{9, 64 + 5, 72 + 40, 136 + 3};
    met = '{0, 0};
    paused = 1'b1;
    verify_rows();
    for (int c = 0; c < NumCores; c++) begin
      check(raw_bad[c] == 0, $sformatf("core %0d clean before the table meets the scrubber", c));
    end

    for (int kind = 0; kind < 2; kind++) begin
      for (int d = 1; d <= 4; d++) begin
        access = "write";
        if (kind == 0) access = "read";
        what = $sformatf("table %s of row %0d in t + %0d", access, other, d);
        for (int c = 0; c < NumCores; c++) begin
          before_sec[c] = cnt_scrub_sec[c];
          before_ded[c] = cnt_scrub_ded[c];
          before_dp_sec[c] = cnt_sec[c];
          before_dp_ded[c] = cnt_ded[c];
        end
        before_met = meet_write_backs;
        clear_scrub_log();
        flip_bit(0, row, flip_at[d-1]);

        // Scrub read of the damaged row
        @(negedge clk);
        scrub_en = 1'b1;
        waited = 0;
        while (!(g_core[0].u_core.u_syn.scrub_grant && !g_core[0].u_core.u_syn.scrub_wr_req &&
                 int'(g_core[0].u_core.u_syn.scrub_row) == row) && waited < 8 * MaxRows) begin
          @(negedge clk);
          waited++;
        end
        check(waited < 8 * MaxRows, $sformatf("%s: scrub read of row %0d", what, row));
        repeat (d - 1) @(negedge clk);

        // TBL_DATA keeps what the host left in it during a read, so the read drives a stale row
        if (kind == 0) begin
          stale = random_row();
          tbl_access(1'b0, TblWeight, other, stale, data);
          check(data == wrow[0][other], $sformatf("%s returned %h, expected %h", what, data,
                                                  wrow[0][other]));
        end else load_row(0, other, random_row());

        // One more walk over every row, row 4 included
        stop_scrub_after(4 * rows_of(0) + 20);

        // A write-back granted in the acknowledge cycle is counted on the edge that ends the
        // access, so the count is taken only after the walk
        met[kind] += meet_write_backs - before_met;
        verify_rows();
        for (int c = 0; c < NumCores; c++) begin
          check(raw_bad[c] == 0, $sformatf("%s: %0d rows of core %0d differ after the walk", what,
                                           raw_bad[c], c));
          check(cnt_scrub_sec[c] - before_sec[c] == int'(c == 0), $sformatf(
                "%s: %0d scrub corrections in core %0d, expected %0d", what,
                cnt_scrub_sec[c] - before_sec[c], c, int'(c == 0)));
          check(cnt_scrub_ded[c] == before_ded[c], $sformatf(
                "%s: %0d scrub double errors in core %0d", what, cnt_scrub_ded[c] - before_ded[c],
                c));
          check(cnt_sec[c] == before_dp_sec[c] && cnt_ded[c] == before_dp_ded[c], $sformatf(
                "%s: datapath errors counted in core %0d", what, c));
        end
        reads = 0;
        foreach (scrub_read_row[0][i]) reads += int'(scrub_read_row[0][i] == row);
        check(reads >= 2, $sformatf("%s: row %0d read %0d times by the scrubber", what, row,
                                    reads));

        // Every row of core 0 through the table port
        bad = 0;
        for (int r = 0; r < rows_of(0); r++) begin
          tbl_access(1'b0, TblWeight, r, '0, data);
          if (data != wrow[0][r]) begin
            if (bad == 0) $display("%s: row %0d reads %h, expected %h", what, r, data, wrow[0][r]);
            bad++;
          end
        end
        check(bad == 0, $sformatf("%s: %0d rows of core 0 read back wrong", what, bad));

        // Both rows rewritten from the model, so a wrong row does not carry into the next case
        load_row(0, row, wrow[0][row]);
        load_row(0, other, wrow[0][other]);
      end
    end

    // Without a write-back granted in a table access's wait, the case does not test the meeting
    check(met[0] > 0, $sformatf("write-backs granted while a table read waited: %0d", met[0]));
    check(met[1] > 0, $sformatf("write-backs granted while a table write waited: %0d", met[1]));
    paused = 1'b0;
  endtask

  // After reset every scrubber starts at row 0 together, so rows with the same damage in every
  // core report in the same cycle. Each row read, write-back, counter step and IRQ_STATUS set
  // is held against the walk timing from the enable, with the memory idle.
  task automatic test_scrub_event_cycles();
    int enable_cycle;
    int single_err[NumCores][MaxRows];
    int double_err[NumCores][MaxRows];
    int exp_sec_set[$];
    int exp_ded_set[$];
    int walked;
    int wide_step;

    // Reset, with the walk at row 0 in every core
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n     <= 1'b1;
    init_busy <= 1'b1;
    repeat (InitCycles) @(posedge clk);
    init_busy <= 1'b0;
    paused = 1'b1;
    verify_rows();
    for (int c = 0; c < NumCores; c++) begin
      check(raw_bad[c] == 0, $sformatf("core %0d clean before the timed walk", c));
    end

    // Same damage in every core, more in core 0, and the last row of each core
    foreach (single_err[c, r]) begin
      single_err[c][r] = 0;
      double_err[c][r] = 0;
    end
    for (int c = 0; c < NumCores; c++) begin
      flip_bit(c, 2, 5);
      single_err[c][2] = 1;
      flip_bit(c, 5, 72 + 3);
      flip_bit(c, 5, 72 + 40);
      double_err[c][5] = 1;
      flip_bit(c, rows_of(c) - 1, 140);
      single_err[c][rows_of(c)-1] = 1;
    end
    flip_bit(0, 7, 10);
    flip_bit(0, 7, 72 + 11);
    single_err[0][7] = 1;
    flip_bit(0, 9, 20);
    flip_bit(0, 9, 72 + 1);
    flip_bit(0, 9, 72 + 2);
    double_err[0][9] = 1;

    clear_scrub_log();
    @(negedge clk);
    enable_cycle = mon_cycle - 1;
    scrub_en = 1'b1;
    repeat (4 * MaxRows + 40) @(posedge clk);
    @(negedge clk);
    scrub_en = 1'b0;
    repeat (12) @(posedge clk);

    // Every read and write-back of the walk, passes after the first included
    for (int c = 0; c < NumCores; c++) begin
      int t;
      int w;
      int bad;
      int writes;
      t = enable_cycle + 2;
      bad = 0;
      writes = 0;
      walked = scrub_read_cycle[c].size();
      for (int k = 0; k < walked; k++) begin
        int r;
        r = k % rows_of(c);
        if (scrub_read_cycle[c][k] != t || scrub_read_row[c][k] != r) begin
          if (bad == 0) begin
            $display("core %0d read %0d: row %0d in c + %0d, expected row %0d in c + %0d", c, k,
                     scrub_read_row[c][k], scrub_read_cycle[c][k] - enable_cycle, r,
                     t - enable_cycle);
          end
          bad++;
        end
        if (double_err[c][r] != 0) begin
          exp_ded_set.push_back(t + 5);
          t += 3;
        end else if (single_err[c][r] != 0) begin
          w = t + 3;
          if (writes >= scrub_write_cycle[c].size() || scrub_write_cycle[c][writes] != w) bad++;
          writes++;
          exp_sec_set.push_back(w + 3);
          single_err[c][r] = 0;
          t = w + 1;
        end else t += 3;
      end
      check(walked > rows_of(c), $sformatf("core %0d walked %0d rows", c, walked));
      check(bad == 0, $sformatf("core %0d: %0d reads or write-backs off the walk timing", c, bad));
      check(writes == scrub_write_cycle[c].size(), $sformatf(
            "core %0d: %0d write-backs, expected %0d", c, scrub_write_cycle[c].size(), writes));
    end

    // Counter steps and the first IRQ_STATUS sets
    exp_sec_set.sort();
    exp_ded_set.sort();
    check(irq_sec_first == exp_sec_set[0], $sformatf("IRQ_STATUS SEC set in c + %0d, expected c + %0d",
                                                     irq_sec_first - enable_cycle,
                                                     exp_sec_set[0] - enable_cycle));
    check(irq_ded_first == exp_ded_set[0], $sformatf("IRQ_STATUS DED set in c + %0d, expected c + %0d",
                                                     irq_ded_first - enable_cycle,
                                                     exp_ded_set[0] - enable_cycle));
    wide_step = 0;
    for (int kind = 0; kind < 2; kind++) begin
      int expect_set[$];
      change_t seen[$];
      int bad;
      int last;
      expect_set = kind == 0 ? exp_sec_set : exp_ded_set;
      seen = kind == 0 ? sec_count_change : ded_count_change;
      bad = 0;
      last = 0;
      foreach (seen[i]) begin
        int expected;
        expected = 0;
        foreach (expect_set[e]) expected += int'(expect_set[e] <= seen[i].cycle);
        if (seen[i].value != expected) bad++;
        if (seen[i].value - last == NumCores) wide_step++;
        last = seen[i].value;
      end
      foreach (expect_set[e]) begin
        bit found;
        found = 0;
        foreach (seen[i]) found |= seen[i].cycle == expect_set[e];
        if (!found) bad++;
      end
      check(bad == 0 && seen.size() > 0, $sformatf(
            "%s counter: %0d steps off the event set cycles", kind == 0 ? "SCRUB_CORRECTED" :
            "SCRUB_DED", bad));
      check(last == expect_set.size(), $sformatf("%s counter ends at %0d, expected %0d",
                                                 kind == 0 ? "SCRUB_CORRECTED" : "SCRUB_DED",
                                                 last, expect_set.size()));
    end
    check(wide_step >= 2, $sformatf(
          "events of all %0d cores in one cycle counted in one step %0d times", NumCores, wide_step));

    // Restore the damaged rows
    for (int c = 0; c < NumCores; c++) load_row(c, 5, wrow[c][5]);
    load_row(0, 9, wrow[0][9]);
    verify_rows();
    for (int c = 0; c < NumCores; c++) check(raw_bad[c] == 0, $sformatf("core %0d restored", c));
    paused = 1'b0;
  endtask

  // Reset in the middle of a step, a table read in the first cycle after it, then a window.
  // Per-neuron parameters rewritten between windows, and steps that alternate between the
  // scalar and the per-neuron set, so every compare follows a change of the selects.
  task automatic test_param_change();
    for (int round = 0; round < 2; round++) begin
      paused = 1'b1;
      load_neurons(100, 1500);
      paused = 1'b0;
      run_window(1, 3, NumInputs);
      check_state_zero("per-neuron window after a table write");
    end
    for (int s = 0; s < 8; s++) random_step(s % 2, s == 7, NumInputs);
    repeat (12) @(posedge clk);
    check_state_zero("alternating parameter sets");
  endtask

  task automatic test_reset();
    int waited;
    logic [127:0] data;
    fork
      random_step(0, 1'b0, 48);
    join_none
    repeat (30) @(posedge clk);
    disable fork;
    ev_valid   <= 1'b0;
    fire_valid <= 1'b0;
    rst_n      <= 1'b0;
    repeat (3) @(posedge clk);
    for (int c = 0; c < NumCores; c++) begin
      exp_fire[c].delete();
      exp_wb[c].delete();
      exp_spk[c].delete();
    end
    exp_ro.delete();
    clear_model_state();

    paused    <= 1'b1;
    rst_n     <= 1'b1;
    init_busy <= 1'b1;
    tbl_req   <= 1'b1;
    tbl_we    <= 1'b0;
    tbl_sel   <= TblWeight;
    tbl_index <= 12'(RoCore * 512 + 5);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (tbl.ack[NumPorts+RoCore] == 1'b0 && waited < 64);
    data = tbl.rdata[NumPorts+RoCore];
    tbl_req <= 1'b0;
    check(waited == 4 && data == wrow[RoCore][5], $sformatf(
          "read in the first cycle after reset took %0d cycles", waited));
    repeat (InitCycles) @(posedge clk);
    init_busy <= 1'b0;
    paused    <= 1'b0;
    run_window(1, 3, 32);
    check_state_zero("window after reset");
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    logic [127:0] data;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    clear_model_state();
    foreach (pq_tb[i]) pq_tb[i] = '0;

    // Reset and init
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    init_busy <= 1'b1;
    repeat (InitCycles) @(posedge clk);
    init_busy <= 1'b0;

    // Model load and read-back
    for (int c = 0; c < NumCores; c++) begin
      for (int r = 0; r < rows_of(c); r++) load_row(c, r, random_row());
    end
    for (int c = 0; c < NumCores; c++) begin
      bit same;
      same = 1'b1;
      for (int r = 0; r < rows_of(c); r += 7) begin
        tbl_access(1'b0, TblWeight, c * 512 + r, '0, data);
        same &= data == wrow[c][r];
      end
      check(same, $sformatf("weight read-back of core %0d", c));
    end
    load_neurons(200, 3000);
    begin
      bit same;
      same = 1'b1;
      for (int n = 0; n < L1Neurons; n += 3) begin
        tbl_access(1'b0, TblNeuron, n, '0, data);
        same &= data == 128'(thr_tbl[0][n] | (decay_tbl[0][n] << 16));
      end
      tbl_access(1'b0, TblNeuron, 2 * 256 + Classes - 1, '0, data);
      same &= data == 128'(thr_tbl[2][Classes-1] | (decay_tbl[2][Classes-1] << 16));
      check(same, "neuron table read-back");
    end

    // Parameter sets
    pq_tb[0].l1 = layer_cfg(8'hC0, 1'b0, 1'b0, 1'b0, 1'b0, 1024);
    pq_tb[0].l2 = layer_cfg(8'hD0, 1'b0, 1'b0, 1'b0, 1'b0, 900);
    pq_tb[0].ro = layer_cfg(8'hE0, 1'b0, 1'b0, 1'b0, 1'b0, 1024);
    pq_tb[0].recur_en = 1'b1;
    pq_tb[0].ro_spike_mode = 1'b0;
    pq_tb[1].l1 = layer_cfg(8'h80, 1'b0, 1'b1, 1'b1, 1'b1, 1024);
    pq_tb[1].l2 = layer_cfg(8'h90, 1'b0, 1'b1, 1'b1, 1'b1, 1024);
    pq_tb[1].ro = layer_cfg(8'hA0, 1'b0, 1'b1, 1'b1, 1'b1, 1024);
    pq_tb[1].recur_en = 1'b1;
    pq_tb[1].ro_spike_mode = 1'b1;
    pq_tb[2].l1 = layer_cfg(8'h00, 1'b1, 1'b0, 1'b0, 1'b0, 2000);
    pq_tb[2].l2 = layer_cfg(8'h00, 1'b1, 1'b0, 1'b0, 1'b1, 700);
    pq_tb[2].ro = layer_cfg(8'h00, 1'b1, 1'b0, 1'b0, 1'b0, 1024);
    pq_tb[2].recur_en = 1'b0;
    pq_tb[2].ro_spike_mode = 1'b1;

    // Random windows: scalar subtract, per-neuron zero reset, IF
    paused = 1'b0;
    run_window(0, 6, 48);
    check_state_zero("scalar window");
    run_window(1, 5, NumInputs);
    check_state_zero("per-neuron window");
    run_window(2, 5, 24);
    check_state_zero("IF window");
    run_window(0, 4, NumInputs);

    test_secded();
    test_scrub();
    test_scrub_cancel();
    test_parity();
    test_flip_overwritten();
    test_flip_next_window();
    test_flip_compares();

    // Reload the rows the directed cases changed, then finish with mixed windows
    paused = 1'b1;
    for (int r = 0; r < 24; r++) begin
      for (int c = 0; c < NumCores; c++) load_row(c, r, random_row());
    end
    load_row(0, W2Base, random_row());
    paused = 1'b0;
    test_rounding();
    test_saturation();
    paused = 1'b1;
    for (int r = 0; r < 12; r++) begin
      for (int c = 0; c < NumCores; c++) load_row(c, r, random_row());
    end
    paused = 1'b0;
    for (int w = 0; w < 6; w++) run_window(w % 3, $urandom_range(6, 1), 32);
    test_sec_sweep();
    test_secded_positions();
    test_secded_halves();
    test_scrub_upper_rows();
    test_param_change();
    test_reset();
    test_scrub_reload();
    test_scrub_meets_table();
    test_scrub_event_cycles();

    repeat (20) @(posedge clk);
    for (int c = 0; c < NumCores; c++) begin
      check(exp_fire[c].size() == 0 && exp_wb[c].size() == 0, $sformatf(
            "core %0d: every compare and write-back seen", c));
    end
    check(exp_ro.size() == 0, "every readout row seen");
    $display("%0d cycles, %0d layer 1 spikes, %0d layer 2 spikes", cycles, spikes1, spikes2);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (2_000_000) @(posedge clk);
    check(0, "watchdog");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
