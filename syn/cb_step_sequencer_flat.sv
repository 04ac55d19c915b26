// Step sequencer with flat ports, for layout of the sequencer on its own.
module cb_step_sequencer_flat
  import cb_pkg::*;
#(
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    parameter int CoreLanes = CoreLanesFull,
    localparam int NumCh = NumPorts * ChPerPort
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input logic                      cfg_init_busy,
    input logic                      cfg_paused,
    input glob_cfg_t                 cfg_glob,
    input win_params_t [PqDepth-1:0] cfg_pq,

    // DESCRIPTORS
    input  logic                               desc_valid,
    output logic                               desc_ready,
    input  desc_t                              desc_head,
    input  logic  [         5:0]               desc_backlog,
    output logic                               free_valid,
    output logic  [MaxLanes-1:0][PoolCntW-1:0] free_count,

    // POOLS
    output logic        [NumPorts-1:0]             pool_rd_en,
    output logic        [NumPorts-1:0][PoolAw-1:0] pool_rd_addr,
    input  pool_entry_t [NumPorts-1:0]             pool_rd_data,

    // EVENT BUS
    output logic                                 ev_valid,
    output phase_e                               ev_phase,
    output logic   [         7:0]                ev_src,
    output logic   [    ValW-1:0]                ev_value,
    output logic                                 ev_carry,
    output logic                                 fire_valid,
    output phase_e                               fire_phase,
    output logic                                 fire_last,
    output logic   [     PqW-1:0]                fire_pq,
    input  logic   [NumCores-1:0][CoreLanes-1:0] spk_bits,

    // STEP CONTEXT
    output logic [WseqW-1:0] ro_win_seq,
    output logic [StepW-1:0] ro_step,
    output logic             ro_last,
    output logic             ro_eos,
    output logic [  PqW-1:0] ro_pq_idx,
    output logic [TimeW-1:0] ro_t_end,
    output logic             ro_shed_mode,
    output logic [HitsW-1:0] ro_shed_hits,
    output logic [HitsW-1:0] ro_masked_hits,

    // STATUS
    output logic             step_done,
    output logic [     15:0] step_cycles,
    output logic             shed_step,
    output logic [HitsW-1:0] binned_hits,
    output logic [HitsW-1:0] shed_hits,
    output logic [      7:0] spikes_dropped,
    output logic             seq_busy
);
  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_desc_if desc ();
  cb_pool_rd_if pool[NumPorts] ();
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

  // PORT MAPPING
  assign cfg.init_busy   = cfg_init_busy;
  assign cfg.paused      = cfg_paused;
  assign cfg.glob        = cfg_glob;
  assign cfg.pq          = cfg_pq;
  assign cfg.stuck_clear = '0;

  assign desc.valid      = desc_valid;
  assign desc.head       = desc_head;
  assign desc.backlog    = desc_backlog;
  assign desc_ready      = desc.ready;
  assign free_valid      = desc.free_valid;
  assign free_count      = desc.free_count;

  for (genvar p = 0; p < NumPorts; p++) begin : g_pool
    assign pool_rd_en[p]   = pool[p].rd_en;
    assign pool_rd_addr[p] = pool[p].rd_addr;
    assign pool[p].rd_data = pool_rd_data[p];
  end

  assign ev_valid       = bus.ev_valid;
  assign ev_phase       = bus.ev_phase;
  assign ev_src         = bus.ev_src;
  assign ev_value       = bus.ev_value;
  assign ev_carry       = bus.ev_carry;
  assign fire_valid     = bus.fire_valid;
  assign fire_phase     = bus.fire_phase;
  assign fire_last      = bus.fire_last;
  assign fire_pq        = bus.fire_pq;
  assign bus.spk_bits   = spk_bits;

  assign ro_win_seq     = ro.win_seq;
  assign ro_step        = ro.step;
  assign ro_last        = ro.last;
  assign ro_eos         = ro.eos;
  assign ro_pq_idx      = ro.pq_idx;
  assign ro_t_end       = ro.t_end;
  assign ro_shed_mode   = ro.shed_mode;
  assign ro_shed_hits   = ro.shed_hits;
  assign ro_masked_hits = ro.masked_hits;

  assign step_done      = stat.step_done;
  assign step_cycles    = stat.step_cycles;
  assign shed_step      = stat.shed_step;
  assign binned_hits    = stat.binned_hits;
  assign shed_hits      = stat.shed_hits;
  assign spikes_dropped = stat.spikes_dropped;
  assign seq_busy       = stat.seq_busy;

  cb_step_sequencer #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) u_sequencer (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .desc (desc),
      .pool (pool),
      .bus  (bus),
      .ro   (ro),
      .stat (stat)
  );

endmodule
