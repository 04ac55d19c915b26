// Prefetch of the lanes' pool lists and their merge into one descending-value stream.
module cb_lane_merge
  import cb_pkg::*;
#(
    parameter int NumLanes = NumPortsFull
) (
    input logic clk,
    input logic rst_n,

    // STEP START
    input logic                              start,       // descriptor popped this cycle
    input logic [NumLanes-1:0][  PoolAw-1:0] head_base,
    input logic [NumLanes-1:0][PoolCntW-1:0] head_count,
    input logic                              fetch_en,

    // POOL READ PORTS
    output logic        [NumLanes-1:0]             rd_en,
    output logic        [NumLanes-1:0][PoolAw-1:0] rd_addr,
    input  pool_entry_t [NumLanes-1:0]             rd_data,

    // MERGED STREAM
    input  logic        take,       // consume the winner this cycle
    output logic        win_valid,
    output pool_entry_t win_entry
);

  // Three entries per lane cover the two-cycle read loop (pool read, then the registered
  // macro output) so a lane that wins every cycle never runs dry.
  localparam int Depth = 3;
  localparam int OccW = 2;

  // ==========================================================================
  // PER-LANE PREFETCH
  // ==========================================================================
  logic        [NumLanes-1:0][  PoolAw-1:0] base_q;
  logic        [NumLanes-1:0][PoolCntW-1:0] count_q;
  logic        [NumLanes-1:0][PoolCntW-1:0] issued_q;
  logic        [NumLanes-1:0]               inflight_q;
  logic        [NumLanes-1:0][    OccW-1:0] occ_q;
  logic        [NumLanes-1:0]               lane_valid;
  logic        [NumLanes-1:0]               lane_pop;
  pool_entry_t [NumLanes-1:0][   Depth-1:0] entry_q;

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane
    logic                    room;
    logic        [ OccW-1:0] occ_next;
    pool_entry_t [Depth-1:0] entry_next;

    // Credit counts the read in flight, and never this cycle's pop, to keep the merge
    // compare out of the macro enable path.
    assign room = ({1'b0, occ_q[k]} + {2'b00, inflight_q[k]}) < 3'(Depth);

    always_comb begin
      if (start) begin
        rd_en[k]   = head_count[k] != '0;
        rd_addr[k] = head_base[k];
      end else begin
        rd_en[k]   = fetch_en && room && (issued_q[k] < count_q[k]);
        rd_addr[k] = base_q[k] + PoolAw'(issued_q[k]);
      end
    end

    // Pop first, then append the entry that lands this cycle
    always_comb begin
      entry_next = entry_q[k];
      occ_next   = occ_q[k];
      if (lane_pop[k]) begin
        for (int i = 0; i < Depth - 1; i++) begin
          entry_next[i] = entry_q[k][i+1];
        end
        occ_next = occ_next - 1'b1;
      end
      if (inflight_q[k]) begin
        entry_next[occ_next] = rd_data[k];
        occ_next             = occ_next + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        base_q[k]     <= '0;
        count_q[k]    <= '0;
        issued_q[k]   <= '0;
        inflight_q[k] <= 1'b0;
        occ_q[k]      <= '0;
      end else begin
        inflight_q[k] <= rd_en[k];
        if (start) begin
          base_q[k]   <= head_base[k];
          count_q[k]  <= head_count[k];
          issued_q[k] <= PoolCntW'(rd_en[k]);
          occ_q[k]    <= '0;
        end else begin
          issued_q[k] <= issued_q[k] + PoolCntW'(rd_en[k]);
          occ_q[k]    <= occ_next;
        end
      end
    end

    // Entry data needs no reset, occupancy qualifies it
    always_ff @(posedge clk) begin
      entry_q[k] <= entry_next;
    end

    assign lane_valid[k] = occ_q[k] != '0;
  end

  // ==========================================================================
  // WINNER
  // ==========================================================================
  // Every pair is compared in parallel. A lane wins when it beats each valid lower lane
  // strictly and each valid higher lane or ties with it, which sends ties to the lower lane.
  logic [NumLanes-1:0][NumLanes-1:0] at_least;  // value of lane k >= value of lane j
  logic [NumLanes-1:0]               win;

  always_comb begin
    at_least = '0;
    for (int k = 0; k < NumLanes; k++) begin
      for (int j = 0; j < NumLanes; j++) begin
        at_least[k][j] = entry_q[k][0].value >= entry_q[j][0].value;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NumLanes; k++) begin
      win[k] = lane_valid[k];
      for (int j = 0; j < NumLanes; j++) begin
        if (j < k) win[k] &= !lane_valid[j] || !at_least[j][k];
        if (j > k) win[k] &= !lane_valid[j] || at_least[k][j];
      end
    end
  end

  always_comb begin
    win_entry = '0;
    for (int k = 0; k < NumLanes; k++) begin
      win_entry |= win[k] ? entry_q[k][0] : '0;
    end
  end

  assign win_valid = |lane_valid;
  assign lane_pop  = take ? win : '0;

endmodule
