// Shared types, field widths and fixed timing constants of the trigger engine.
package cb_pkg;

  // ==========================================================================
  // FULL-SIZE GEOMETRY
  // ==========================================================================
  localparam int NumPortsFull = 4;
  localparam int ChPerPortFull = 64;
  localparam int NumCoresFull = 8;
  localparam int CoreLanesFull = 16;

  // ==========================================================================
  // FIELD WIDTHS
  // ==========================================================================
  localparam int TagW = 5;
  localparam int ChW = 8;
  localparam int TsW = 10;
  localparam int AmpW = 8;
  localparam int ValW = 8;
  localparam int InW = 8;  // input index
  localparam int GsnW = 16;  // global step sequence number
  localparam int StepW = 8;  // step index within a window
  localparam int LenW = 9;  // window length, 1 to 256
  localparam int WseqW = 8;  // window sequence number
  localparam int TimeW = 32;  // free-running cycle counter
  localparam int HitsW = 16;  // hit count of a sample or event
  localparam int PeriodW = 10;
  localparam int HitLatW = 10;
  localparam int RelDelayW = 12;
  localparam int TrigLatW = 10;

  localparam int WgtW = 8;  // Q4.4
  localparam int MemW = 16;  // Q6.10
  localparam int AccW = 24;
  localparam int DecayW = 8;  // Q0.8
  localparam int ThrW = 15;  // 1 to 32767
  localparam int CountW = 9;  // spike count of a readout class
  localparam int RecW = 64;

  localparam int PoolDepth = 1024;
  localparam int PoolAw = 10;
  localparam int PoolCntW = 7;  // events of one lane in one step, 0 to 64
  localparam int DescDepth = 32;
  localparam int PqDepth = 4;
  localparam int PqW = 2;
  localparam int RecFifoDepth = 8;
  localparam int TrigQueueDepth = 14;
  localparam int HistSteps = 64;  // sliding rate window

  localparam int SynAw = 9;  // up to 512 rows per core

  localparam int MaxLanes = 4;  // descriptor fields are sized for four pooling lanes

  // ==========================================================================
  // FIXED TIMING
  // ==========================================================================
  localparam int InitCycles = 128;
  localparam int StepOverhead = 18;  // D = 18 + n_in + n_s1 + n_s2
  localparam int FirstEventOffset = 3;  // first layer 1 event at S + 3
  localparam int EventToCompare = 4;  // compare of a phase at last event + 4
  localparam int TrigPath = 3;  // trigger arrival A = E + 3
  localparam int ShedBacklog = 8;  // released steps waiting that start shed mode

  // ==========================================================================
  // SYNAPSE ROW MAP
  // ==========================================================================
  // Rows 0 to NumInputs-1 hold W1 in every core. Layer 2 cores add W2 from row NumInputs and
  // Wrec from row NumInputs + L1 neurons; the readout core adds W3 from row NumInputs.
  // At full size these are rows 256, 384 and 256.

  // ==========================================================================
  // HIT WORD
  // ==========================================================================
  typedef struct packed {
    logic            parity;
    logic [TagW-1:0] tag;
    logic [ChW-1:0]  channel;
    logic [TsW-1:0]  ts;
    logic [AmpW-1:0] amp;
  } hit_word_t;

  // ==========================================================================
  // CONDITIONER TO BINNER
  // ==========================================================================
  typedef enum logic {
    SmpData = 1'b0,
    SmpSeal = 1'b1
  } smp_kind_e;

  // A data sample carries one channel's pile-up sum. A seal closes one step of one port and
  // carries that port's masked-hit count of the step in the hits field.
  typedef struct packed {
    smp_kind_e        kind;
    logic [GsnW-1:0]  gsn;
    logic [InW-1:0]   input_idx;
    logic [ValW-1:0]  value;
    logic [HitsW-1:0] hits;
  } sample_t;

  // ==========================================================================
  // EVENT POOL ENTRY
  // ==========================================================================
  typedef struct packed {
    logic [HitsW-1:0] hits;
    logic [ValW-1:0]  value;
    logic [InW-1:0]   input_idx;
  } pool_entry_t;

  // ==========================================================================
  // STEP DESCRIPTOR
  // ==========================================================================
  typedef struct packed {
    logic [GsnW-1:0]                   gsn;
    logic [WseqW-1:0]                  win_seq;
    logic [StepW-1:0]                  step;
    logic                              last;         // last step of its window
    logic                              eos;          // window closed by eos (with last)
    logic [PqW-1:0]                    pq_idx;
    logic [TimeW-1:0]                  t_end;
    logic [TimeW-1:0]                  t_release;
    logic [MaxLanes-1:0][PoolCntW-1:0] lane_count;
    logic [MaxLanes-1:0][PoolAw-1:0]   lane_base;
    logic [HitsW-1:0]                  total_hits;
    logic [HitsW-1:0]                  masked_hits;
  } desc_t;

  // ==========================================================================
  // PARAMETERS
  // ==========================================================================
  typedef struct packed {
    logic [DecayW-1:0] decay;
    logic              if_mode;
    logic              reset_zero;
    logic              per_neuron_decay;
    logic              per_neuron_thr;
    logic [ThrW-1:0]   thr;
  } layer_cfg_t;

  typedef enum logic [1:0] {
    RuleArgmax   = 2'd0,
    RuleFirst    = 2'd1,
    RuleThrArgmax = 2'd2,
    RuleLogit    = 2'd3
  } rule_e;

  // Per-window set, held in the parameter queue.
  typedef struct packed {
    layer_cfg_t          l1;
    layer_cfg_t          l2;
    layer_cfg_t          ro;
    logic                recur_en;
    logic                ro_spike_mode;    // 0 membrane, 1 spike count
    rule_e               rule;
    logic [15:0]         class_thr;
    logic [15:0]         trig_class_mask;
    logic [15:0]         trig_logit_thr;
    logic [TrigLatW-1:0] trig_latency;
    logic [8:0]          shed_inputs;
    logic [7:0]          shed_spikes1;
    logic [6:0]          shed_spikes2;
  } win_params_t;

  // Per-window front-end set, taken by the binner at window_start.
  typedef struct packed {
    logic [LenW-1:0]      length;
    logic [PeriodW-1:0]   period;
    logic [HitLatW-1:0]   hit_latency;
    logic [RelDelayW-1:0] release_delay;
  } fe_params_t;

  // Global settings, live.
  typedef struct packed {
    logic [6:0]  mask_on;
    logic [6:0]  mask_off;
    logic [15:0] release_steps;
    logic [7:0]  stuck_steps;
    logic [15:0] step_budget;
    logic        scrub_en;
  } glob_cfg_t;

  // ==========================================================================
  // TABLE ACCESS
  // ==========================================================================
  typedef enum logic [1:0] {
    TblChannel = 2'd0,
    TblWeight  = 2'd1,
    TblNeuron  = 2'd2
  } tbl_sel_e;

  localparam int TblIdxW = 12;
  localparam int TblDataW = 128;

  // Channel table word
  localparam int ChPedLsb = 0;
  localparam int ChThrLsb = 8;
  localparam int ChInputLsb = 16;
  localparam int ChMappedBit = 24;
  localparam int ChEnableBit = 25;

  // Neuron table word: [14:0] threshold, [23:16] decay; index [9:8] layer, [7:0] neuron
  localparam int NrnThrLsb = 0;
  localparam int NrnDecayLsb = 16;

  typedef enum logic [1:0] {
    LayerL1 = 2'd0,
    LayerL2 = 2'd1,
    LayerRo = 2'd2
  } layer_e;

  // ==========================================================================
  // EVENT BUS
  // ==========================================================================
  typedef enum logic [1:0] {
    PhaseIdle = 2'd0,
    PhaseL1   = 2'd1,
    PhaseL2   = 2'd2,
    PhaseRo   = 2'd3
  } phase_e;

  // ==========================================================================
  // DECISION RECORD
  // ==========================================================================
  typedef struct packed {
    logic             is_logit;
    logic             eos;
    logic             poisoned;
    logic             degraded;
    logic             trig_late;
    logic             trig_issued;
    logic             early;
    logic             decided;
    logic [WseqW-1:0] win_seq;
    logic [11:0]      masked_hits;
    logic [11:0]      shed_hits;
    logic [StepW-1:0] step;
    logic [15:0]      result;
  } record_t;

  // ==========================================================================
  // INTERRUPT STATUS BITS
  // ==========================================================================
  localparam int IrqDed = 0;
  localparam int IrqParity = 1;
  localparam int IrqRecDrop = 2;
  localparam int IrqTrigLate = 3;
  localparam int IrqTrigDrop = 4;
  localparam int IrqWinRefused = 5;
  localparam int IrqReleaseMiss = 6;
  localparam int IrqOverrun = 7;
  localparam int IrqDegraded = 8;
  localparam int IrqStuck = 9;
  localparam int IrqRecord = 10;
  localparam int IrqSec = 11;
  localparam int IrqW = 12;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  function automatic logic signed [MemW-1:0] sat16(input logic signed [AccW+1:0] value);
    if (value > 26'sd32767) return 16'sh7fff;
    if (value < -26'sd32768) return 16'sh8000;
    return value[MemW-1:0];
  endfunction

endpackage
