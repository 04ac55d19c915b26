// Four-entry queue of committed per-window parameter sets with commit and window tracking.
module cb_param_queue
  import cb_pkg::*;
#(
    parameter win_params_t ResetParams = '0,
    localparam int UsersW = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      commit_set,      // COMMIT write completes
    input  logic                      shadow_write,    // shadow write completes
    input  win_params_t               shadow,
    input  logic        [PeriodW-1:0] shadow_period,
    input  logic        [PeriodW-1:0] shadow_cost,     // 18 + shed caps, registered
    input  logic                      ws_accept,
    input  logic                      rec_done,
    input  logic        [    PqW-1:0] rec_pq_idx,
    output logic                      commit_pending,
    output logic                      commit_clash,    // shadows against an allocated entry
    output logic                      start_blocked,   // no entry for a window start
    output logic        [    PqW-1:0] pq_idx,
    output win_params_t [PqDepth-1:0] entries,
    output logic        [PqDepth-1:0][PeriodW-1:0] entry_period,
    output logic        [PqDepth-1:0] entry_valid,
    output logic        [PqDepth-1:0] entry_idle,      // no window in flight uses it
    output logic        [    PqW-1:0] newest,
    output logic        [      PqW:0] used,
    output logic                      none_in_flight
);

  // ==========================================================================
  // STATE
  // ==========================================================================
  logic        [PqDepth-1:0][UsersW-1:0] users_q;
  logic        [PqDepth-1:0]             valid_q;
  logic        [    PqW-1:0]             newest_q;
  logic                                  pending_q;
  logic                                  blocked_q;
  logic        [ UsersW-1:0]             in_flight_q;
  win_params_t [PqDepth-1:0]             entries_q;
  logic        [PqDepth-1:0][PeriodW-1:0] period_q;
  logic        [PqDepth-1:0][PeriodW-1:0] cost_q;

  // ==========================================================================
  // ALLOCATION
  // ==========================================================================
  // Entries are taken in turn. Records retire in window order, so the entry after the newest
  // is always the oldest one and is free whenever the queue is not full.
  logic        [    PqW-1:0]             next_idx;
  logic                                  alloc;
  logic        [    PqW-1:0]             newest_next;

  assign next_idx = newest_q + 1'b1;
  assign alloc = ws_accept & pending_q;
  assign newest_next = alloc ? next_idx : newest_q;

  assign commit_pending = pending_q;
  assign pq_idx = pending_q ? next_idx : newest_q;

  // ==========================================================================
  // USERS AND FREEING
  // ==========================================================================
  logic [PqDepth-1:0][UsersW-1:0] users_next;
  logic [PqDepth-1:0]             valid_next;
  logic                           pending_next;
  logic                           blocked_next;

  always_comb begin
    for (int i = 0; i < PqDepth; i++) begin
      users_next[i] = users_q[i];
      if (ws_accept && pq_idx == PqW'(i)) users_next[i] = users_next[i] + 1'b1;
      if (rec_done && rec_pq_idx == PqW'(i)) users_next[i] = users_next[i] - 1'b1;

      valid_next[i] = valid_q[i];
      if (users_next[i] == '0 && newest_next != PqW'(i)) valid_next[i] = 1'b0;
      if (alloc && next_idx == PqW'(i)) valid_next[i] = 1'b1;
    end
  end

  // A COMMIT in the same cycle as an allocation belongs to the next window
  always_comb begin
    pending_next = pending_q;
    if (commit_set) pending_next = 1'b1;
    else if (alloc || shadow_write) pending_next = 1'b0;
  end

  // The binner takes the refusal early in the cycle, so it is computed one cycle ahead from the
  // next state and leaves a flip-flop. After reset a shadow write can leave nothing pending with
  // the queue still empty.
  assign blocked_next = pending_next ? valid_next[PqW'(newest_next + 1'b1)] : ~|valid_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      users_q     <= '0;
      valid_q     <= '0;
      newest_q    <= PqW'(PqDepth - 1);
      pending_q   <= 1'b1;
      blocked_q   <= 1'b0;
      in_flight_q <= '0;
    end else begin
      users_q   <= users_next;
      valid_q   <= valid_next;
      newest_q  <= newest_next;
      pending_q <= pending_next;
      blocked_q <= blocked_next;

      in_flight_q <= in_flight_q + UsersW'(ws_accept) - UsersW'(rec_done);
    end
  end

  // ==========================================================================
  // ENTRY STORAGE
  // ==========================================================================
  // Reset to the shadow defaults so that units reading an unallocated entry see known values.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries_q <= {PqDepth{ResetParams}};
      period_q  <= '0;
      cost_q    <= '0;
    end else if (alloc) begin
      entries_q[next_idx] <= shadow;
      period_q[next_idx]  <= shadow_period;
      cost_q[next_idx]    <= shadow_cost;
    end
  end

  // ==========================================================================
  // COMMIT CHECK
  // ==========================================================================
  // Every input is a flip-flop, so the compares settle ahead of the APB address decode.
  always_comb begin
    commit_clash = 1'b0;
    for (int i = 0; i < PqDepth; i++) begin
      if (valid_q[i] && (shadow_cost >= period_q[i] || cost_q[i] >= shadow_period))
        commit_clash = 1'b1;
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  always_comb begin
    used = '0;
    for (int i = 0; i < PqDepth; i++) begin
      used = used + (PqW + 1)'(valid_q[i]);
      entry_idle[i] = users_q[i] == '0;
    end
  end

  assign entries = entries_q;
  assign entry_period = period_q;
  assign entry_valid = valid_q;
  assign newest = newest_q;
  assign start_blocked = blocked_q;
  assign none_in_flight = in_flight_q == '0;

endmodule
