// Lint harness: the sequencer with its interfaces driven from top-level ports.
module cb_seq_lint_top
  import cb_pkg::*;
#(
    parameter int NumPorts  = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores  = NumCoresFull,
    parameter int CoreLanes = CoreLanesFull
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  win_params_t [ PqDepth-1:0]                pq,
    input  logic                                      desc_valid,
    input  desc_t                                     desc_head,
    input  logic        [         5:0]                desc_backlog,
    input  pool_entry_t [NumPorts-1:0]                pool_data,
    input  logic        [NumCores-1:0][CoreLanes-1:0] spk_bits,
    output logic                                      observe
);

  cb_cfg_if #(.NumCh(NumPorts * ChPerPort)) cfg ();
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

  assign cfg.init_busy   = 1'b0;
  assign cfg.paused      = 1'b0;
  assign cfg.glob        = '0;
  assign cfg.pq          = pq;
  assign cfg.stuck_clear = '0;
  assign desc.valid      = desc_valid;
  assign desc.head       = desc_head;
  assign desc.backlog    = desc_backlog;
  assign bus.spk_bits    = spk_bits;

  logic [NumPorts-1:0] pool_seen;

  for (genvar p = 0; p < NumPorts; p++) begin : g_pool
    assign pool[p].rd_data = pool_data[p];
    assign pool_seen[p]    = pool[p].rd_en ^ (^pool[p].rd_addr);
  end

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

  assign observe = ^{desc.ready, desc.free_valid, desc.free_count, pool_seen, bus.ev_valid,
                     bus.ev_phase, bus.ev_src, bus.ev_value, bus.ev_carry, bus.fire_valid,
                     bus.fire_phase, bus.fire_last, bus.fire_pq, ro.win_seq, ro.step, ro.last,
                     ro.eos, ro.pq_idx, ro.t_end, ro.shed_mode, ro.shed_hits, ro.masked_hits,
                     stat.step_done, stat.step_cycles, stat.shed_step, stat.binned_hits,
                     stat.shed_hits, stat.spikes_dropped, stat.seq_busy};

endmodule
