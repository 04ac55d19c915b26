// Unit testbench of the register block.
module tb_cb_regs;
  import cb_pkg::*;

  parameter int NumPorts = NumPortsFull;
  parameter int ChPerPort = ChPerPortFull;
  parameter int NumCores = NumCoresFull;
  parameter int CoreLanes = CoreLanesFull;

  localparam int NumCh = NumPorts * ChPerPort;
  localparam int NumInputs = NumCh;
  localparam int NumTargets = NumPorts + NumCores;
  localparam int L1Size = NumCores * CoreLanes;
  localparam int L2Size = (NumCores / 2) * CoreLanes;
  localparam int RoSize = CoreLanes;
  localparam int RoCore = NumCores / 2;
  localparam int NumCounters = 29;
  localparam int Watchdog = 2_000_000;

  // ==========================================================================
  // REGISTER MAP, as the software header states it
  // ==========================================================================
  localparam logic [15:0] Id = 16'h000;
  localparam logic [15:0] Ctrl = 16'h004;
  localparam logic [15:0] Status = 16'h008;
  localparam logic [15:0] Commit = 16'h00C;
  localparam logic [15:0] WinLength = 16'h010;
  localparam logic [15:0] StepPeriod = 16'h014;
  localparam logic [15:0] HitLatency = 16'h018;
  localparam logic [15:0] ReleaseDelay = 16'h01C;
  localparam logic [15:0] L1Cfg = 16'h020;
  localparam logic [15:0] L1Thr = 16'h024;
  localparam logic [15:0] L2Cfg = 16'h028;
  localparam logic [15:0] L2Thr = 16'h02C;
  localparam logic [15:0] RoCfg = 16'h030;
  localparam logic [15:0] RoThr = 16'h034;
  localparam logic [15:0] ClassThr = 16'h038;
  localparam logic [15:0] TrigClassMask = 16'h03C;
  localparam logic [15:0] TrigLogitThr = 16'h040;
  localparam logic [15:0] TrigLatency = 16'h044;
  localparam logic [15:0] ShedInputs = 16'h048;
  localparam logic [15:0] ShedSpikes1 = 16'h04C;
  localparam logic [15:0] ShedSpikes2 = 16'h050;
  localparam logic [15:0] MaskCfg = 16'h060;
  localparam logic [15:0] ReleaseSteps = 16'h064;
  localparam logic [15:0] StepBudget = 16'h068;
  localparam logic [15:0] IrqStatus = 16'h080;
  localparam logic [15:0] IrqEnable = 16'h084;
  localparam logic [15:0] CounterBase = 16'h100;
  localparam logic [15:0] MaskStatus = 16'h200;
  localparam logic [15:0] StuckStatus = 16'h220;
  localparam logic [15:0] TblIndex = 16'h300;
  localparam logic [15:0] TblData0 = 16'h304;
  localparam logic [15:0] TblCmd = 16'h314;

  // Counter order at 0x100 + 4 * n
  typedef enum int {
    CAccepted,
    CRejParity,
    CRejRange,
    CRejTimestamp,
    CRejDuplicate,
    CRejThreshold,
    CMasked,
    CBinned,
    CShed,
    CWinOpened,
    CWinRefused,
    CReleaseMiss,
    CSteps,
    CShedSteps,
    CSpikesDropped,
    CStepOverrun,
    CStepMax,
    CRecords,
    CRecordsDropped,
    CTriggers,
    CTrigLate,
    CTrigDropped,
    CSecCorrected,
    CDed,
    CParityErrors,
    CScrubCorrected,
    CScrubDed,
    CPoolStall,
    CStuckEvents
  } counter_e;

  typedef enum int {
    AccRO,
    AccRW,
    AccWO,
    AccW1C
  } access_e;

  typedef struct {
    logic [15:0]     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;    // writable bits
    bit              ranged;  // whole word must lie in [low, high]
    int              low;
    int              high;
  } reg_desc_t;

  reg_desc_t regs[$];

  function automatic void add_reg(logic [15:0] addr, access_e access, logic [31:0] reset,
                                  logic [31:0] mask, bit ranged = 0, int low = 0, int high = 0);
    reg_desc_t d;
    d.addr = addr;
    d.access = access;
    d.reset = reset;
    d.mask = mask;
    d.ranged = ranged;
    d.low = low;
    d.high = high;
    regs.push_back(d);
  endfunction

  function automatic void build_map();
    add_reg(Id, AccRO, 32'hCB5E_0100, '0);
    add_reg(Ctrl, AccRW, 32'h1, 32'h3);
    add_reg(Commit, AccWO, 32'h0, 32'h0);
    add_reg(WinLength, AccRW, 256, 32'h1FF, 1, 1, 256);
    add_reg(StepPeriod, AccRW, 96, 32'h3FF, 1, 72, 1023);
    add_reg(HitLatency, AccRW, 96, 32'h3FF, 1, 0, 1023);
    add_reg(ReleaseDelay, AccRW, 384, 32'hFFF, 1, 0, 4095);
    add_reg(L1Cfg, AccRW, 32'hC0, 32'hFFF);
    add_reg(L1Thr, AccRW, 1024, 32'h7FFF, 1, 1, 32767);
    add_reg(L2Cfg, AccRW, 32'hC0, 32'h1FFF);
    add_reg(L2Thr, AccRW, 1024, 32'h7FFF, 1, 1, 32767);
    add_reg(RoCfg, AccRW, 32'hC0, 32'h7FFF);
    add_reg(RoThr, AccRW, 1024, 32'h7FFF, 1, 1, 32767);
    add_reg(ClassThr, AccRW, 32'h1000, 32'hFFFF);
    add_reg(TrigClassMask, AccRW, 32'hFFFF, 32'hFFFF);
    add_reg(TrigLogitThr, AccRW, 32'h0, 32'hFFFF);
    add_reg(TrigLatency, AccRW, 0, 32'h3FF, 1, 0, 1023);
    add_reg(ShedInputs, AccRW, 40, 32'h1FF);
    add_reg(ShedSpikes1, AccRW, 16, 32'hFF);
    add_reg(ShedSpikes2, AccRW, 8, 32'h7F);
    add_reg(MaskCfg, AccRW, 32'h0020_0830, 32'h00FF_7F7F);
    add_reg(ReleaseSteps, AccRW, 128, 32'hFFFF);
    add_reg(StepBudget, AccRW, 96, 32'hFFFF);
    add_reg(IrqStatus, AccW1C, 0, 32'hFFF);
    add_reg(IrqEnable, AccRW, 0, 32'hFFF);
    for (int i = 0; i < NumCounters; i++) add_reg(CounterBase + 16'(4 * i), AccRO, 0, '0);
    for (int k = 0; k < 8; k++) add_reg(MaskStatus + 16'(4 * k), AccRO, 0, '0);
    for (int k = 0; k < 8; k++) add_reg(StuckStatus + 16'(4 * k), AccW1C, 0, '0);
    add_reg(TblIndex, AccRW, 0, 32'h0003_0FFF);
    for (int k = 0; k < 4; k++) add_reg(TblData0 + 16'(4 * k), AccRW, 0, 32'hFFFF_FFFF);
    add_reg(TblCmd, AccWO, 0, '0);
  endfunction

  function automatic bit is_mapped(logic [15:0] addr);
    if (addr == Status) return 1;
    foreach (regs[i]) if (regs[i].addr == addr) return 1;
    return 0;
  endfunction

  // ==========================================================================
  // CLOCK, RESET, DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  cb_apb_if apb ();
  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_tbl_if #(.NumTargets(NumTargets)) tbl ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();
  logic irq;

  cb_regs #(
      .NumPorts  (NumPorts),
      .ChPerPort (ChPerPort),
      .NumCores  (NumCores),
      .CoreLanes (CoreLanes),
      .NumTargets(NumTargets)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb),
      .cfg  (cfg),
      .tbl  (tbl),
      .stat (stat),
      .irq  (irq)
  );

  // ==========================================================================
  // RESULTS
  // ==========================================================================
  int errors = 0;
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("  mismatch at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void check_eq(logic [127:0] got, logic [127:0] exp, string what);
    check(got === exp, $sformatf("%s got %0h expected %0h", what, got, exp));
  endfunction

  task automatic finish_test(string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
    errors = 0;
  endtask

  initial begin
    #(Watchdog * 10);
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  // ==========================================================================
  // STATUS SOURCES
  // ==========================================================================
  task automatic clear_pulses();
    stat.hit_accepted = '0;
    stat.rej_parity = '0;
    stat.rej_range = '0;
    stat.rej_timestamp = '0;
    stat.rej_duplicate = '0;
    stat.rej_threshold = '0;
    stat.masked = '0;
    stat.stuck_event = '0;
    stat.win_opened = 1'b0;
    stat.win_refused = 1'b0;
    stat.release_miss = 1'b0;
    stat.pool_stall = 1'b0;
    stat.step_done = 1'b0;
    stat.shed_step = 1'b0;
    stat.sec = '0;
    stat.ded = '0;
    stat.parity = '0;
    stat.scrub_sec = '0;
    stat.scrub_ded = '0;
    stat.rec_written = 1'b0;
    stat.rec_dropped = 1'b0;
    stat.trig_issued = 1'b0;
    stat.trig_late = 1'b0;
    stat.trig_dropped = 1'b0;
    stat.degraded = 1'b0;
  endtask

  task automatic clear_inputs();
    clear_pulses();
    stat.mask_state = '0;
    stat.stuck_state = '0;
    stat.window_open = 1'b0;
    stat.backlog = '0;
    stat.step_cycles = '0;
    stat.binned_hits = '0;
    stat.shed_hits = '0;
    stat.spikes_dropped = '0;
    stat.seq_busy = 1'b0;
    cfg.ws_accept = 1'b0;
    cfg.ws_refuse = 1'b0;
    cfg.rec_done = 1'b0;
  endtask

  initial begin
    clear_inputs();
    cfg.rec_pq_idx = '0;
  end

  // ==========================================================================
  // TABLE TARGETS
  // ==========================================================================
  logic [127:0] table_mem        [string];
  int           ack_delay = 0;
  int           tbl_requests = 0;
  int           req_age = 0;
  bit           req_acked = 0;
  int           last_target = -1;
  logic [127:0] last_wdata;
  bit           last_we;

  function automatic string table_key(tbl_sel_e sel, int index);
    return $sformatf("%0d:%0d", sel, index);
  endfunction

  function automatic logic [127:0] table_fill(tbl_sel_e sel, int index);
    return {32'h5A00_0000 | index, 32'hC3C3_0000 | sel, ~32'(index), 32'(index) * 32'h9E37_79B9};
  endfunction

  function automatic int target_of(tbl_sel_e sel, int index);
    int layer;
    int neuron;
    case (sel)
      TblChannel: return index / ChPerPort;
      TblWeight:  return NumPorts + index / 512;
      default: begin
        layer  = index / 256;
        neuron = index % 256;
        if (layer == 2) return NumPorts + RoCore;
        return NumPorts + neuron / CoreLanes;
      end
    endcase
  endfunction

  initial begin
    tbl.ack   = '0;
    tbl.rdata = '0;
  end

  always @(negedge clk) begin
    int t;
    string key;
    tbl.ack = '0;
    for (int i = 0; i < NumTargets; i++) tbl.rdata[i] = {4{32'hBAD0_0000 | 32'(i)}};
    if (!tbl.req) begin
      req_age   = 0;
      req_acked = 0;
    end else if (!req_acked) begin
      if (req_age >= ack_delay) begin
        t = target_of(tbl.sel, int'(tbl.index));
        key = table_key(tbl.sel, int'(tbl.index));
        tbl.ack[t] = 1'b1;
        if (tbl.we) table_mem[key] = tbl.wdata;
        tbl.rdata[t] = table_mem.exists(key) ? table_mem[key] :
            table_fill(tbl.sel, int'(tbl.index));
        tbl_requests++;
        req_acked = 1;
        last_target = t;
        last_wdata = tbl.wdata;
        last_we = tbl.we;
      end
      req_age++;
    end
  end

  // ==========================================================================
  // APB MANAGER
  // ==========================================================================
  // Every drive happens at a falling edge; a transfer returns at the falling edge after it
  // completed with the bus idle, so the next transfer can start back to back.
  int last_waits;
  int last_done_cycle;

  initial begin
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
  end

  task automatic apb_xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = write;
    apb.paddr = addr;
    apb.pwdata = write ? wdata : 32'hDEAD_BEEF;
    apb.pstrb = write ? strb : 4'h0;
    apb.pprot = 3'($urandom);
    @(negedge clk);
    apb.penable = 1'b1;
    waits = 0;
    while (!apb.pready) begin
      @(negedge clk);
      waits++;
      if (waits > 10000) begin
        check(0, $sformatf("APB access to %0h never completes", addr));
        break;
      end
    end
    rdata = apb.prdata;
    err = apb.pslverr;
    last_waits = waits;
    last_done_cycle = cycle;
    // Wait states: one for every read, none for a write other than a table command
    if (!write) check(waits == 1, $sformatf("read of %0h waited %0d cycles", addr, waits));
    else if (addr != TblCmd) check(waits == 0, $sformatf("write of %0h waited %0d", addr, waits));
    @(posedge clk);
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit exp_err = 0);
    logic [31:0] rdata;
    bit err;
    apb_xfer(1, addr, data, 4'hF, rdata, err);
    check(err == exp_err, $sformatf(
          "write %0h <= %0h slverr %0b expected %0b", addr, data, err, exp_err));
    if (!err) model_write(addr, data);
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb_xfer(0, addr, '0, 4'h0, data, err);
    check(!err, $sformatf("read %0h slverr", addr));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] exp, input string what);
    logic [31:0] data;
    rd(addr, data);
    check_eq(data, exp, $sformatf("%s (%0h)", what, addr));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Setup and first access cycle of a write, left open for the caller to end
  task automatic open_write(input logic [15:0] addr, input logic [31:0] data);
    apb.psel   = 1'b1;
    apb.pwrite = 1'b1;
    apb.paddr  = addr;
    apb.pwdata = data;
    apb.pstrb  = 4'hF;
    @(negedge clk);
    apb.penable = 1'b1;
  endtask

  // ==========================================================================
  // RESET
  // ==========================================================================
  task automatic do_reset(input bit wait_init = 1);
    @(negedge clk);
    rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    clear_inputs();
    ack_delay = 0;
    table_mem.delete();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (wait_init) repeat (InitCycles + 2) @(negedge clk);
  endtask

  // ==========================================================================
  // PARAMETER MODEL
  // ==========================================================================
  // Expected shadow set and queue, kept from the writes this testbench makes.
  win_params_t shadow_model;
  int          period_model;
  bit          pend_model;
  int          pq_period_model[PqDepth];
  int          pq_cost_model  [PqDepth];
  bit          pq_valid_model [PqDepth];
  int          pq_users_model [PqDepth];
  win_params_t pq_params_model[PqDepth];
  int          newest_model;
  bit          pause_model;
  int          windows_model  [      $];  // entry of every window whose record is outstanding

  function automatic layer_cfg_t layer_from(logic [31:0] word, logic [14:0] thr);
    layer_cfg_t l;
    l.decay = word[7:0];
    l.if_mode = word[8];
    l.reset_zero = word[9];
    l.per_neuron_decay = word[10];
    l.per_neuron_thr = word[11];
    l.thr = thr;
    return l;
  endfunction

  function automatic void model_reset();
    shadow_model = '0;
    shadow_model.l1 = layer_from(32'hC0, 15'd1024);
    shadow_model.l2 = layer_from(32'hC0, 15'd1024);
    shadow_model.ro = layer_from(32'hC0, 15'd1024);
    shadow_model.rule = RuleArgmax;
    shadow_model.class_thr = 16'h1000;
    shadow_model.trig_class_mask = 16'hFFFF;
    shadow_model.shed_inputs = 40;
    shadow_model.shed_spikes1 = 16;
    shadow_model.shed_spikes2 = 8;
    period_model = 96;
    pend_model = 1;
    newest_model = -1;
    pause_model = 1;
    for (int i = 0; i < PqDepth; i++) begin
      pq_valid_model[i] = 0;
      pq_users_model[i] = 0;
    end
    windows_model.delete();
  endfunction

  // Every accepted shadow write withdraws a pending commit
  function automatic void model_write(logic [15:0] addr, logic [31:0] data);
    if (addr >= WinLength && addr <= ShedSpikes2) pend_model = 0;
    if (addr == StepPeriod) period_model = int'(data[9:0]);
  endfunction

  function automatic int cost_of(win_params_t params);
    return 18 + int'(params.shed_inputs) + int'(params.shed_spikes1) + int'(params.shed_spikes2);
  endfunction

  // COMMIT rule: the shadows against themselves and every allocated entry, both ways
  function automatic bit model_commit_ok();
    int cost = cost_of(shadow_model);
    if (cost >= period_model) return 0;
    for (int i = 0; i < PqDepth; i++) begin
      if (pq_valid_model[i] && (cost >= pq_period_model[i] || pq_cost_model[i] >= period_model))
        return 0;
    end
    return 1;
  endfunction

  function automatic bit model_blocked();
    return pend_model ? model_used() == PqDepth : model_used() == 0;
  endfunction

  function automatic int model_used();
    int n = 0;
    for (int i = 0; i < PqDepth; i++) n += pq_valid_model[i];
    return n;
  endfunction

  function automatic int model_next();
    return (newest_model + 1) % PqDepth;
  endfunction

  function automatic void model_free();
    for (int i = 0; i < PqDepth; i++)
    if (pq_valid_model[i] && pq_users_model[i] == 0 && i != newest_model) pq_valid_model[i] = 0;
  endfunction

  // Shadow write through APB, with the model following the map
  task automatic wr_shadow(input logic [15:0] addr, input logic [31:0] data);
    wr(addr, data);
    case (addr)
      L1Cfg: shadow_model.l1 = layer_from(data, shadow_model.l1.thr);
      L1Thr: shadow_model.l1.thr = data[14:0];
      L2Cfg: begin
        shadow_model.l2 = layer_from(data, shadow_model.l2.thr);
        shadow_model.recur_en = data[12];
      end
      L2Thr: shadow_model.l2.thr = data[14:0];
      RoCfg: begin
        shadow_model.ro = layer_from(data, shadow_model.ro.thr);
        shadow_model.ro_spike_mode = data[12];
        shadow_model.rule = rule_e'(data[14:13]);
      end
      RoThr: shadow_model.ro.thr = data[14:0];
      ClassThr: shadow_model.class_thr = data[15:0];
      TrigClassMask: shadow_model.trig_class_mask = data[15:0];
      TrigLogitThr: shadow_model.trig_logit_thr = data[15:0];
      TrigLatency: shadow_model.trig_latency = data[9:0];
      ShedInputs: shadow_model.shed_inputs = data[8:0];
      ShedSpikes1: shadow_model.shed_spikes1 = data[7:0];
      ShedSpikes2: shadow_model.shed_spikes2 = data[6:0];
      default: ;
    endcase
  endtask

  // The expectation is stated by the caller and must agree with the model
  task automatic commit_expect(input bit refused, input string what);
    check(model_commit_ok() == !refused, {"model disagrees: ", what});
    wr(Commit, 32'h1, refused);
    if (!refused) pend_model = 1;
    check_eq(cfg.ws_commit_pending, pend_model, {"pending after COMMIT: ", what});
  endtask

  task automatic do_commit();
    commit_expect(0, "commit");
  endtask

  task automatic set_caps(input int inputs, input int spikes1, input int spikes2);
    wr_shadow(ShedInputs, 32'(inputs));
    wr_shadow(ShedSpikes1, 32'(spikes1));
    wr_shadow(ShedSpikes2, 32'(spikes2));
  endtask

  // Binner partner: decides on a window_start from the refusal rules that involve the registers
  task automatic window_start(output bit accepted, output int entry);
    bit refuse;
    check(cfg.ws_commit_pending == pend_model, "commit pending");
    check(cfg.ws_pq_full == model_blocked(), "no entry for the start");
    refuse = cfg.ws_pause || cfg.init_busy || cfg.ws_pq_full;
    check(refuse == (pause_model || model_blocked()), "refusal");
    entry = -1;
    accepted = !refuse;
    if (!refuse) begin
      entry = pend_model ? model_next() : newest_model;
      check(int'(cfg.ws_pq_idx) == entry, $sformatf(
            "ws_pq_idx %0d expected %0d", cfg.ws_pq_idx, entry));
      if (pend_model) begin
        pq_valid_model[entry] = 1;
        pq_params_model[entry] = shadow_model;
        pq_period_model[entry] = period_model;
        pq_cost_model[entry] = cost_of(shadow_model);
        newest_model = entry;
        pend_model = 0;
      end
      pq_users_model[entry]++;
      windows_model.push_back(entry);
      cfg.ws_accept = 1'b1;
    end else begin
      cfg.ws_refuse = 1'b1;
    end
    @(negedge clk);
    cfg.ws_accept = 1'b0;
    cfg.ws_refuse = 1'b0;
    model_free();
    if (accepted) begin
      check(cfg.pq[entry] === pq_params_model[entry], $sformatf("entry %0d contents", entry));
    end
  endtask

  // Trigger partner: retires the oldest outstanding record
  task automatic record_done();
    int entry;
    entry = windows_model.pop_front();
    cfg.rec_done = 1'b1;
    cfg.rec_pq_idx = PqW'(entry);
    @(negedge clk);
    cfg.rec_done = 1'b0;
    pq_users_model[entry]--;
    model_free();
  endtask

  task automatic set_pause(input bit pause);
    wr(Ctrl, 32'(pause));
    pause_model = pause;
  endtask

  // A window start that must be accepted on the given entry
  task automatic start_on(input int expected, input string what);
    bit accepted;
    int entry;
    window_start(accepted, entry);
    check(accepted && entry == expected, what);
  endtask

  // A write whose access completes in the cycle of a window start
  task automatic write_at_start(input logic [15:0] addr, input logic [31:0] data, output bit err,
                                output bit accepted, output int entry);
    logic [31:0] rdata;
    fork
      apb_xfer(1, addr, data, 4'hF, rdata, err);
      begin
        @(negedge clk);
        window_start(accepted, entry);
      end
    join
  endtask

  task automatic check_queue(input string what);
    logic [31:0] status;
    rd(Status, status);
    check(int'(status[18:16]) == model_used(), $sformatf(
          "%s: PQ_USED %0d expected %0d", what, status[18:16], model_used()));
    check_eq(status[4], pend_model, {what, ": COMMIT_PENDING"});
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic t_reset_values();
    logic [31:0] data;
    do_reset(0);
    idle(4);
    rd(Status, data);
    check_eq(data, 32'h18, "STATUS during init");
    idle(InitCycles);
    foreach (regs[i]) begin
      if (regs[i].access == AccWO) rd_check(regs[i].addr, 0, "write-only reads 0");
      else rd_check(regs[i].addr, regs[i].reset, "reset value");
    end
    rd_check(Status, 32'h11, "STATUS after init");
    check(irq == 1'b0, "irq after reset");
    finish_test("reset_values");
  endtask

  task automatic t_first_cycle();
    logic [31:0] data;
    bit err;
    // Setup in cycle 0, the first cycle after reset
    do_reset(0);
    check(cycle == 0, $sformatf("aligned to cycle 0, at %0d", cycle));
    apb_xfer(1, Ctrl, 32'h2, 4'hF, data, err);
    check(!err && last_waits == 0 && last_done_cycle == 1, "write in the first cycle");
    apb_xfer(0, Ctrl, '0, 4'h0, data, err);
    check_eq(data, 32'h2, "first write took effect");

    // Setup sampled by the last reset edge, access by cycle 0: decoded late, so a read answers
    // after two wait states
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    apb.psel   = 1'b1;
    apb.pwrite = 1'b0;
    apb.paddr  = Id;
    apb.pstrb  = '0;
    @(negedge clk);
    check(apb.pready == 1'b0, "pready low in reset");
    rst_n = 1'b1;
    apb.penable = 1'b1;
    check(apb.pready == 1'b0, "late decode wait state");
    @(negedge clk);
    check(apb.pready == 1'b0, "read multiplexer wait state");
    @(negedge clk);
    check(apb.pready == 1'b1 && apb.prdata == 32'hCB5E_0100, "late decode answer");
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    idle(2);
    finish_test("first_cycle_access");
  endtask

  task automatic t_init_busy();
    int high = 0;
    int first_low = -1;
    do_reset(0);
    for (int i = 0; i < InitCycles + 20; i++) begin
      if (cfg.init_busy) begin
        high++;
        check(first_low < 0, "init_busy rises again");
      end else if (first_low < 0) begin
        first_low = cycle;
      end
      @(negedge clk);
    end
    check(high == InitCycles, $sformatf("init_busy high for %0d cycles", high));
    check(first_low == InitCycles, $sformatf("init_busy falls at cycle %0d", first_low));
    finish_test("init_busy");
  endtask

  task automatic t_access_types();
    logic [31:0] data;
    logic [31:0] value;
    bit err;
    logic [15:0] holes[$] = '{
        16'h054,
        16'h058,
        16'h05C,
        16'h06C,
        16'h07C,
        16'h088,
        16'h0FC,
        16'h174,
        16'h1FC,
        16'h240,
        16'h2FC,
        16'h318,
        16'h400,
        16'hFFFC,
        16'h002,
        16'h005,
        16'h103,
        16'h30A
    };
    do_reset();
    foreach (regs[i]) begin
      case (regs[i].access)
        AccRW: begin
          for (int n = 0; n < 4; n++) begin
            value = $urandom & regs[i].mask;
            if (regs[i].addr == Ctrl) value[0] = 1'b1;
            if (regs[i].ranged) value = regs[i].low + ($urandom % (regs[i].high - regs[i].low + 1));
            wr(regs[i].addr, regs[i].ranged ? value : (value | ~regs[i].mask));
            rd_check(regs[i].addr, value & regs[i].mask, "read back");
          end
          // Partial strobes end in an error and leave the register alone
          rd(regs[i].addr, value);
          apb_xfer(1, regs[i].addr, ~value, 4'h7, data, err);
          check(err, "pstrb 7 error");
          apb_xfer(1, regs[i].addr, ~value, 4'h0, data, err);
          check(err, "pstrb 0 error");
          rd_check(regs[i].addr, value, "unchanged after partial strobe");
        end
        AccRO: begin
          rd(regs[i].addr, value);
          wr(regs[i].addr, 32'hFFFF_FFFF, 1);
          rd_check(regs[i].addr, value, "read-only unchanged");
        end
        AccWO:   rd_check(regs[i].addr, 0, "write-only reads 0");
        default: ;
      endcase
    end
    rd(Status, value);
    wr(Status, 32'hFFFF_FFFF, 1);
    rd_check(Status, value, "STATUS unchanged");

    foreach (holes[i]) begin
      apb_xfer(0, holes[i], '0, 4'h0, data, err);
      check(err && data == 0, $sformatf("read of hole %0h", holes[i]));
      apb_xfer(1, holes[i], 32'h1, 4'hF, data, err);
      check(err, $sformatf("write of hole %0h", holes[i]));
    end
    finish_test("access_types");
  endtask

  task automatic t_ranges();
    logic [31:0] keep;
    do_reset();
    foreach (regs[i]) begin
      if (!regs[i].ranged) continue;
      rd(regs[i].addr, keep);
      if (regs[i].low > 0) wr(regs[i].addr, regs[i].low - 1, 1);
      wr(regs[i].addr, regs[i].high + 1, 1);
      wr(regs[i].addr, 32'h8000_0000 | regs[i].low, 1);
      rd_check(regs[i].addr, keep, "unchanged after range error");
      wr(regs[i].addr, regs[i].low);
      rd_check(regs[i].addr, regs[i].low, "low bound");
      wr(regs[i].addr, regs[i].high);
      rd_check(regs[i].addr, regs[i].high, "high bound");
    end
    finish_test("shadow_ranges");
  endtask

  task automatic t_commit_rule();
    bit accepted;
    int entry;
    do_reset();

    // Queue empty, so only the shadows count. 18 + caps = P - 1 is allowed, = P is not
    wr(StepPeriod, 100);
    set_caps(50, 20, 11);
    commit_expect(0, "caps 50+20+11+18 = 99 at period 100");
    check_queue("commit accepted");
    wr_shadow(ShedSpikes2, 12);
    check_queue("shadow write withdraws the commit");
    wr(Commit, 0);
    check_queue("bit 0 clear has no effect");
    commit_expect(1, "caps 50+20+12+18 = 100 at period 100");
    check_queue("refused commit leaves nothing pending");

    // Nothing pending and nothing allocated: the start has no set to run on
    set_pause(0);
    window_start(accepted, entry);
    check(!accepted, "start refused with nothing committed after reset");
    wr_shadow(ShedSpikes2, 11);
    do_commit();
    start_on(0, "start after the COMMIT");
    check_queue("after first window");
    wr(Commit, 32'hFFFF_FFFE);
    check_queue("bit 0 clear has no effect on an empty pending");
    finish_test("commit_shed_cap");
  endtask

  // Caps against the STEP_PERIOD of allocated entries, both ways, at the boundary
  task automatic t_commit_mixed();
    do_reset();
    set_pause(0);

    // Entry 0 at P 200 with cost 150, entry 1 at P 400 with cost 82, one window each
    wr(StepPeriod, 200);
    set_caps(100, 20, 12);
    commit_expect(0, "entry 0 set");
    start_on(0, "entry 0 allocated");
    wr(StepPeriod, 400);
    set_caps(40, 16, 8);
    commit_expect(0, "entry 1 set");
    start_on(1, "entry 1 allocated");

    // Shadow cost against the period of entry 0
    set_caps(150, 20, 12);
    commit_expect(1, "shadow cost 200 at entry 0 period 200");
    wr_shadow(ShedInputs, 149);
    commit_expect(0, "shadow cost 199 at entry 0 period 200");

    // Cost of entry 0 against the shadow period
    set_caps(40, 16, 8);
    wr(StepPeriod, 150);
    commit_expect(1, "entry 0 cost 150 at shadow period 150");
    wr(StepPeriod, 151);
    commit_expect(0, "entry 0 cost 150 at shadow period 151");
    check_queue("two entries and a pending set");

    // Entry 0 freed by its record, so neither boundary is refused any more
    record_done();
    idle(1);
    check_queue("entry 0 freed");
    check(!pq_valid_model[0], "model frees entry 0");
    wr(StepPeriod, 400);
    set_caps(150, 20, 12);
    commit_expect(0, "shadow cost 200 with entry 0 freed");
    set_caps(40, 16, 8);
    wr(StepPeriod, 150);
    commit_expect(0, "shadow period 150 with entry 0 freed");

    // The newest entry stays allocated without users and still counts
    record_done();
    idle(1);
    check_queue("entry 1 idle and newest");
    check(pq_valid_model[1] && pq_users_model[1] == 0, "model keeps entry 1");
    wr(StepPeriod, 1023);
    set_caps(300, 70, 12);
    commit_expect(1, "shadow cost 400 at idle newest period 400");
    wr_shadow(ShedSpikes2, 11);
    commit_expect(0, "shadow cost 399 at idle newest period 400");
    set_caps(10, 5, 2);
    wr(StepPeriod, 82);
    commit_expect(1, "idle newest cost 82 at shadow period 82");
    wr(StepPeriod, 83);
    commit_expect(0, "idle newest cost 82 at shadow period 83");

    // Entry 1 freed once the pending set is allocated, and the later rule sees entry 2 only
    start_on(2, "entry 2 allocated");
    idle(1);
    check_queue("entry 1 freed by the newer entry");
    wr(StepPeriod, 1023);
    set_caps(300, 70, 11);
    commit_expect(1, "shadow cost 399 at entry 2 period 83");
    set_caps(10, 5, 2);
    wr(StepPeriod, 82);
    commit_expect(0, "entry 2 cost 35 at shadow period 82");
    record_done();
    finish_test("commit_mixed_periods");
  endtask

  // Lowering STEP_PERIOD below the cost of the newest set goes through the new caps at the old
  // period, as the specification tells software to do
  task automatic t_commit_lower_period();
    do_reset();
    set_pause(0);
    do_commit();
    start_on(0, "default set in entry 0");
    record_done();
    idle(1);
    check_queue("entry 0 idle and newest");

    set_caps(30, 10, 5);
    wr(StepPeriod, 72);
    commit_expect(1, "period 72 against the idle newest cost 82");
    wr(StepPeriod, 96);
    commit_expect(0, "new caps at the old period");
    start_on(1, "intermediate set in entry 1");
    idle(1);
    check_queue("entry 0 freed by the intermediate set");
    wr(StepPeriod, 72);
    commit_expect(0, "period 72 after the intermediate set");
    start_on(2, "period 72 set in entry 2");
    record_done();
    record_done();
    finish_test("commit_lower_period");
  endtask

  // A shadow write completing in the cycle of a start leaves the start on the committed set
  task automatic t_commit_withdraw();
    bit accepted;
    int entry;
    bit err;
    do_reset();
    set_pause(0);
    wr_shadow(L1Thr, 111);
    do_commit();
    start_on(0, "first set");

    wr_shadow(L1Thr, 222);
    do_commit();
    write_at_start(L1Thr, 333, err, accepted, entry);
    check(!err, "shadow write in the start cycle");
    shadow_model.l1.thr = 15'd333;
    pend_model = 0;
    check(accepted && entry == 1, "start takes the pending set");
    check_eq(cfg.pq[1].l1.thr, 15'd222, "entry holds the shadows before the write");
    check_queue("write in the start cycle clears pending");

    // A write after the COMMIT and before any start withdraws it, and the start shares entry 1
    do_commit();
    wr_shadow(L1Thr, 444);
    check_queue("write after COMMIT withdraws it");
    start_on(1, "withdrawn commit: start shares the newest entry");
    check_eq(cfg.pq[1].l1.thr, 15'd222, "newest entry unchanged");
    record_done();
    record_done();
    record_done();
    finish_test("commit_withdrawn_by_write");
  endtask

  // Counters: random pulses everywhere, compared with the testbench's own sums
  task automatic t_counters();
    longint exp[NumCounters];
    logic [31:0] data;
    logic [15:0] budget;
    bit err;
    do_reset();
    budget = 16'(60 + $urandom % 60);
    wr(StepBudget, 32'(budget));
    foreach (exp[i]) exp[i] = 0;
    for (int n = 0; n < 3000; n++) begin
      stat.hit_accepted = NumPorts'($urandom);
      stat.rej_parity = NumPorts'($urandom);
      stat.rej_range = NumPorts'($urandom);
      stat.rej_timestamp = NumPorts'($urandom);
      stat.rej_duplicate = NumPorts'($urandom);
      stat.rej_threshold = NumPorts'($urandom);
      stat.masked = NumPorts'($urandom);
      stat.stuck_event = ($urandom % 8 == 0) ? NumPorts'($urandom) : '0;
      stat.win_opened = $urandom % 4 == 0;
      stat.win_refused = $urandom % 4 == 0;
      stat.release_miss = $urandom % 4 == 0;
      stat.pool_stall = $urandom % 2 == 0;
      stat.step_done = $urandom % 3 == 0;
      stat.step_cycles = 16'(18 + $urandom % 200);
      stat.shed_step = $urandom % 2 == 0;
      stat.binned_hits = 16'($urandom);
      stat.shed_hits = 16'($urandom % 300);
      stat.spikes_dropped = 8'($urandom);
      stat.sec = (2 * NumCores)'($urandom);
      stat.ded = (2 * NumCores)'($urandom);
      stat.parity = NumCores'($urandom);
      stat.scrub_sec = NumCores'($urandom);
      stat.scrub_ded = NumCores'($urandom);
      stat.rec_written = $urandom % 2 == 0;
      stat.rec_dropped = $urandom % 2 == 0;
      stat.trig_issued = $urandom % 2 == 0;
      stat.trig_late = $urandom % 2 == 0;
      stat.trig_dropped = $urandom % 2 == 0;
      stat.degraded = $urandom % 2 == 0;

      exp[CAccepted] += $countones(stat.hit_accepted);
      exp[CRejParity] += $countones(stat.rej_parity);
      exp[CRejRange] += $countones(stat.rej_range);
      exp[CRejTimestamp] += $countones(stat.rej_timestamp);
      exp[CRejDuplicate] += $countones(stat.rej_duplicate);
      exp[CRejThreshold] += $countones(stat.rej_threshold);
      exp[CMasked] += $countones(stat.masked);
      exp[CStuckEvents] += $countones(stat.stuck_event);
      exp[CWinOpened] += stat.win_opened;
      exp[CWinRefused] += stat.win_refused;
      exp[CReleaseMiss] += stat.release_miss;
      exp[CPoolStall] += stat.pool_stall;
      if (stat.step_done) begin
        exp[CSteps] += 1;
        exp[CBinned] += stat.binned_hits;
        exp[CShed] += stat.shed_hits;
        exp[CShedSteps] += stat.shed_step;
        exp[CSpikesDropped] += stat.spikes_dropped;
        if (stat.step_cycles > budget) exp[CStepOverrun] += 1;
        if (stat.step_cycles > exp[CStepMax]) exp[CStepMax] = stat.step_cycles;
      end
      exp[CSecCorrected] += $countones(stat.sec);
      exp[CDed] += $countones(stat.ded);
      exp[CParityErrors] += $countones(stat.parity);
      exp[CScrubCorrected] += $countones(stat.scrub_sec);
      exp[CScrubDed] += $countones(stat.scrub_ded);
      exp[CRecords] += stat.rec_written;
      exp[CRecordsDropped] += stat.rec_dropped;
      exp[CTriggers] += stat.trig_issued;
      exp[CTrigLate] += stat.trig_late;
      exp[CTrigDropped] += stat.trig_dropped;
      @(negedge clk);
    end
    clear_pulses();
    idle(2);
    for (int i = 0; i < NumCounters; i++) begin
      rd(CounterBase + 16'(4 * i), data);
      check_eq(data, exp[i][31:0], $sformatf("counter %s", counter_e'(i)));
    end

    // Visibility: a read returns the counter of its first access cycle, which holds the events
    // up to two cycles before it
    fork
      apb_xfer(0, CounterBase, '0, 4'h0, data, err);
      begin
        stat.hit_accepted = 1;
        @(negedge clk);
        stat.hit_accepted = 0;
      end
    join
    check_eq(data, exp[CAccepted][31:0], "event in the setup cycle not yet counted");
    rd_check(CounterBase, exp[CAccepted][31:0] + 1, "event counted");
    stat.hit_accepted = 1;
    @(negedge clk);
    stat.hit_accepted = 0;
    apb_xfer(0, CounterBase, '0, 4'h0, data, err);
    check_eq(data, exp[CAccepted][31:0] + 2, "event one cycle before the setup counted");

    // Half rows keep the same visible cycles, with both halves of the last core flagged
    fork
      apb_xfer(0, CounterBase + 4 * CSecCorrected, '0, 4'h0, data, err);
      begin
        stat.sec[NumCores-1] = 2'b11;
        stat.sec[0][1] = 1'b1;
        stat.ded[NumCores-1] = 2'b11;
        @(negedge clk);
        clear_pulses();
      end
    join
    check_eq(data, exp[CSecCorrected][31:0], "half rows in the setup cycle not yet counted");
    rd_check(CounterBase + 4 * CSecCorrected, exp[CSecCorrected][31:0] + 3, "half rows counted");
    rd_check(CounterBase + 4 * CDed, exp[CDed][31:0] + 2, "half rows counted");
    stat.ded[0] = 2'b10;
    stat.ded[NumCores-1] = 2'b01;
    @(negedge clk);
    clear_pulses();
    apb_xfer(0, CounterBase + 4 * CDed, '0, 4'h0, data, err);
    check_eq(data, exp[CDed][31:0] + 4, "half rows one cycle before the setup counted");
    finish_test("counters");
  endtask

  // Saturation, with the counter preloaded near its top through the hierarchy
  task automatic t_saturation();
    logic [31:0] data;
    do_reset();
    @(negedge clk);
    dut.u_counters.count_q[CAccepted] = 32'hFFFF_FFFD;
    dut.u_counters.count_q[CBinned] = 32'hFFFF_0000;
    stat.hit_accepted = '1;
    stat.step_done = 1'b1;
    stat.binned_hits = 16'hFFFF;
    repeat (2) @(negedge clk);
    stat.step_done = 1'b0;
    repeat (3) @(negedge clk);
    stat.hit_accepted = '0;
    idle(2);
    rd_check(CounterBase + 4 * CAccepted, 32'hFFFF_FFFF, "ACCEPTED saturates");
    rd_check(CounterBase + 4 * CBinned, 32'hFFFF_FFFF, "BINNED saturates");
    finish_test("counter_saturation");
  endtask

  task automatic t_irq();
    logic [IrqW-1:0] expected;
    do_reset();
    wr(IrqEnable, 32'hFFF);
    for (int b = 0; b < IrqW; b++) begin
      check(irq == 1'b0, "irq low before the event");
      case (b)
        IrqDed: stat.ded[NumCores-1][1] = 1'b1;
        IrqParity: stat.parity[0] = 1'b1;
        IrqRecDrop: stat.rec_dropped = 1'b1;
        IrqTrigLate: stat.trig_late = 1'b1;
        IrqTrigDrop: stat.trig_dropped = 1'b1;
        IrqWinRefused: stat.win_refused = 1'b1;
        IrqReleaseMiss: stat.release_miss = 1'b1;
        IrqOverrun: begin
          stat.step_done   = 1'b1;
          stat.step_cycles = 97;
        end
        IrqDegraded: stat.degraded = 1'b1;
        IrqStuck: stat.stuck_event[NumPorts-1] = 1'b1;
        IrqRecord: stat.rec_written = 1'b1;
        IrqSec: stat.scrub_sec[0] = 1'b1;
        default: ;
      endcase
      @(negedge clk);
      clear_pulses();
      @(negedge clk);
      check(irq == 1'b1, $sformatf("irq for bit %0d", b));
      rd_check(IrqStatus, 32'(1 << b), $sformatf("status bit %0d", b));
      wr(IrqStatus, 32'(~(1 << b)));
      rd_check(IrqStatus, 32'(1 << b), "W1C of other bits keeps it");
      wr(IrqStatus, 32'(1 << b));
      rd_check(IrqStatus, 0, "W1C clears");
    end

    // Scrubber DED and datapath SEC set the same bits
    stat.scrub_ded[0] = 1'b1;
    stat.sec[NumCores-1][1] = 1'b1;
    @(negedge clk);
    clear_pulses();
    idle(1);
    expected = '0;
    expected[IrqDed] = 1'b1;
    expected[IrqSec] = 1'b1;
    rd_check(IrqStatus, 32'(expected), "scrub DED and SEC");

    // Enable masks the output but not the status
    wr(IrqEnable, 32'(1 << IrqRecord));
    check(irq == 1'b0, "masked status keeps irq low");
    wr(IrqEnable, 32'(1 << IrqSec));
    check(irq == 1'b1, "enabled status raises irq");
    wr(IrqStatus, 32'hFFF);
    check(irq == 1'b0, "irq low after clear");

    // Budget equal to the step is no overrun
    stat.step_done   = 1'b1;
    stat.step_cycles = 96;
    @(negedge clk);
    clear_pulses();
    idle(1);
    rd_check(IrqStatus, 0, "no overrun at the budget");

    // An event in the cycle of the clear wins
    begin
      logic [31:0] data;
      bit err;
      // The pulse is registered once, so it must come with the setup cycle to meet the clear
      fork
        apb_xfer(1, IrqStatus, 32'hFFF, 4'hF, data, err);
        begin
          stat.rec_written = 1'b1;
          @(negedge clk);
          stat.rec_written = 1'b0;
        end
      join
    end
    rd_check(IrqStatus, 32'(1 << IrqRecord), "set wins over clear");
    finish_test("interrupts");
  endtask

  task automatic t_status_words();
    logic [255:0] all;
    logic [NumCh-1:0] clear;
    logic [NumCh-1:0] expected;
    int k;
    do_reset();
    for (int n = 0; n < 3; n++) begin
      stat.mask_state = {NumPorts{ChPerPort'($urandom)}} ^ (NumCh)'({8{$urandom}});
      stat.stuck_state = (NumCh)'({8{$urandom}});
      all = '0;
      for (int ch = 0; ch < NumCh; ch++) all[ch] = stat.mask_state[ch/ChPerPort][ch%ChPerPort];
      for (int w = 0; w < 8; w++) rd_check(MaskStatus + 16'(4 * w), all[32*w+:32], "MASK_STATUS");
      all = '0;
      for (int ch = 0; ch < NumCh; ch++) all[ch] = stat.stuck_state[ch/ChPerPort][ch%ChPerPort];
      for (int w = 0; w < 8; w++) rd_check(StuckStatus + 16'(4 * w), all[32*w+:32], "STUCK_STATUS");
    end

    // A W1C write pulses stuck_clear once, in the cycle after the write completes
    for (int n = 0; n < 4; n++) begin
      logic [31:0] bits;
      logic [31:0] rdata;
      bit err;
      k = (n == 0) ? 0 : int'($urandom % ((NumCh + 31) / 32));
      bits = $urandom;
      expected = '0;
      for (int j = 0; j < 32; j++) if (32 * k + j < NumCh) expected[32*k+j] = bits[j];
      check(cfg.stuck_clear == '0, "stuck_clear idle");
      apb_xfer(1, StuckStatus + 16'(4 * k), bits, 4'hF, rdata, err);
      check(!err, "STUCK_STATUS write");
      check(cycle == last_done_cycle + 1, "timing of the clear pulse");
      clear = cfg.stuck_clear;
      check_eq(clear, expected, "stuck_clear bits");
      @(negedge clk);
      check(cfg.stuck_clear == '0, "stuck_clear lasts one cycle");
    end
    finish_test("mask_and_stuck_status");
  endtask

  // Back-to-back windows with unchanged parameters share one entry
  task automatic t_pq_share();
    bit accepted;
    int entry;
    do_reset();
    wr_shadow(L1Thr, 500);
    do_commit();
    set_pause(0);
    for (int w = 0; w < 6; w++) begin
      window_start(accepted, entry);
      check(accepted && entry == 0, $sformatf("window %0d shares entry 0 (got %0d)", w, entry));
    end
    check_queue("six windows on one set");
    check(cfg.pq[0].l1.thr == 15'd500, "entry holds the committed threshold");
    for (int w = 0; w < 6; w++) record_done();
    idle(1);
    check_queue("newest entry stays after every record");
    finish_test("pq_shared_entry");
  endtask

  // Parameters rewritten every window fill four entries, then window starts are refused
  task automatic t_pq_fill();
    bit accepted;
    int entry;
    do_reset();
    set_pause(0);
    for (int w = 0; w < PqDepth; w++) begin
      wr_shadow(ClassThr, 32'(100 + w));
      do_commit();
      window_start(accepted, entry);
      check(accepted && entry == w, $sformatf("window %0d takes entry %0d", w, entry));
    end
    check_queue("four sets in flight");
    wr_shadow(ClassThr, 200);
    do_commit();
    check(cfg.ws_pq_full, "queue full with commit pending");
    window_start(accepted, entry);
    check(!accepted, "fifth set refused");
    for (int w = 0; w < PqDepth; w++) check_eq(cfg.pq[w].class_thr, 16'(100 + w), "entry contents");

    // The first record frees entry 0 from the next cycle on
    record_done();
    check(!cfg.ws_pq_full, "entry freed by its record");
    window_start(accepted, entry);
    check(accepted && entry == 0, $sformatf("freed entry reused, got %0d", entry));
    check_eq(cfg.pq[0].class_thr, 16'd200, "new contents");
    check_queue("queue refilled");
    for (int w = 0; w < PqDepth; w++) record_done();
    idle(1);
    check_queue("drained");
    finish_test("pq_fill_and_refuse");
  endtask

  // An entry freed after a gap is not taken by a window that shares the newest set
  task automatic t_pq_gap();
    bit accepted;
    int entry;
    do_reset();
    set_pause(0);
    wr_shadow(TrigLatency, 10);
    do_commit();
    window_start(accepted, entry);
    window_start(accepted, entry);
    wr_shadow(TrigLatency, 20);
    do_commit();
    window_start(accepted, entry);
    check(entry == 1, "second set in entry 1");
    record_done();
    idle(5);
    check_queue("entry 0 still in use");
    record_done();
    idle(7);
    check_queue("entry 0 freed after the gap");
    window_start(accepted, entry);
    check(accepted && entry == 1, $sformatf("shared window uses the newest entry, got %0d", entry));
    check_eq(cfg.pq[1].trig_latency, 10'd20, "newest set");
    record_done();
    record_done();
    idle(3);
    check_queue("newest entry idle but allocated");
    start_on(1, "idle newest entry reused");
    record_done();
    wr_shadow(TrigLatency, 30);
    do_commit();
    window_start(accepted, entry);
    check(accepted && entry == 2, $sformatf("next set goes to entry 2, got %0d", entry));
    idle(1);
    check_queue("older idle entry freed by the new allocation");
    finish_test("pq_gap_not_reused");
  endtask

  // A window between two shadow writes without COMMIT keeps the complete old set
  task automatic t_pq_old_set();
    bit accepted;
    int entry;
    bit err;
    do_reset();
    set_pause(0);
    wr_shadow(L2Thr, 700);
    wr_shadow(RoCfg, 32'h2000 | 32'h40);
    wr(StepPeriod, 200);
    do_commit();
    start_on(0, "first set");

    wr_shadow(L2Thr, 900);
    wr(StepPeriod, 300);
    check(!cfg.ws_commit_pending, "nothing pending between the writes");
    start_on(0, "window between the writes uses the old entry");
    check_eq(cfg.pq[0].l2.thr, 15'd700, "old threshold kept");
    check_eq(cfg.pq[0].rule, RuleFirst, "old rule kept");
    wr_shadow(RoCfg, 32'h4000);
    do_commit();
    check_eq(cfg.ws_fe.period, 10'd300, "front-end shadow offered");
    pend_model = 1;
    start_on(1, "new set after COMMIT");
    check_eq(cfg.pq[1].l2.thr, 15'd900, "new threshold");
    check_eq(cfg.pq[1].rule, RuleThrArgmax, "new rule");
    check_eq(cfg.pq[0].l2.thr, 15'd700, "old entry untouched");

    // COMMIT completing in the cycle of an allocation stays pending for the next window
    wr_shadow(L1Thr, 77);
    do_commit();
    write_at_start(Commit, 32'h1, err, accepted, entry);
    pend_model = 1;
    check(entry == 2 && cfg.ws_commit_pending, "commit in the allocation cycle stays pending");
    check_queue("pending after the same-cycle commit");
    finish_test("pq_old_set_kept");
  endtask

  // PAUSED and the table paths that depend on it
  task automatic t_paused();
    logic [31:0] data;
    bit accepted;
    int entry;
    int requests_before;
    do_reset(0);
    idle(2);
    check(!cfg.paused, "not paused during init");
    wr(TblIndex, 0);
    requests_before = tbl_requests;
    wr(TblCmd, 1, 1);
    check(last_waits == 0, "command refused in init waits");
    idle(InitCycles);
    check(cfg.paused, "paused after init");
    rd_check(Status, 32'h11, "STATUS paused");
    stat.window_open = 1'b1;
    @(negedge clk);
    check(!cfg.paused, "window open");
    wr(TblCmd, 2, 1);
    stat.window_open = 1'b0;
    set_pause(0);
    check(!cfg.paused, "PAUSE clear");
    wr(TblCmd, 1, 1);
    window_start(accepted, entry);
    set_pause(1);
    window_start(accepted, entry);
    check(!accepted, "window refused while PAUSE");
    check(!cfg.paused, "record outstanding");
    wr(TblCmd, 1, 1);
    check(tbl_requests == requests_before, "no table request while not paused");
    record_done();
    check(cfg.paused, "paused once the record is done");
    stat.seq_busy = 1'b1;
    stat.backlog  = 6'd37;
    @(negedge clk);
    rd(Status, data);
    check_eq(data, 32'h0001_2505, "STATUS fields");
    wr(TblCmd, 1);
    check(tbl_requests == requests_before + 1, "table write once paused");
    finish_test("paused");
  endtask

  typedef struct {
    tbl_sel_e sel;
    int       index;
    bit       ok;
  } probe_t;

  task automatic t_table_ranges();
    int requests_before;
    probe_t probes[$];
    int rows;
    do_reset();
    probes.push_back('{TblChannel, 0, 1});
    probes.push_back('{TblChannel, NumCh - 1, 1});
    probes.push_back('{TblChannel, NumCh, NumCh > 4095});
    probes.push_back('{TblChannel, 4095, 0});
    for (int c = 0; c < NumCores; c++) begin
      rows = NumInputs + ((c < NumCores / 2) ? L1Size + L2Size : (c == RoCore) ? L2Size : 0);
      probes.push_back('{TblWeight, c * 512, 1});
      probes.push_back('{TblWeight, c * 512 + rows - 1, 1});
      probes.push_back('{TblWeight, c * 512 + rows, 0});
      probes.push_back('{TblWeight, c * 512 + 511, 0});
    end
    if (NumCores < 8) probes.push_back('{TblWeight, NumCores * 512, 0});
    probes.push_back('{TblNeuron, 0, 1});
    probes.push_back('{TblNeuron, L1Size - 1, 1});
    probes.push_back('{TblNeuron, L1Size, 0});
    probes.push_back('{TblNeuron, 256, 1});
    probes.push_back('{TblNeuron, 256 + L2Size - 1, 1});
    probes.push_back('{TblNeuron, 256 + L2Size, 0});
    probes.push_back('{TblNeuron, 512 + RoSize - 1, 1});
    probes.push_back('{TblNeuron, 512 + RoSize, 0});
    probes.push_back('{TblNeuron, 768, 0});
    probes.push_back('{TblNeuron, 1024, 0});
    probes.push_back('{tbl_sel_e'(3), 0, 0});
    foreach (probes[i]) begin
      for (int cmd = 1; cmd <= 2; cmd++) begin
        wr(TblIndex, 32'(probes[i].sel) << 16 | 32'(probes[i].index));
        requests_before = tbl_requests;
        wr(TblCmd, cmd, !probes[i].ok);
        check(tbl_requests == requests_before + int'(probes[i].ok), $sformatf(
              "table %0d index %0d cmd %0d", probes[i].sel, probes[i].index, cmd));
        // A command refused at decode answers without a wait state
        if (!probes[i].ok) check(last_waits == 0, "refused command waits");
      end
    end
    requests_before = tbl_requests;
    wr(TblIndex, 0);
    wr(TblCmd, 0, 1);
    wr(TblCmd, 3, 1);
    wr(TblCmd, 32'h101, 1);
    check(tbl_requests == requests_before, "invalid commands");
    finish_test("table_ranges");
  endtask

  task automatic t_table_rw();
    logic [127:0] row;
    logic [31:0] data;
    int index;
    tbl_sel_e sel;
    do_reset();
    for (int n = 0; n < 24; n++) begin
      sel = tbl_sel_e'(n % 3);
      case (sel)
        TblChannel: index = $urandom % NumCh;
        TblWeight: index = ($urandom % NumCores) * 512 + $urandom % NumInputs;
        default: index = $urandom % L1Size;
      endcase
      ack_delay = n % 5;
      row = {$urandom, $urandom, $urandom, $urandom};
      if (sel == TblChannel) row[ChMappedBit] = 1'b0;
      wr(TblIndex, 32'(sel) << 16 | 32'(index));
      for (int w = 0; w < 4; w++) wr(TblData0 + 16'(4 * w), row[32*w+:32]);
      wr(TblCmd, 1);
      // A channel write spends one more cycle on the fan-in check
      check(last_waits == ack_delay + 1 + int'(sel == TblChannel), $sformatf(
            "write waits %0d for ack delay %0d", last_waits, ack_delay));
      check(last_we && last_wdata == row, "row written");
      check(last_target == target_of(sel, index), "target");
      for (int w = 0; w < 4; w++) wr(TblData0 + 16'(4 * w), $urandom);
      wr(TblCmd, 2);
      check(last_waits == ack_delay + 1, "read waits");
      for (int w = 0; w < 4; w++) rd_check(TblData0 + 16'(4 * w), row[32*w+:32], "row read back");
    end
    // Unwritten row: the target's own contents
    ack_delay = 2;
    wr(TblIndex, 32'(TblNeuron) << 16 | 32'd512);
    wr(TblCmd, 2);
    row = table_fill(TblNeuron, 512);
    for (int w = 0; w < 4; w++) rd_check(TblData0 + 16'(4 * w), row[32*w+:32], "fill pattern");
    rd(TblCmd, data);
    check(data == 0, "TBL_CMD reads 0");
    finish_test("table_read_write");
  endtask

  // Fan-in: at most four mapped channels per input
  function automatic logic [31:0] channel_word(input int input_index, input bit mapped = 1);
    return 32'(mapped) << ChMappedBit | 32'(input_index << ChInputLsb);
  endfunction

  task automatic map_channel(input int channel, input logic [31:0] word, input bit exp_err = 0);
    wr(TblIndex, channel);
    wr(TblData0, word);
    wr(TblCmd, 1, exp_err);
  endtask

  task automatic t_fan_in();
    int requests_before;
    int in_a;
    int in_b;
    do_reset();
    in_a = NumInputs - 1;
    in_b = 3;
    for (int ch = 0; ch < 5; ch++) begin
      requests_before = tbl_requests;
      map_channel(ch, channel_word(in_a) | 32'h0000_1020, ch == 4);
      check(tbl_requests == requests_before + (ch < 4), $sformatf(
            "channel %0d to input %0d", ch, in_a));
      // The fan-in check takes the first access cycle, a refusal answers in the second
      if (ch == 4) check(last_waits == 1, $sformatf("fan-in refusal waits %0d", last_waits));
    end
    // Rewriting a mapped channel with its own input is not a fifth
    wr(TblIndex, 2);
    wr(TblCmd, 1);
    // Unmapped channels do not count
    map_channel(6, channel_word(in_a, 0));
    // Moving channel 1 away frees a place
    map_channel(1, channel_word(in_b));
    map_channel(4, channel_word(in_a));
    wr(TblIndex, 5);
    wr(TblCmd, 1, 1);
    // Unmapping channel 0 frees another
    map_channel(0, channel_word(in_a, 0));
    map_channel(5, channel_word(in_a));
    // Input b holds one, three more fit, the last does not
    for (int ch = 7; ch < 11; ch++) map_channel(ch, channel_word(in_b), ch == 10);
    // An input beyond the network is refused
    if (NumInputs < 256) map_channel(11, channel_word(NumInputs), 1);
    // Reads do not touch the map
    wr(TblIndex, 12);
    wr(TblCmd, 2);
    finish_test("fan_in_rule");
  endtask

  // A channel command straight after the previous one must see its map
  task automatic t_fan_in_repeat();
    int in_a;
    logic [31:0] word;
    do_reset();
    in_a = 1;
    word = channel_word(in_a);
    wr(TblData0, word);
    for (int ch = 0; ch < 4; ch++) begin
      wr(TblIndex, ch);
      wr(TblCmd, 1);
      wr(TblCmd, 1);
    end
    wr(TblIndex, 4);
    wr(TblCmd, 1, 1);
    // Unmap channel 0 and map it again at once, then channel 4 is still the fifth
    map_channel(0, channel_word(in_a, 0));
    wr(TblCmd, 1);
    wr(TblData0, word);
    wr(TblCmd, 1);
    wr(TblCmd, 1);
    wr(TblIndex, 4);
    wr(TblCmd, 1, 1);
    // Moving channel 3 away frees one place
    map_channel(3, channel_word(in_a + 1));
    wr(TblCmd, 1);
    wr(TblData0, word);
    wr(TblIndex, 4);
    wr(TblCmd, 1);
    wr(TblIndex, 5);
    wr(TblCmd, 1, 1);
    finish_test("fan_in_repeat");
  endtask

  // Reset in the middle of a waiting table command and of a register write
  task automatic t_reset_mid();
    logic [31:0] data;
    do_reset();
    ack_delay = 1000;
    wr(TblIndex, 32'(TblWeight) << 16 | 32'd5);
    open_write(TblCmd, 1);
    repeat (5) @(negedge clk);
    check(tbl.req && !apb.pready, "command waiting");
    rst_n = 1'b0;
    @(negedge clk);
    check(!apb.pready && !tbl.req, "no request and no ready in reset");
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    rd_check(TblIndex, 0, "table index reset");

    // A write whose access edge samples reset has no effect
    open_write(StepBudget, 1234);
    check(apb.pready, "write ready");
    rst_n = 1'b0;
    #1;
    check(!apb.pready, "pready drops with reset");
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    rst_n = 1'b1;
    rd_check(StepBudget, 96, "write inside reset had no effect");

    // Stat pulses during reset are not counted
    @(negedge clk);
    rst_n = 1'b0;
    stat.hit_accepted = '1;
    stat.rec_written = 1'b1;
    repeat (2) @(negedge clk);
    clear_pulses();
    rst_n = 1'b1;
    idle(3);
    rd_check(CounterBase, 0, "no count in reset");
    rd_check(IrqStatus, 0, "no irq status in reset");
    data = 0;
    finish_test("reset_mid_traffic");
  endtask

  task automatic t_back_to_back();
    logic [31:0] data;
    bit err;
    do_reset();
    apb_xfer(1, ReleaseSteps, 32'h1234, 4'hF, data, err);
    apb_xfer(0, ReleaseSteps, '0, 4'h0, data, err);
    check(last_waits == 1 && data == 32'h1234, "read right after write");
    apb_xfer(1, StepBudget, 32'h55, 4'hF, data, err);
    apb_xfer(1, 16'h0FF0, 32'h55, 4'hF, data, err);
    check(err, "error between good transfers");
    apb_xfer(0, StepBudget, '0, 4'h0, data, err);
    check(!err && data == 32'h55, "good transfer after an error");
    check(cfg.glob.step_budget == 16'h55 && cfg.glob.release_steps == 16'h1234, "live settings");
    wr(MaskCfg, 32'h0011_2233);
    check(cfg.glob.mask_on == 7'h33 && cfg.glob.mask_off == 7'h22 && cfg.glob.stuck_steps == 8'h11,
          "mask settings");
    wr(Ctrl, 32'h3);
    check(cfg.glob.scrub_en && cfg.ws_pause, "CTRL outputs");
    finish_test("back_to_back");
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    build_map();
    $display("cb_regs unit test, %0d ports x %0d channels, %0d cores x %0d lanes", NumPorts,
             ChPerPort, NumCores, CoreLanes);
    t_reset_values();
    t_first_cycle();
    t_init_busy();
    t_access_types();
    t_ranges();
    t_commit_rule();
    t_commit_mixed();
    t_commit_withdraw();
    t_commit_lower_period();
    t_counters();
    t_saturation();
    t_irq();
    t_status_words();
    t_pq_share();
    t_pq_fill();
    t_pq_gap();
    t_pq_old_set();
    t_paused();
    t_table_ranges();
    t_table_rw();
    t_fan_in();
    t_fan_in_repeat();
    t_reset_mid();
    t_back_to_back();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
