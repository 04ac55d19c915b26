// Step sequencer: descriptor intake, lane merge, phase control and spike routing.
// verilog_format: off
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
// verilog_format: on

  // ==========================================================================
  // GEOMETRY AND STATES
  // ==========================================================================
  localparam int NumLanes = NumPorts;
  localparam int NumInputs = NumPorts * ChPerPort;
  localparam int NumL1 = NumCores * CoreLanes;
  localparam int NumL2 = NumCores / 2 * CoreLanes;
  localparam int IdxW = $clog2(NumL1);
  localparam int NinW = 9;
  localparam int Ns1W = 8;
  localparam int Ns2W = 7;
  localparam int CycW = 16;
  localparam int DropW = 8;
  localparam int CapW = 8;
  localparam int LeftW = $clog2(NumL1 + 1);

  typedef enum logic [3:0] {
    StIdle     = 4'd0,
    StL1Fetch  = 4'd1,
    StL1Events = 4'd2,
    StL1Drain  = 4'd3,
    StL2Events = 4'd4,
    StL2Drain  = 4'd5,
    StRoEvents = 4'd6,
    StRoDrain  = 4'd7,
    StDecide   = 4'd8
  } state_e;

  state_e             state_q;
  state_e             state_next;
  // Release time and pool bases are used only in the pop cycle, so the copy leaves them unused
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t              step_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               shed_q;
  logic               pop;
  logic               idle;

  // Step parameters, taken from the parameter queue in the fetch cycle
  logic   [ CapW-1:0] cap_s1_q;
  logic   [ CapW-1:0] cap_s2_q;
  logic               carry_en_q;

  // Counts and measurements
  logic   [ NinW-1:0] remaining_q;
  logic   [ NinW-1:0] n_in_q;
  logic   [ Ns1W-1:0] n_s1_q;
  logic   [ Ns2W-1:0] n_s2_q;
  logic   [HitsW-1:0] binned_q;
  logic   [HitsW-1:0] shed_hits_q;
  logic   [DropW-1:0] dropped_q;
  logic   [ CycW-1:0] cycles_q;  // equals D in the decision cycle
  logic   [TimeW-1:0] now_q;
  logic   [TimeW-1:0] start_q;

  // Event bus registers
  logic               ev_valid_q;
  phase_e             ev_phase_q;
  logic   [      7:0] ev_src_q;
  logic   [ ValW-1:0] ev_value_q;
  logic               ev_carry_q;
  logic               done_q;
  logic               fire_d1_q;
  logic               fire_d2_q;
  logic               fire_valid_q;
  phase_e             fire_phase_q;
  logic               fire_last_q;
  logic   [  PqW-1:0] fire_pq_q;

  // ==========================================================================
  // DESCRIPTOR INTAKE
  // ==========================================================================
  assign idle       = state_q == StIdle;
  assign desc.ready = idle;
  assign pop        = desc.valid && idle;

  // Input events kept this step
  logic [NinW-1:0] total_in;
  logic [NinW-1:0] kept_in;

  always_comb begin
    total_in = '0;
    for (int k = 0; k < NumLanes; k++) begin
      total_in = total_in + NinW'(step_q.lane_count[k]);
    end
  end

  assign kept_in = (shed_q && (total_in > cfg.pq[step_q.pq_idx].shed_inputs))
      ? cfg.pq[step_q.pq_idx].shed_inputs : total_in;

  // ==========================================================================
  // LANE MERGE
  // ==========================================================================
  logic        [NumLanes-1:0][  PoolAw-1:0] head_base;
  logic        [NumLanes-1:0][PoolCntW-1:0] head_count;
  logic        [NumLanes-1:0]               pool_rd_en;
  logic        [NumLanes-1:0][  PoolAw-1:0] pool_rd_addr;
  pool_entry_t [NumLanes-1:0]               pool_rd_data;
  logic                                     merge_take;
  logic                                     merge_done;
  logic                                     merge_valid;
  pool_entry_t                              merge_entry;

  for (genvar k = 0; k < NumLanes; k++) begin : g_pool
    assign head_base[k]    = desc.head.lane_base[k];
    assign head_count[k]   = desc.head.lane_count[k];
    assign pool[k].rd_en   = pool_rd_en[k];
    assign pool[k].rd_addr = pool_rd_addr[k];
    assign pool_rd_data[k] = pool[k].rd_data;
  end

  assign merge_take = (state_q == StL1Events) && (remaining_q != '0);
  assign merge_done = (state_q == StL1Events) && (remaining_q == '0);

  cb_lane_merge #(
      .NumLanes(NumLanes)
  ) u_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .idle      (idle),
      .start     (pop),
      .head_base (head_base),
      .head_count(head_count),
      .fetch_en  ((state_q == StL1Fetch) || (state_q == StL1Events)),
      .rd_en     (pool_rd_en),
      .rd_addr   (pool_rd_addr),
      .rd_data   (pool_rd_data),
      .take      (merge_take),
      .win_valid (merge_valid),
      .win_entry (merge_entry)
  );

  // ==========================================================================
  // SPIKE ROUTER
  // ==========================================================================
  logic                               route_active;
  logic                               route_first_q;
  logic                               route_emit;
  logic                               route_done;
  logic [    IdxW-1:0]                route_index;
  logic [   LeftW-1:0]                route_left;
  logic [NumCores-1:0][CoreLanes-1:0] route_spikes;
  logic [    CapW-1:0]                route_cap;

  assign route_active = (state_q == StL2Events) || (state_q == StRoEvents);
  assign route_cap    = (state_q == StRoEvents) ? cap_s2_q : cap_s1_q;

  // Layer 2 neurons live in the lower half of the cores, the upper half is not theirs
  always_comb begin
    route_spikes = bus.spk_bits;
    if (state_q == StRoEvents) begin
      for (int i = NumL2; i < NumL1; i++) begin
        route_spikes[i/CoreLanes][i%CoreLanes] = 1'b0;
      end
    end
  end

  cb_spike_router #(
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) u_router (
      .clk       (clk),
      .rst_n     (rst_n),
      .active    (route_active),
      .first     (route_first_q),
      .spikes    (route_spikes),
      .cap_en    (shed_q),
      .cap       (route_cap),
      .emit      (route_emit),
      .index     (route_index),
      .done      (route_done),
      .left_count(route_left)
  );

  // ==========================================================================
  // PHASE CONTROL
  // ==========================================================================
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      StIdle:     if (pop) state_next = StL1Fetch;
      StL1Fetch:  state_next = StL1Events;
      StL1Events: if (merge_done) state_next = StL1Drain;
      StL1Drain:  if (fire_valid_q) state_next = StL2Events;
      StL2Events: if (route_done) state_next = StL2Drain;
      StL2Drain:  if (fire_valid_q) state_next = StRoEvents;
      StRoEvents: if (route_done) state_next = StRoDrain;
      StRoDrain:  if (fire_valid_q) state_next = StDecide;
      StDecide:   state_next = StIdle;
      default:    state_next = StIdle;
    endcase
  end

  phase_e state_phase;

  always_comb begin
    unique case (state_q)
      StL1Fetch, StL1Events, StL1Drain: state_phase = PhaseL1;
      StL2Events, StL2Drain:            state_phase = PhaseL2;
      StRoEvents, StRoDrain:            state_phase = PhaseRo;
      default:                          state_phase = PhaseIdle;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= StIdle;
      route_first_q <= 1'b0;
    end else begin
      state_q       <= state_next;
      route_first_q <= ((state_q == StL1Drain) || (state_q == StL2Drain)) && fire_valid_q;
    end
  end

  // ==========================================================================
  // STEP REGISTERS
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q      <= '0;
      shed_q      <= 1'b0;
      cap_s1_q    <= '0;
      cap_s2_q    <= '0;
      carry_en_q  <= 1'b0;
      remaining_q <= '0;
      n_in_q      <= '0;
      n_s1_q      <= '0;
      n_s2_q      <= '0;
      binned_q    <= '0;
      shed_hits_q <= '0;
      dropped_q   <= '0;
      cycles_q    <= '0;
      now_q       <= '0;
      start_q     <= '0;
    end else begin
      now_q <= now_q + 1'b1;

      if (pop) begin
        step_q    <= desc.head;
        shed_q    <= desc.backlog >= 6'(ShedBacklog);
        n_in_q    <= '0;
        n_s1_q    <= '0;
        n_s2_q    <= '0;
        binned_q  <= '0;
        dropped_q <= '0;
        cycles_q  <= CycW'(2);
        start_q   <= now_q;
      end else if (state_q != StIdle) begin
        cycles_q <= cycles_q + 1'b1;
      end

      if (state_q == StL1Fetch) begin
        cap_s1_q    <= cfg.pq[step_q.pq_idx].shed_spikes1;
        cap_s2_q    <= CapW'(cfg.pq[step_q.pq_idx].shed_spikes2);
        carry_en_q  <= cfg.pq[step_q.pq_idx].recur_en && !step_q.last;
        remaining_q <= kept_in;
      end

      if (merge_take) begin
        remaining_q <= remaining_q - 1'b1;
        n_in_q      <= n_in_q + 1'b1;
        binned_q    <= binned_q + merge_entry.hits;
      end

      if (route_emit && (state_q == StL2Events)) n_s1_q <= n_s1_q + 1'b1;
      if (route_emit && (state_q == StRoEvents)) n_s2_q <= n_s2_q + 1'b1;

      if (fire_valid_q && (fire_phase_q == PhaseL1)) begin
        shed_hits_q <= step_q.total_hits - binned_q;
      end

      // Spikes left behind a cap are dropped, counted once the phase has finished
      if (fire_valid_q && ((fire_phase_q == PhaseL2) || (fire_phase_q == PhaseRo))) begin
        dropped_q <= dropped_q + DropW'(route_left);
      end
    end
  end

  // ==========================================================================
  // EVENT BUS
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_valid_q   <= 1'b0;
      ev_phase_q   <= PhaseIdle;
      ev_src_q     <= '0;
      ev_value_q   <= '0;
      ev_carry_q   <= 1'b0;
      done_q       <= 1'b0;
      fire_d1_q    <= 1'b0;
      fire_d2_q    <= 1'b0;
      fire_valid_q <= 1'b0;
      fire_phase_q <= PhaseIdle;
      fire_last_q  <= 1'b0;
      fire_pq_q    <= '0;
    end else begin
      ev_valid_q   <= merge_take || route_emit;
      ev_phase_q   <= (merge_take || route_emit) ? state_phase : PhaseIdle;
      ev_src_q     <= merge_take ? merge_entry.input_idx : (route_emit ? 8'(route_index) : '0);
      ev_value_q   <= merge_take ? merge_entry.value : '0;
      ev_carry_q   <= route_emit && (state_q == StRoEvents) && carry_en_q;

      // The compare trails the first empty slot of a phase by three cycles
      done_q       <= merge_done || route_done;
      fire_d1_q    <= done_q;
      fire_d2_q    <= fire_d1_q;
      fire_valid_q <= fire_d2_q;
      fire_phase_q <= fire_d2_q ? state_phase : PhaseIdle;
      fire_last_q  <= fire_d2_q && step_q.last;
      fire_pq_q    <= step_q.pq_idx;
    end
  end

  assign bus.ev_valid   = ev_valid_q;
  assign bus.ev_phase   = ev_phase_q;
  assign bus.ev_src     = ev_src_q;
  assign bus.ev_value   = ev_value_q;
  assign bus.ev_carry   = ev_carry_q;
  assign bus.fire_valid = fire_valid_q;
  assign bus.fire_phase = fire_phase_q;
  assign bus.fire_last  = fire_last_q;
  assign bus.fire_pq    = fire_pq_q;

  // ==========================================================================
  // STEP CONTEXT, STATUS AND POOL RETURN
  // ==========================================================================
  logic step_end;

  assign step_end            = state_q == StDecide;

  assign ro.win_seq          = step_q.win_seq;
  assign ro.step             = step_q.step;
  assign ro.last             = step_q.last;
  assign ro.eos              = step_q.eos;
  assign ro.pq_idx           = step_q.pq_idx;
  assign ro.t_end            = step_q.t_end;
  assign ro.shed_mode        = shed_q;
  assign ro.shed_hits        = shed_hits_q;
  assign ro.masked_hits      = step_q.masked_hits;

  assign stat.step_done      = step_end;
  assign stat.step_cycles    = cycles_q;
  assign stat.shed_step      = shed_q;
  assign stat.binned_hits    = binned_q;
  assign stat.shed_hits      = shed_hits_q;
  assign stat.spikes_dropped = dropped_q;
  assign stat.seq_busy       = state_q != StIdle;

  assign desc.free_valid     = step_end;
  always_comb begin
    desc.free_count = '0;
    for (int k = 0; k < NumLanes; k++) begin
      desc.free_count[k] = step_q.lane_count[k];
    end
  end

  // ==========================================================================
  // VERIFICATION HOOKS
  // ==========================================================================
  // Step summary under the names the top-level coverage collector reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic             mon_step_valid;
  logic [ GsnW-1:0] mon_step_gsn;
  logic [TimeW-1:0] mon_step_start;
  logic [ CycW-1:0] mon_step_cycles;
  logic             mon_step_shed;
  logic [ NinW-1:0] mon_n_in;
  logic [ Ns1W-1:0] mon_n_s1;
  logic [ Ns2W-1:0] mon_n_s2;

  assign mon_step_valid  = step_end;
  assign mon_step_gsn    = step_q.gsn;
  assign mon_step_start  = start_q;
  assign mon_step_cycles = cycles_q;
  assign mon_step_shed   = shed_q;
  assign mon_n_in        = n_in_q;
  assign mon_n_s1        = n_s1_q;
  assign mon_n_s2        = n_s2_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // ELABORATION CHECKS
  // ==========================================================================
  if (NumInputs > (1 << InW) || NumL1 > (1 << InW)) begin : g_index_check
    $error("event source index exceeds eight bits");
  end
  if (NumLanes > MaxLanes) begin : g_lane_check
    $error("descriptor carries at most four lanes");
  end

endmodule
