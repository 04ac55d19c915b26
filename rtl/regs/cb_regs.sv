// APB4 registers, parameter queue, counters, table access and interrupts.
module cb_regs
  import cb_pkg::*;
#(
    parameter int NumPorts   = NumPortsFull,
    parameter int ChPerPort  = ChPerPortFull,
    parameter int NumCores   = NumCoresFull,
    parameter int CoreLanes  = CoreLanesFull,
    parameter int NumTargets = NumPortsFull + NumCoresFull
) (
    input  logic           clk,
    input  logic           rst_n,
           cb_apb_if.sub   apb,
           cb_cfg_if.regs  cfg,
           cb_tbl_if.host  tbl,
           cb_stat_if.regs stat,
    output logic           irq
);

  localparam int NumCh = NumPorts * ChPerPort;
  localparam int NumCounters = 29;
  localparam int StatusWords = 8;  // 32 channels per MASK_STATUS or STUCK_STATUS word
  localparam int InitCntW = $clog2(InitCycles);

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================
  localparam logic [15:0] AddrId = 16'h000;
  localparam logic [15:0] AddrCtrl = 16'h004;
  localparam logic [15:0] AddrStatus = 16'h008;
  localparam logic [15:0] AddrCommit = 16'h00C;
  localparam logic [15:0] AddrWinLength = 16'h010;
  localparam logic [15:0] AddrStepPeriod = 16'h014;
  localparam logic [15:0] AddrHitLatency = 16'h018;
  localparam logic [15:0] AddrReleaseDelay = 16'h01C;
  localparam logic [15:0] AddrL1Cfg = 16'h020;
  localparam logic [15:0] AddrL1Thr = 16'h024;
  localparam logic [15:0] AddrL2Cfg = 16'h028;
  localparam logic [15:0] AddrL2Thr = 16'h02C;
  localparam logic [15:0] AddrRoCfg = 16'h030;
  localparam logic [15:0] AddrRoThr = 16'h034;
  localparam logic [15:0] AddrClassThr = 16'h038;
  localparam logic [15:0] AddrTrigClassMask = 16'h03C;
  localparam logic [15:0] AddrTrigLogitThr = 16'h040;
  localparam logic [15:0] AddrTrigLatency = 16'h044;
  localparam logic [15:0] AddrShedInputs = 16'h048;
  localparam logic [15:0] AddrShedSpikes1 = 16'h04C;
  localparam logic [15:0] AddrShedSpikes2 = 16'h050;
  localparam logic [15:0] AddrMaskCfg = 16'h060;
  localparam logic [15:0] AddrReleaseSteps = 16'h064;
  localparam logic [15:0] AddrStepBudget = 16'h068;
  localparam logic [15:0] AddrIrqStatus = 16'h080;
  localparam logic [15:0] AddrIrqEnable = 16'h084;
  localparam logic [15:0] AddrCounterBase = 16'h100;
  localparam logic [15:0] AddrMaskStatus = 16'h200;
  localparam logic [15:0] AddrStuckStatus = 16'h220;
  localparam logic [15:0] AddrTblIndex = 16'h300;
  localparam logic [15:0] AddrTblData = 16'h304;
  localparam logic [15:0] AddrTblCmd = 16'h314;

  localparam logic [31:0] IdValue = 32'hCB5E_0100;

  localparam logic [31:0] CmdWriteRow = 32'd1;
  localparam logic [31:0] CmdReadRow = 32'd2;

  // Field ranges
  localparam int LengthMin = 1;
  localparam int LengthMax = 256;
  localparam int PeriodMin = 72;
  localparam int PeriodMax = 1023;
  localparam int HitLatencyMax = 1023;
  localparam int ReleaseDelayMax = 4095;
  localparam int ThrMin = 1;
  localparam int ThrMax = 32767;
  localparam int TrigLatencyMax = 1023;

  // Layer configuration word
  localparam int CfgIfBit = 8;
  localparam int CfgResetZeroBit = 9;
  localparam int CfgPerNeuronDecayBit = 10;
  localparam int CfgPerNeuronThrBit = 11;
  localparam int CfgRecurBit = 12;
  localparam int CfgSpikeModeBit = 12;
  localparam int CfgRuleLsb = 13;

  // MASK_CFG word
  localparam int MaskOnLsb = 0;
  localparam int MaskOffLsb = 8;
  localparam int StuckStepsLsb = 16;

  // TBL_INDEX word
  localparam int TblSelLsb = 16;

  // STATUS word
  localparam int StPausedBit = 0;
  localparam int StWindowOpenBit = 1;
  localparam int StSeqBusyBit = 2;
  localparam int StInitBusyBit = 3;
  localparam int StCommitPendingBit = 4;
  localparam int StBacklogLsb = 8;
  localparam int StPqUsedLsb = 16;

  // ==========================================================================
  // RESET VALUES
  // ==========================================================================
  localparam layer_cfg_t LayerDefault = '{
      decay: 8'hC0,
      if_mode: 1'b0,
      reset_zero: 1'b0,
      per_neuron_decay: 1'b0,
      per_neuron_thr: 1'b0,
      thr: 15'd1024
  };

  localparam win_params_t ParamsDefault = '{
      l1: LayerDefault,
      l2: LayerDefault,
      ro: LayerDefault,
      recur_en: 1'b0,
      ro_spike_mode: 1'b0,
      rule: RuleArgmax,
      class_thr: 16'h1000,
      trig_class_mask: 16'hFFFF,
      trig_logit_thr: 16'h0000,
      trig_latency: '0,
      shed_inputs: 9'd40,
      shed_spikes1: 8'd16,
      shed_spikes2: 7'd8
  };

  localparam fe_params_t FeDefault = '{
      length: 9'd256,
      period: 10'd96,
      hit_latency: 10'd96,
      release_delay: 12'd384
  };

  // The largest cost, 18 + 511 + 255 + 127 = 911, fits the period width
  localparam logic [PeriodW-1:0] CostDefault = PeriodW'(StepOverhead) +
      PeriodW'(ParamsDefault.shed_inputs) + PeriodW'(ParamsDefault.shed_spikes1) +
      PeriodW'(ParamsDefault.shed_spikes2);

  localparam glob_cfg_t GlobDefault = '{
      mask_on: 7'd48,
      mask_off: 7'd8,
      release_steps: 16'd128,
      stuck_steps: 8'd32,
      step_budget: 16'd96,
      scrub_en: 1'b0
  };

  // ==========================================================================
  // INIT WINDOW
  // ==========================================================================
  logic [InitCntW-1:0] init_count_q;
  logic                init_busy_q;
  logic                init_busy;

  // The busy level leaves a flip-flop of its own, because it fans out into every unit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_count_q <= '0;
      init_busy_q  <= 1'b1;
    end else if (init_busy_q) begin
      init_count_q <= init_count_q + 1'b1;
      if (init_count_q == InitCntW'(InitCycles - 1)) init_busy_q <= 1'b0;
    end
  end

  assign init_busy = init_busy_q;

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  logic                                pause_q;
  win_params_t                         shadow_q;
  logic        [    PeriodW-1:0]       shadow_cost_q;  // 18 + shed caps of the shadows
  fe_params_t                          fe_q;
  glob_cfg_t                           glob_q;
  logic        [       IrqW-1:0]       irq_enable_q;
  tbl_sel_e                            tbl_sel_q;
  logic        [    TblIdxW-1:0]       tbl_index_q;
  logic        [   TblDataW-1:0]       tbl_data_q;
  logic        [      NumCh-1:0]       stuck_clear_q;

  // ==========================================================================
  // SUB-UNITS
  // ==========================================================================
  logic                                decode;
  logic                                dec_error;
  logic                                dec_wait;
  logic        [           31:0]       read_data;
  logic                                write_en;
  logic                                tbl_done;
  logic                                tbl_refused;
  logic                                tbl_rdata_valid;
  logic        [   TblDataW-1:0]       tbl_rdata;
  logic                                tbl_index_ok;
  logic                                tbl_start;
  logic                                commit_set;
  logic                                commit_pending;
  logic                                commit_clash;
  logic                                shadow_write;
  logic        [          PqW:0]       pq_used;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                tbl_busy;
  logic                                apb_waiting;
  logic        [        PqW-1:0]       pq_newest;
  logic        [    PqDepth-1:0]       pq_valid;
  logic        [    PqDepth-1:0]       pq_idle;
  logic [PqDepth-1:0][PeriodW-1:0]     pq_period;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                none_in_flight;
  logic        [NumCounters-1:0][31:0] counters;
  logic        [       IrqW-1:0]       irq_status;
  logic                                irq_clear_en;
  logic                                paused;

  cb_apb_sub u_apb_sub (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb       (apb),
      .decode    (decode),
      .dec_error (dec_error),
      .dec_wait  (dec_wait),
      .read_data (read_data),
      .wait_done (tbl_done),
      .wait_error(tbl_refused),
      .write_en  (write_en),
      .waiting   (apb_waiting)
  );

  cb_param_queue #(
      .ResetParams(ParamsDefault)
  ) u_param_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .commit_set    (commit_set),
      .shadow_write  (shadow_write),
      .shadow        (shadow_q),
      .shadow_period (fe_q.period),
      .shadow_cost   (shadow_cost_q),
      .ws_accept     (cfg.ws_accept),
      .rec_done      (cfg.rec_done),
      .rec_pq_idx    (cfg.rec_pq_idx),
      .commit_pending(commit_pending),
      .commit_clash  (commit_clash),
      .start_blocked (cfg.ws_pq_full),
      .pq_idx        (cfg.ws_pq_idx),
      .entries       (cfg.pq),
      .entry_period  (pq_period),
      .entry_valid   (pq_valid),
      .entry_idle    (pq_idle),
      .newest        (pq_newest),
      .used          (pq_used),
      .none_in_flight(none_in_flight)
  );

  cb_counters #(
      .NumPorts(NumPorts),
      .NumCores(NumCores)
  ) u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .stat        (stat),
      .step_budget (glob_q.step_budget),
      .irq_clear_en(irq_clear_en),
      .irq_clear   (apb.pwdata[IrqW-1:0]),
      .counters    (counters),
      .irq_status  (irq_status)
  );

  cb_table_access #(
      .NumPorts  (NumPorts),
      .ChPerPort (ChPerPort),
      .NumCores  (NumCores),
      .CoreLanes (CoreLanes),
      .NumTargets(NumTargets)
  ) u_table_access (
      .clk        (clk),
      .rst_n      (rst_n),
      .table_sel  (tbl_sel_q),
      .index      (tbl_index_q),
      .wdata      (tbl_data_q),
      .index_ok   (tbl_index_ok),
      .start      (tbl_start),
      .start_write(apb.pwdata == CmdWriteRow),
      .done       (tbl_done),
      .refused    (tbl_refused),
      .rdata_valid(tbl_rdata_valid),
      .rdata      (tbl_rdata),
      .busy       (tbl_busy),
      .tbl        (tbl)
  );

  // ==========================================================================
  // PAUSED
  // ==========================================================================
  assign paused = pause_q & ~stat.window_open & none_in_flight & ~init_busy;

  // ==========================================================================
  // DECODE, IN THE SETUP CYCLE
  // ==========================================================================
  // The address is decoded once into a register select and a word index. Both are registered
  // at decode, so the read multiplexer and the write enables start from flip-flops.
  typedef enum logic [5:0] {
    SelNone,
    SelId,
    SelCtrl,
    SelStatus,
    SelCommit,
    SelWinLength,
    SelStepPeriod,
    SelHitLatency,
    SelReleaseDelay,
    SelL1Cfg,
    SelL1Thr,
    SelL2Cfg,
    SelL2Thr,
    SelRoCfg,
    SelRoThr,
    SelClassThr,
    SelTrigClassMask,
    SelTrigLogitThr,
    SelTrigLatency,
    SelShedInputs,
    SelShedSpikes1,
    SelShedSpikes2,
    SelMaskCfg,
    SelReleaseSteps,
    SelStepBudget,
    SelIrqStatus,
    SelIrqEnable,
    SelCounter,
    SelMaskStatus,
    SelStuckStatus,
    SelTblIndex,
    SelTblData,
    SelTblCmd
  } reg_sel_e;

  localparam int WordW = 5;  // counter index, status word or data word

  logic     [     15:0] addr;
  logic     [     31:0] wdata;
  reg_sel_e             sel;
  logic     [WordW-1:0] word;
  logic                 mapped;
  logic                 read_only;
  logic                 value_error;
  logic     [      5:0] counter_idx;

  assign addr = apb.paddr;
  assign wdata = apb.pwdata;
  assign counter_idx = addr[7:2];

  function automatic logic outside(input logic [31:0] value, input int low, input int high);
    return value < 32'(low) || value > 32'(high);
  endfunction

  always_comb begin
    sel         = SelNone;
    word        = addr[WordW+1:2];
    mapped      = 1'b1;
    read_only   = 1'b0;
    value_error = 1'b0;

    if (addr[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else if (addr[15:8] == AddrCounterBase[15:8]) begin
      sel       = SelCounter;
      read_only = 1'b1;
      mapped    = 32'(counter_idx) < NumCounters;
    end else if (addr[15:5] == AddrMaskStatus[15:5]) begin
      sel       = SelMaskStatus;
      read_only = 1'b1;
    end else if (addr[15:5] == AddrStuckStatus[15:5]) begin
      sel = SelStuckStatus;
    end else begin
      case (addr)
        AddrId: begin
          sel       = SelId;
          read_only = 1'b1;
        end
        AddrCtrl:          sel = SelCtrl;
        AddrStatus: begin
          sel       = SelStatus;
          read_only = 1'b1;
        end
        AddrCommit: begin
          sel         = SelCommit;
          value_error = wdata[0] && (shadow_cost_q >= fe_q.period || commit_clash);
        end
        AddrWinLength: begin
          sel         = SelWinLength;
          value_error = outside(wdata, LengthMin, LengthMax);
        end
        AddrStepPeriod: begin
          sel         = SelStepPeriod;
          value_error = outside(wdata, PeriodMin, PeriodMax);
        end
        AddrHitLatency: begin
          sel         = SelHitLatency;
          value_error = outside(wdata, 0, HitLatencyMax);
        end
        AddrReleaseDelay: begin
          sel         = SelReleaseDelay;
          value_error = outside(wdata, 0, ReleaseDelayMax);
        end
        AddrL1Cfg:         sel = SelL1Cfg;
        AddrL1Thr: begin
          sel         = SelL1Thr;
          value_error = outside(wdata, ThrMin, ThrMax);
        end
        AddrL2Cfg:         sel = SelL2Cfg;
        AddrL2Thr: begin
          sel         = SelL2Thr;
          value_error = outside(wdata, ThrMin, ThrMax);
        end
        AddrRoCfg:         sel = SelRoCfg;
        AddrRoThr: begin
          sel         = SelRoThr;
          value_error = outside(wdata, ThrMin, ThrMax);
        end
        AddrClassThr:      sel = SelClassThr;
        AddrTrigClassMask: sel = SelTrigClassMask;
        AddrTrigLogitThr:  sel = SelTrigLogitThr;
        AddrTrigLatency: begin
          sel         = SelTrigLatency;
          value_error = outside(wdata, 0, TrigLatencyMax);
        end
        AddrShedInputs:    sel = SelShedInputs;
        AddrShedSpikes1:   sel = SelShedSpikes1;
        AddrShedSpikes2:   sel = SelShedSpikes2;
        AddrMaskCfg:       sel = SelMaskCfg;
        AddrReleaseSteps:  sel = SelReleaseSteps;
        AddrStepBudget:    sel = SelStepBudget;
        AddrIrqStatus:     sel = SelIrqStatus;
        AddrIrqEnable:     sel = SelIrqEnable;
        AddrTblIndex:      sel = SelTblIndex;
        AddrTblData, AddrTblData + 16'h4, AddrTblData + 16'h8, AddrTblData + 16'hC: begin
          sel  = SelTblData;
          word = WordW'(addr[3:2] - 2'd1);
        end
        AddrTblCmd: begin
          sel         = SelTblCmd;
          value_error = !paused || !tbl_index_ok || (wdata != CmdWriteRow && wdata != CmdReadRow);
        end
        default:           mapped = 1'b0;
      endcase
    end
  end

  assign dec_error = !mapped || (apb.pwrite && (apb.pstrb != 4'hF || read_only || value_error));
  assign dec_wait  = sel == SelTblCmd && apb.pwrite && !dec_error;
  assign tbl_start = decode && dec_wait;

  reg_sel_e             sel_q;
  logic     [WordW-1:0] word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_q  <= SelNone;
      word_q <= '0;
    end else if (decode) begin
      sel_q  <= mapped ? sel : SelNone;
      word_q <= word;
    end
  end

  // ==========================================================================
  // READ MULTIPLEXER, IN THE FIRST ACCESS CYCLE
  // ==========================================================================
  logic [32*StatusWords-1:0] mask_all;
  logic [32*StatusWords-1:0] stuck_all;
  logic [              31:0] read_value;

  assign mask_all  = (32 * StatusWords)'(stat.mask_state);
  assign stuck_all = (32 * StatusWords)'(stat.stuck_state);

  // The threshold of a layer has its own register
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] layer_word(input layer_cfg_t layer);
    logic [31:0] value;
    value = '0;
    value[DecayW-1:0] = layer.decay;
    value[CfgIfBit] = layer.if_mode;
    value[CfgResetZeroBit] = layer.reset_zero;
    value[CfgPerNeuronDecayBit] = layer.per_neuron_decay;
    value[CfgPerNeuronThrBit] = layer.per_neuron_thr;
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    read_value = '0;
    case (sel_q)
      SelId: read_value = IdValue;
      SelCtrl: read_value = {30'd0, glob_q.scrub_en, pause_q};
      SelStatus: begin
        read_value[StPausedBit] = paused;
        read_value[StWindowOpenBit] = stat.window_open;
        read_value[StSeqBusyBit] = stat.seq_busy;
        read_value[StInitBusyBit] = init_busy;
        read_value[StCommitPendingBit] = commit_pending;
        read_value[StBacklogLsb+:6] = stat.backlog;
        read_value[StPqUsedLsb+:PqW+1] = pq_used;
      end
      SelWinLength: read_value = 32'(fe_q.length);
      SelStepPeriod: read_value = 32'(fe_q.period);
      SelHitLatency: read_value = 32'(fe_q.hit_latency);
      SelReleaseDelay: read_value = 32'(fe_q.release_delay);
      SelL1Cfg: read_value = layer_word(shadow_q.l1);
      SelL1Thr: read_value = 32'(shadow_q.l1.thr);
      SelL2Cfg: begin
        read_value = layer_word(shadow_q.l2);
        read_value[CfgRecurBit] = shadow_q.recur_en;
      end
      SelL2Thr: read_value = 32'(shadow_q.l2.thr);
      SelRoCfg: begin
        read_value = layer_word(shadow_q.ro);
        read_value[CfgSpikeModeBit] = shadow_q.ro_spike_mode;
        read_value[CfgRuleLsb+:2] = shadow_q.rule;
      end
      SelRoThr: read_value = 32'(shadow_q.ro.thr);
      SelClassThr: read_value = 32'(shadow_q.class_thr);
      SelTrigClassMask: read_value = 32'(shadow_q.trig_class_mask);
      SelTrigLogitThr: read_value = 32'(shadow_q.trig_logit_thr);
      SelTrigLatency: read_value = 32'(shadow_q.trig_latency);
      SelShedInputs: read_value = 32'(shadow_q.shed_inputs);
      SelShedSpikes1: read_value = 32'(shadow_q.shed_spikes1);
      SelShedSpikes2: read_value = 32'(shadow_q.shed_spikes2);
      SelMaskCfg: begin
        read_value[MaskOnLsb+:7] = glob_q.mask_on;
        read_value[MaskOffLsb+:7] = glob_q.mask_off;
        read_value[StuckStepsLsb+:8] = glob_q.stuck_steps;
      end
      SelReleaseSteps: read_value = 32'(glob_q.release_steps);
      SelStepBudget: read_value = 32'(glob_q.step_budget);
      SelIrqStatus: read_value = 32'(irq_status);
      SelIrqEnable: read_value = 32'(irq_enable_q);
      SelCounter: begin
        if (32'(word_q) < NumCounters) read_value = counters[word_q];
      end
      SelMaskStatus: read_value = mask_all[32*word_q[2:0]+:32];
      SelStuckStatus: read_value = stuck_all[32*word_q[2:0]+:32];
      SelTblIndex: begin
        read_value[TblIdxW-1:0]  = tbl_index_q;
        read_value[TblSelLsb+:2] = tbl_sel_q;
      end
      SelTblData: read_value = tbl_data_q[32*word_q[1:0]+:32];
      default: ;
    endcase
  end

  assign read_data = read_value;

  // ==========================================================================
  // WRITES, IN THE COMPLETING ACCESS CYCLE
  // ==========================================================================
  logic write_stuck;

  assign write_stuck  = write_en && sel_q == SelStuckStatus;
  assign commit_set   = write_en && sel_q == SelCommit && wdata[0];
  assign irq_clear_en = write_en && sel_q == SelIrqStatus;

  always_comb begin
    case (sel_q)
      SelWinLength, SelStepPeriod, SelHitLatency, SelReleaseDelay, SelL1Cfg, SelL1Thr, SelL2Cfg,
      SelL2Thr, SelRoCfg, SelRoThr, SelClassThr, SelTrigClassMask, SelTrigLogitThr,
      SelTrigLatency, SelShedInputs, SelShedSpikes1, SelShedSpikes2:
      shadow_write = write_en;
      default: shadow_write = 1'b0;
    endcase
  end

  // Shadow cost, registered with the caps so that COMMIT compares flip-flops
  logic [8:0] shed_inputs_next;
  logic [7:0] shed_spikes1_next;
  logic [6:0] shed_spikes2_next;

  assign shed_inputs_next  = write_en && sel_q == SelShedInputs ? wdata[8:0] :
      shadow_q.shed_inputs;
  assign shed_spikes1_next = write_en && sel_q == SelShedSpikes1 ? wdata[7:0] :
      shadow_q.shed_spikes1;
  assign shed_spikes2_next = write_en && sel_q == SelShedSpikes2 ? wdata[6:0] :
      shadow_q.shed_spikes2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_cost_q <= CostDefault;
    end else begin
      shadow_cost_q <= PeriodW'(StepOverhead) + PeriodW'(shed_inputs_next) +
          PeriodW'(shed_spikes1_next) + PeriodW'(shed_spikes2_next);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pause_q      <= 1'b1;
      shadow_q     <= ParamsDefault;
      fe_q         <= FeDefault;
      glob_q       <= GlobDefault;
      irq_enable_q <= '0;
      tbl_sel_q    <= TblChannel;
      tbl_index_q  <= '0;
      tbl_data_q   <= '0;
    end else begin
      if (write_en) begin
        case (sel_q)
          SelCtrl: begin
            pause_q         <= wdata[0];
            glob_q.scrub_en <= wdata[1];
          end
          SelWinLength:     fe_q.length <= wdata[LenW-1:0];
          SelStepPeriod:    fe_q.period <= wdata[PeriodW-1:0];
          SelHitLatency:    fe_q.hit_latency <= wdata[HitLatW-1:0];
          SelReleaseDelay:  fe_q.release_delay <= wdata[RelDelayW-1:0];
          SelL1Cfg: begin
            shadow_q.l1.decay            <= wdata[DecayW-1:0];
            shadow_q.l1.if_mode          <= wdata[CfgIfBit];
            shadow_q.l1.reset_zero       <= wdata[CfgResetZeroBit];
            shadow_q.l1.per_neuron_decay <= wdata[CfgPerNeuronDecayBit];
            shadow_q.l1.per_neuron_thr   <= wdata[CfgPerNeuronThrBit];
          end
          SelL1Thr:         shadow_q.l1.thr <= wdata[ThrW-1:0];
          SelL2Cfg: begin
            shadow_q.l2.decay            <= wdata[DecayW-1:0];
            shadow_q.l2.if_mode          <= wdata[CfgIfBit];
            shadow_q.l2.reset_zero       <= wdata[CfgResetZeroBit];
            shadow_q.l2.per_neuron_decay <= wdata[CfgPerNeuronDecayBit];
            shadow_q.l2.per_neuron_thr   <= wdata[CfgPerNeuronThrBit];
            shadow_q.recur_en            <= wdata[CfgRecurBit];
          end
          SelL2Thr:         shadow_q.l2.thr <= wdata[ThrW-1:0];
          SelRoCfg: begin
            shadow_q.ro.decay            <= wdata[DecayW-1:0];
            shadow_q.ro.if_mode          <= wdata[CfgIfBit];
            shadow_q.ro.reset_zero       <= wdata[CfgResetZeroBit];
            shadow_q.ro.per_neuron_decay <= wdata[CfgPerNeuronDecayBit];
            shadow_q.ro.per_neuron_thr   <= wdata[CfgPerNeuronThrBit];
            shadow_q.ro_spike_mode       <= wdata[CfgSpikeModeBit];
            shadow_q.rule                <= rule_e'(wdata[CfgRuleLsb+:2]);
          end
          SelRoThr:         shadow_q.ro.thr <= wdata[ThrW-1:0];
          SelClassThr:      shadow_q.class_thr <= wdata[15:0];
          SelTrigClassMask: shadow_q.trig_class_mask <= wdata[15:0];
          SelTrigLogitThr:  shadow_q.trig_logit_thr <= wdata[15:0];
          SelTrigLatency:   shadow_q.trig_latency <= wdata[TrigLatW-1:0];
          SelShedInputs:    shadow_q.shed_inputs <= wdata[8:0];
          SelShedSpikes1:   shadow_q.shed_spikes1 <= wdata[7:0];
          SelShedSpikes2:   shadow_q.shed_spikes2 <= wdata[6:0];
          SelMaskCfg: begin
            glob_q.mask_on     <= wdata[MaskOnLsb+:7];
            glob_q.mask_off    <= wdata[MaskOffLsb+:7];
            glob_q.stuck_steps <= wdata[StuckStepsLsb+:8];
          end
          SelReleaseSteps:  glob_q.release_steps <= wdata[15:0];
          SelStepBudget:    glob_q.step_budget <= wdata[15:0];
          SelIrqEnable:     irq_enable_q <= wdata[IrqW-1:0];
          SelTblIndex: begin
            tbl_index_q <= wdata[TblIdxW-1:0];
            tbl_sel_q   <= tbl_sel_e'(wdata[TblSelLsb+:2]);
          end
          SelTblData:       tbl_data_q[32*word_q[1:0]+:32] <= wdata;
          default:          ;
        endcase
      end

      if (tbl_rdata_valid) tbl_data_q <= tbl_rdata;
    end
  end

  // Channel stuck clear, one cycle after the STUCK_STATUS write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stuck_clear_q <= '0;
    end else if (write_stuck) begin
      stuck_clear_q <= NumCh'((32 * StatusWords)'(wdata) << (32 * word_q[2:0]));
    end else begin
      stuck_clear_q <= '0;
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign cfg.init_busy = init_busy;
  assign cfg.paused = paused;
  assign cfg.glob = glob_q;
  assign cfg.ws_pause = pause_q;
  assign cfg.ws_commit_pending = commit_pending;
  assign cfg.ws_fe = fe_q;
  assign cfg.stuck_clear = stuck_clear_q;

  assign irq = |(irq_status & irq_enable_q);

endmodule
