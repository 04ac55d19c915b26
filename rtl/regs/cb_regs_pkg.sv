// Register map, select codes and reset values of the APB registers.
package cb_regs_pkg;
  import cb_pkg::*;

  localparam int StatusWords = 8;  // 32 channels per MASK_STATUS or STUCK_STATUS word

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
  // REGISTER SELECT
  // ==========================================================================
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
  localparam glob_cfg_t GlobDefault = '{
      mask_on: 7'd48,
      mask_off: 7'd8,
      release_steps: 16'd128,
      stuck_steps: 8'd32,
      step_budget: 16'd96,
      scrub_en: 1'b0
  };

endpackage
