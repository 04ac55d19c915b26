// Register storage written by APB accesses: control, shadows, live settings and table staging.
module cb_reg_store
  import cb_pkg::*;
  import cb_regs_pkg::*;
#(
    parameter int NumCh = NumPortsFull * ChPerPortFull
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        write_en,         // write completes without error
    input  reg_sel_e                    sel_q,            // select registered at decode
    input  logic        [          2:0] word_q,           // status word or data word
    input  logic        [         31:0] wdata,
    input  logic                        tbl_rdata_valid,
    input  logic        [ TblDataW-1:0] tbl_rdata,
    output logic                        commit_set,
    output logic                        shadow_write,
    output logic                        irq_clear_en,
    output logic                        pause,            // CTRL.PAUSE
    output win_params_t                 shadow,
    output logic        [  PeriodW-1:0] shadow_cost,      // 18 + shed caps of the shadows
    output fe_params_t                  fe,
    output glob_cfg_t                   glob,
    output logic        [     IrqW-1:0] irq_enable,
    output tbl_sel_e                    tbl_sel,
    output logic        [  TblIdxW-1:0] tbl_index,
    output logic        [ TblDataW-1:0] tbl_data,
    output logic        [    NumCh-1:0] stuck_clear
);

  // The largest cost, 18 + 511 + 255 + 127 = 911, fits the period width
  localparam logic [PeriodW-1:0] CostDefault = PeriodW'(StepOverhead) +
      PeriodW'(ParamsDefault.shed_inputs) + PeriodW'(ParamsDefault.shed_spikes1) +
      PeriodW'(ParamsDefault.shed_spikes2);

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  logic                       pause_q;
  win_params_t                shadow_q;
  logic        [ PeriodW-1:0] shadow_cost_q;
  fe_params_t                 fe_q;
  glob_cfg_t                  glob_q;
  logic        [    IrqW-1:0] irq_enable_q;
  tbl_sel_e                   tbl_sel_q;
  logic        [ TblIdxW-1:0] tbl_index_q;
  logic        [TblDataW-1:0] tbl_data_q;
  logic        [   NumCh-1:0] stuck_clear_q;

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
  assign pause = pause_q;
  assign shadow = shadow_q;
  assign shadow_cost = shadow_cost_q;
  assign fe = fe_q;
  assign glob = glob_q;
  assign irq_enable = irq_enable_q;
  assign tbl_sel = tbl_sel_q;
  assign tbl_index = tbl_index_q;
  assign tbl_data = tbl_data_q;
  assign stuck_clear = stuck_clear_q;

endmodule
