// Formal harness for the window reset of membranes and recurrent carry in layer 2 core 0.
module cb_core_slice_fv
  import cb_pkg::*;
#(
    parameter int Core = 0,
    parameter int NumPorts = 2,
    parameter int ChPerPort = 8,
    parameter int NumCores = 2,
    parameter int CoreLanes = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,

    // EVENT BUS
    input logic              ev_valid,
    input phase_e            ev_phase,
    input logic   [     7:0] ev_src,
    input logic   [ValW-1:0] ev_value,
    input logic              ev_carry,
    input logic              fire_valid,
    input logic              next_last,  // last flag of the step after a readout compare
    input logic   [ PqW-1:0] fire_pq,

    // READOUT CORE SPIKES AND PARAMETERS
    input logic        [CoreLanes-1:0] ro_spikes,
    input win_params_t [  PqDepth-1:0] pq
);

  localparam int NumTargets = NumPorts + NumCores;
  localparam int EventGap = EventToCompare;  // cycles from a phase's last event to its compare
  localparam int CompareGap = 5;

  // ==========================================================================
  // DEVICE UNDER TEST
  // ==========================================================================
  cb_cfg_if #(.NumCh(NumPorts * ChPerPort)) cfg ();
  cb_tbl_if #(.NumTargets(NumTargets)) tbl ();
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

  phase_e               phase_q;  // phase whose compare comes next
  logic                 last_q;  // current step is the last of its window
  logic [CoreLanes-1:0] ro_spk_q;

  assign cfg.init_busy = init_busy;
  assign cfg.paused = 1'b0;
  assign cfg.glob = '0;
  assign cfg.pq = pq;
  assign cfg.stuck_clear = '0;

  assign tbl.req = 1'b0;
  assign tbl.we = 1'b0;
  assign tbl.sel = TblWeight;
  assign tbl.index = '0;
  assign tbl.wdata = '0;

  assign bus.ev_valid = ev_valid;
  assign bus.ev_phase = ev_phase;
  assign bus.ev_src = ev_src;
  assign bus.ev_value = ev_value;
  assign bus.ev_carry = ev_carry;
  assign bus.fire_valid = fire_valid;
  assign bus.fire_phase = phase_q;
  assign bus.fire_last = last_q;
  assign bus.fire_pq = fire_pq;
  assign bus.spk_bits[1] = ro_spk_q;

  cb_core_slice #(
      .Core      (Core),
      .NumPorts  (NumPorts),
      .ChPerPort (ChPerPort),
      .NumCores  (NumCores),
      .CoreLanes (CoreLanes),
      .NumTargets(NumTargets)
  ) u_core (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .tbl  (tbl),
      .bus  (bus),
      .ro   (ro),
      .stat (stat)
  );

  // ==========================================================================
  // SEQUENCER MODEL
  // ==========================================================================
  // Compares run layer 1, layer 2, readout in every step. Events belong to the phase of the
  // next compare and end at least four cycles ahead of it. Carry events come only in the
  // readout phase of a step that is not the last of its window. The parameter set on the bus
  // changes only between the readout compare of a step and the first event or compare of the
  // next, and never in a cycle with an event or compare.
  logic           started = 1'b0;
  logic           past_rst_n;
  logic           past_init_busy;
  logic [PqW-1:0] past_fire_pq;
  logic [    2:0] event_age;  // cycles since the last event, saturating
  logic [    2:0] fire_age;  // cycles since the last compare, saturating
  logic           step_open;  // no event or compare since the last readout compare

  always_ff @(posedge clk) begin
    started        <= 1'b1;
    past_rst_n     <= rst_n;
    past_init_busy <= init_busy;
    past_fire_pq   <= fire_pq;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_open <= 1'b1;
    end else if (fire_valid && phase_q == PhaseRo) begin
      step_open <= 1'b1;
    end else if (ev_valid || fire_valid) begin
      step_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q   <= PhaseL1;
      last_q    <= next_last;
      event_age <= '1;
      fire_age  <= '1;
      ro_spk_q  <= '0;
    end else begin
      if (fire_valid) begin
        unique case (phase_q)
          PhaseL1: phase_q <= PhaseL2;
          PhaseL2: phase_q <= PhaseRo;
          default: begin
            phase_q <= PhaseL1;
            last_q  <= next_last;
          end
        endcase
        ro_spk_q <= ro_spikes;
      end
      if (ev_valid) event_age <= 3'd1;
      else if (event_age != '1) event_age <= event_age + 1'b1;
      if (fire_valid) fire_age <= 3'd1;
      else if (fire_age != '1) fire_age <= fire_age + 1'b1;
    end
  end

  always_comb begin
    assume (rst_n == started);
    if (started && !past_rst_n) assume (init_busy);
    if (started && past_rst_n && !past_init_busy) assume (!init_busy);
    if (!rst_n || init_busy) assume (!ev_valid && !fire_valid);
    if (ev_valid) begin
      assume (ev_phase == phase_q);
      assume (!ev_carry || (phase_q == PhaseRo && !last_q));
    end
    if (fire_valid) begin
      assume (!ev_valid && event_age >= 3'(EventGap) && fire_age >= 3'(CompareGap));
    end
    if (started && past_rst_n && !(step_open && !ev_valid && !fire_valid)) begin
      assume (fire_pq == past_fire_pq);
    end
  end

  // ==========================================================================
  // WINDOW REFERENCE
  // ==========================================================================
  logic   fire_hosted;
  layer_e fire_layer;
  logic   wb_valid;
  layer_e wb_layer;
  logic   carry_zero;
  logic   last_l1;  // latest compare of the layer was in a last step
  logic   last_l2;
  logic   window_first;  // no layer 2 compare since the window's last readout compare
  logic   carry_quiet;  // after the last layer 2 compare of a window, before the next one

  // Neuron core state, read by name
  assign fire_layer  = u_core.u_neuron.fire_layer;
  assign fire_hosted = u_core.u_neuron.fire_now;
  assign wb_valid    = u_core.u_neuron.wb_valid & ~init_busy;
  assign wb_layer    = u_core.u_neuron.wb_layer;
  assign carry_zero  = u_core.u_neuron.carry_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_l1      <= 1'b0;
      last_l2      <= 1'b0;
      window_first <= 1'b1;
      carry_quiet  <= 1'b1;
    end else if (fire_valid) begin
      unique case (phase_q)
        PhaseL1: last_l1 <= last_q;
        PhaseL2: begin
          last_l2      <= last_q;
          window_first <= 1'b0;
          carry_quiet  <= last_q;
        end
        default: if (last_q) window_first <= 1'b1;
      endcase
    end
  end

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      if (wb_valid && wb_layer == LayerL1 && last_l1) begin
        a_last_writeback_zero_l1 : assert (u_core.u_neuron.wb_row == '0);
      end
      if (wb_valid && wb_layer == LayerL2 && last_l2) begin
        a_last_writeback_zero_l2 : assert (u_core.u_neuron.wb_row == '0);
      end
      if (fire_valid && phase_q == PhaseL2 && window_first) begin
        a_carry_zero_first : assert (carry_zero);
      end
      if (carry_quiet) a_carry_zero_between : assert (carry_zero);
      a_fire_hosted : assert (fire_hosted == (fire_valid && phase_q != PhaseRo) &&
                              (!fire_hosted || fire_layer == layer_e'(phase_q - 1'b1)));
    end
  end

endmodule
