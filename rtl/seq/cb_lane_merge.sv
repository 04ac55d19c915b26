// Prefetch of the lanes' pool lists and their merge into one descending-value stream.
module cb_lane_merge
  import cb_pkg::*;
#(
    parameter int NumLanes = NumPortsFull
) (
    input logic clk,
    input logic rst_n,

    // STEP START
    input logic                              idle,        // waiting for a descriptor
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

  // Three entries per lane cover the read loop (macro read, then the lane's output flop), so
  // a lane that wins every cycle never runs dry.
  localparam int Depth = 3;
  localparam int OccW = 2;

  // ==========================================================================
  // PER-LANE PREFETCH
  // ==========================================================================
  logic        [NumLanes-1:0][  PoolAw-1:0] addr_q;  // next pool address to read
  logic        [NumLanes-1:0][PoolCntW-1:0] count_q;
  logic        [NumLanes-1:0][PoolCntW-1:0] issued_q;
  logic        [NumLanes-1:0]               inflight_q;  // read in the macro
  logic        [NumLanes-1:0]               landing_q;  // read data on the port
  logic        [NumLanes-1:0][    OccW-1:0] occ_q;  // held entries plus the landing one
  logic        [NumLanes-1:0]               lane_valid;
  logic        [NumLanes-1:0]               lane_pop;
  pool_entry_t [NumLanes-1:0][   Depth-1:0] entry_q;
  pool_entry_t [NumLanes-1:0]               head;

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane
    logic                    room;
    logic        [ OccW-1:0] held;
    logic        [ OccW-1:0] slot;
    logic        [ OccW-1:0] occ_next;
    pool_entry_t [Depth-1:0] entry_next;

    // Credit counts the read in flight, and never this cycle's pop, to keep the merge
    // compare out of the macro enable path.
    assign room = ({1'b0, occ_q[k]} + {2'b00, inflight_q[k]}) < 3'(Depth);
    assign held = occ_q[k] - OccW'(landing_q[k]);

    // The address takes the head base in every idle cycle, so the descriptor valid only
    // gates the enable and stays out of the address path.
    always_comb begin
      if (start) rd_en[k] = head_count[k] != '0;
      else rd_en[k] = fetch_en && room && (issued_q[k] < count_q[k]);
    end

    assign rd_addr[k] = idle ? head_base[k] : addr_q[k];

    // An entry is taken straight from the port in the cycle it lands when nothing is held,
    // so the lane's output flop adds no cycle to the step.
    assign head[k] = (held == '0) ? rd_data[k] : entry_q[k][0];

    // Pop first, then append the landing entry unless it was popped itself
    always_comb begin
      entry_next = entry_q[k];
      slot       = held;
      if (lane_pop[k] && (held != '0)) begin
        for (int i = 0; i < Depth - 1; i++) begin
          entry_next[i] = entry_q[k][i+1];
        end
        slot = held - 1'b1;
      end
      if (landing_q[k] && !(lane_pop[k] && (held == '0))) begin
        entry_next[slot] = rd_data[k];
      end
    end

    assign occ_next = occ_q[k] - OccW'(lane_pop[k]) + OccW'(inflight_q[k]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        addr_q[k]     <= '0;
        count_q[k]    <= '0;
        issued_q[k]   <= '0;
        inflight_q[k] <= 1'b0;
        landing_q[k]  <= 1'b0;
        occ_q[k]      <= '0;
      end else begin
        inflight_q[k] <= rd_en[k];
        landing_q[k]  <= inflight_q[k];
        if (start) begin
          addr_q[k]   <= head_base[k] + PoolAw'(rd_en[k]);
          count_q[k]  <= head_count[k];
          issued_q[k] <= PoolCntW'(rd_en[k]);
          occ_q[k]    <= '0;
        end else begin
          addr_q[k]   <= addr_q[k] + PoolAw'(rd_en[k]);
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
        at_least[k][j] = head[k].value >= head[j].value;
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
      win_entry |= win[k] ? head[k] : '0;
    end
  end

  assign win_valid = |lane_valid;
  assign lane_pop  = take ? win : '0;

endmodule
