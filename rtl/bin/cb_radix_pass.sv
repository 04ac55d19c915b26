// One stable counting pass of the event sort on a four-bit digit of the inverted value.
module cb_radix_pass
  import cb_pkg::*;
  import cb_bin_pkg::*;
#(
    parameter bit HighDigit = 1'b0,
    parameter int SrcAw = 6,
    parameter int DstAw = 6
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  logic        [PoolCntW-1:0] count,
    input  histogram_t                 hist,
    input  logic        [   DstAw-1:0] base,
    output logic                       idle,
    output logic                       done,
    output logic                       src_en,
    output logic        [   SrcAw-1:0] src_addr,
    input  pool_entry_t                src_data,  // registered read of the previous src_addr
    output logic                       dst_en,
    output logic        [   DstAw-1:0] dst_addr,
    output pool_entry_t                dst_data
);

  localparam int NumGroups = NumDigits / 4;

  typedef enum logic [1:0] {
    PassIdle,
    PassPrefix,
    PassRun,
    PassFinish
  } pass_state_e;

  pass_state_e state_q;
  logic [PoolCntW-1:0] count_q;
  logic [PoolCntW-1:0] index_q;
  logic [SrcAw-1:0] fetch_q;
  logic [DstAw-1:0] base_q;
  logic [NumGroups-1:0][3:0][PoolCntW-1:0] local_q;  // prefix inside a group of four digits
  logic [NumGroups-1:0][PoolCntW-1:0] group_sum_q;
  histogram_t offset_q;
  pool_entry_t entry_q;
  logic dst_en_q;
  logic [DstAw-1:0] dst_addr_q;
  pool_entry_t dst_data_q;

  // ==========================================================================
  // PREFIX SUMS
  // ==========================================================================
  // The exclusive prefix over sixteen digit counts is split over two cycles to keep each
  // cycle within three chained seven-bit adds.
  logic [NumGroups-1:0][3:0][PoolCntW-1:0] local_sum;
  logic [NumGroups-1:0][PoolCntW-1:0] group_sum;
  logic [NumGroups-1:0][PoolCntW-1:0] group_base;
  histogram_t offset_start;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      logic [PoolCntW-1:0] running;
      running = '0;
      for (int i = 0; i < 4; i++) begin
        local_sum[g][i] = running;
        running = running + hist[4*g+i];
      end
      group_sum[g] = running;
    end
  end

  always_comb begin
    logic [PoolCntW-1:0] running;
    running = '0;
    for (int g = 0; g < NumGroups; g++) begin
      group_base[g] = running;
      running = running + group_sum_q[g];
    end
  end

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      for (int i = 0; i < 4; i++) offset_start[4*g+i] = group_base[g] + local_q[g][i];
    end
  end

  // ==========================================================================
  // SOURCE FETCH
  // ==========================================================================
  // Reads run two entries ahead of the scatter. Entry 0 is addressed with the start and is
  // registered at the end of the prefix cycle, so the source read and the offset update sit
  // in different cycles and the pass keeps its length.
  assign src_en   = start | ~idle;
  assign src_addr = idle ? '0 : fetch_q;

  // ==========================================================================
  // PASS
  // ==========================================================================
  logic [DigitW-1:0] digit;

  assign digit = sort_digit(entry_q.value, HighDigit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= PassIdle;
      count_q  <= '0;
      index_q  <= '0;
      fetch_q  <= '0;
      base_q   <= '0;
      dst_en_q <= 1'b0;
    end else begin
      dst_en_q <= 1'b0;
      fetch_q  <= fetch_q + 1'b1;
      unique case (state_q)
        PassIdle: begin
          fetch_q <= SrcAw'(1);
          if (start) begin
            state_q <= PassPrefix;
            count_q <= count;
            base_q  <= base;
          end
        end
        PassPrefix: begin
          index_q <= '0;
          state_q <= (count_q == '0) ? PassFinish : PassRun;
        end
        PassRun: begin
          dst_en_q <= 1'b1;
          index_q  <= index_q + 1'b1;
          if (index_q == count_q - 1'b1) state_q <= PassFinish;
        end
        PassFinish: state_q <= PassIdle;
        default: state_q <= PassIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == PassIdle && start) begin
      local_q     <= local_sum;
      group_sum_q <= group_sum;
    end
    entry_q <= src_data;
    if (state_q == PassPrefix) offset_q <= offset_start;
    if (state_q == PassRun) begin
      offset_q[digit] <= offset_q[digit] + 1'b1;
      dst_addr_q      <= base_q + DstAw'(offset_q[digit]);
      dst_data_q      <= entry_q;
    end
  end

  assign idle     = (state_q == PassIdle);
  assign done     = (state_q == PassFinish);
  assign dst_en   = dst_en_q;
  assign dst_addr = dst_addr_q;
  assign dst_data = dst_data_q;

endmodule
