// Step sequencer: descriptor intake, lane merge, phase control and spike routing.
module cb_step_sequencer
  import cb_pkg::*;
#(
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    parameter int CoreLanes = CoreLanesFull
) (
    input logic           clk,
    input logic           rst_n,
    cb_cfg_if.unit        cfg,
    cb_desc_if.seq        desc,
    cb_pool_rd_if.seq     pool [NumPorts],
    cb_evbus_if.seq       bus,
    cb_readout_if.seq     ro,
    cb_stat_if.seq        stat
);
  // STUB
  assign desc.ready = 1'b0;
  assign desc.free_valid = 1'b0;
  assign desc.free_count = '0;
  for (genvar p = 0; p < NumPorts; p++) begin : g_p
    assign pool[p].rd_en = 1'b0;
    assign pool[p].rd_addr = '0;
  end
  assign bus.ev_valid = 1'b0;
  assign bus.ev_phase = PhaseIdle;
  assign bus.ev_src = '0;
  assign bus.ev_value = '0;
  assign bus.ev_carry = 1'b0;
  assign bus.fire_valid = 1'b0;
  assign bus.fire_phase = PhaseIdle;
  assign bus.fire_last = 1'b0;
  assign bus.fire_pq = '0;
  assign ro.win_seq = '0;
  assign ro.step = '0;
  assign ro.last = 1'b0;
  assign ro.eos = 1'b0;
  assign ro.pq_idx = '0;
  assign ro.t_end = '0;
  assign ro.shed_mode = 1'b0;
  assign ro.shed_hits = '0;
  assign ro.masked_hits = '0;
  assign stat.step_done = 1'b0;
  assign stat.step_cycles = '0;
  assign stat.shed_step = 1'b0;
  assign stat.binned_hits = '0;
  assign stat.shed_hits = '0;
  assign stat.spikes_dropped = '0;
  assign stat.seq_busy = 1'b0;
endmodule
