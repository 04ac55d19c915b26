// APB4 registers, parameter queue, counters, table access and interrupts.
module cb_regs
  import cb_pkg::*;
  import cb_regs_pkg::*;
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
  localparam int InitCntW = $clog2(InitCycles);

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
  cb_reg_store #(
      .NumCh(NumCh)
  ) u_reg_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_en       (write_en),
      .sel_q          (sel_q),
      .word_q         (word_q[2:0]),
      .wdata          (wdata),
      .tbl_rdata_valid(tbl_rdata_valid),
      .tbl_rdata      (tbl_rdata),
      .commit_set     (commit_set),
      .shadow_write   (shadow_write),
      .irq_clear_en   (irq_clear_en),
      .pause          (pause_q),
      .shadow         (shadow_q),
      .shadow_cost    (shadow_cost_q),
      .fe             (fe_q),
      .glob           (glob_q),
      .irq_enable     (irq_enable_q),
      .tbl_sel        (tbl_sel_q),
      .tbl_index      (tbl_index_q),
      .tbl_data       (tbl_data_q),
      .stuck_clear    (stuck_clear_q)
  );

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
