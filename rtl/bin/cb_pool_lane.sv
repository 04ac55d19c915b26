// Pooling lane: per-port partial tables, step flush, two-pass radix sort and the event pool.
module cb_pool_lane
  import cb_pkg::*;
  import cb_bin_pkg::*;
#(
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int Lane = 0
) (
    input logic clk,
    input logic rst_n,

    // SAMPLES, one stream per source port
    input  logic    [NumPorts-1:0]    in_valid,
    output logic    [NumPorts-1:0]    in_ready,
    input  sample_t [NumPorts-1:0]    in_data,

    // POOL
           cb_pool_rd_if.pool                pool,
    input  logic                             free_valid,
    input  logic              [PoolCntW-1:0] free_count,
    output logic                             pool_stall,

    // FINISHED STEPS
    output logic       done_valid,
    input  logic       done_ready,
    output lane_done_t done_data
);

  localparam int LocalW = $clog2(ChPerPort);
  localparam int DoneAw = $clog2(DoneDepth);
  localparam int UsedW = PoolAw + 1;
  localparam int SumW = ValW + $clog2(NumPorts) + 1;

  typedef struct packed {
    logic [ValW-1:0]      value;
    logic [PartHitsW-1:0] hits;
  } partial_t;

  // Handoff between the flush and the two passes
  typedef struct packed {
    logic [GsnW-1:0]     gsn;
    logic [PoolCntW-1:0] count;
    histogram_t          hist_low;
    histogram_t          hist_high;
    logic [HitsW-1:0]    hits;
    logic [HitsW-1:0]    masked;
  } slot_t;

  function automatic logic [LocalW-1:0] lowest_set(input logic [ChPerPort-1:0] bits);
    lowest_set = '0;
    for (int i = ChPerPort - 1; i >= 0; i--) begin
      if (bits[i]) lowest_set = LocalW'(i);
    end
  endfunction

  // ==========================================================================
  // PARTIAL TABLES
  // ==========================================================================
  // A sample reads its entry in the cycle it is taken, registers the data in the next cycle
  // and writes the sum in the cycle after. The tables have no read-during-write bypass, so a
  // sample takes the sum of either of the two samples ahead of it from the forwarding register
  // when they went to the same entry.
  logic     [NumPorts-1:0][       1:0][ChPerPort-1:0] touched_q;
  logic     [NumPorts-1:0][       1:0]                sealed_q;
  logic     [NumPorts-1:0][       1:0][    HitsW-1:0] seal_hits_q;
  partial_t [NumPorts-1:0][       1:0]                table_rd;

  logic     [NumPorts-1:0]                            accept_data;
  logic     [NumPorts-1:0]                            accept_seal;
  logic     [NumPorts-1:0]                            in_buf;
  logic     [NumPorts-1:0][LocalW-1:0]                in_index;

  logic     [NumPorts-1:0]                            rd_valid_q;
  logic     [NumPorts-1:0]                            rd_buf_q;
  logic     [NumPorts-1:0][LocalW-1:0]                rd_index_q;
  partial_t [NumPorts-1:0]                            rd_sample_q;
  logic     [NumPorts-1:0]                            rd_touched_q;
  logic     [NumPorts-1:0]                            rd_forward_q;  // same entry two ahead

  logic     [NumPorts-1:0]                            wr_valid_q;
  logic     [NumPorts-1:0]                            wr_buf_q;
  logic     [NumPorts-1:0][LocalW-1:0]                wr_index_q;
  partial_t [NumPorts-1:0]                            wr_sample_q;
  partial_t [NumPorts-1:0]                            wr_old_q;
  logic     [NumPorts-1:0]                            wr_touched_q;
  logic     [NumPorts-1:0]                            wr_forward_q;  // same entry one ahead
  partial_t [NumPorts-1:0]                            wr_last_q;
  partial_t [NumPorts-1:0]                            merged;
  logic     [NumPorts-1:0]                            in_matches_wr;
  logic     [NumPorts-1:0]                            rd_matches_wr;

  logic                                               flush_run_q;
  logic                                               flush_done;
  logic                                               flush_buf_q;
  logic     [  LocalW-1:0]                            flush_addr;
  logic     [  LocalW-1:0]                            flush_index_q;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic     [ValW:0] value_sum;
    partial_t          previous;

    assign in_buf[p] = in_data[p].gsn[0];
    assign in_index[p] = in_data[p].input_idx[LocalW-1:0];
    assign in_ready[p] = ~sealed_q[p][in_buf[p]];
    assign accept_data[p] = in_valid[p] & in_ready[p] & (in_data[p].kind == SmpData);
    assign accept_seal[p] = in_valid[p] & in_ready[p] & (in_data[p].kind == SmpSeal);

    assign in_matches_wr[p] = wr_valid_q[p] & (wr_buf_q[p] == in_buf[p])
        & (wr_index_q[p] == in_index[p]);
    assign rd_matches_wr[p] = wr_valid_q[p] & (wr_buf_q[p] == rd_buf_q[p])
        & (wr_index_q[p] == rd_index_q[p]);

    // Pile-up of several channels of one port into the same input
    assign previous = wr_forward_q[p] ? wr_last_q[p] : wr_old_q[p];
    assign value_sum = {1'b0, previous.value} + {1'b0, wr_sample_q[p].value};
    always_comb begin
      if (wr_touched_q[p]) begin
        merged[p].value = value_sum[ValW] ? {ValW{1'b1}} : value_sum[ValW-1:0];
        merged[p].hits  = previous.hits + wr_sample_q[p].hits;
      end else begin
        merged[p] = wr_sample_q[p];
      end
    end

    for (genvar b = 0; b < 2; b++) begin : g_buf
      // A sealed buffer belongs to the flush, so the port never writes it.
      cb_ram_2p #(
          .Depth(ChPerPort),
          .Width($bits(partial_t))
      ) u_table (
          .clk    (clk),
          .wr_en  (wr_valid_q[p] && wr_buf_q[p] == 1'(b)),
          .wr_addr(wr_index_q[p]),
          .wr_data(merged[p]),
          .rd_en  (sealed_q[p][b] ? flush_run_q : accept_data[p] && in_buf[p] == 1'(b)),
          .rd_addr(sealed_q[p][b] ? flush_addr : in_index[p]),
          .rd_data(table_rd[p][b])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touched_q   <= '0;
      sealed_q    <= '0;
      seal_hits_q <= '0;
      rd_valid_q  <= '0;
      wr_valid_q  <= '0;
    end else begin
      rd_valid_q <= accept_data;
      wr_valid_q <= rd_valid_q;
      for (int p = 0; p < NumPorts; p++) begin
        if (accept_data[p]) touched_q[p][in_buf[p]][in_index[p]] <= 1'b1;
        if (accept_seal[p]) begin
          sealed_q[p][in_buf[p]]    <= 1'b1;
          seal_hits_q[p][in_buf[p]] <= in_data[p].hits;
        end
      end
      if (flush_done) begin
        for (int p = 0; p < NumPorts; p++) begin
          touched_q[p][flush_buf_q] <= '0;
          sealed_q[p][flush_buf_q]  <= 1'b0;
        end
      end
    end
  end

  // Read and write stages of the port side
  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (accept_data[p]) begin
        rd_buf_q[p]          <= in_buf[p];
        rd_index_q[p]        <= in_index[p];
        rd_sample_q[p].value <= in_data[p].value;
        rd_sample_q[p].hits  <= PartHitsW'(in_data[p].hits);
        rd_touched_q[p]      <= touched_q[p][in_buf[p]][in_index[p]];
        rd_forward_q[p]      <= in_matches_wr[p];
      end
      if (rd_valid_q[p]) begin
        wr_buf_q[p]     <= rd_buf_q[p];
        wr_index_q[p]   <= rd_index_q[p];
        wr_sample_q[p]  <= rd_sample_q[p];
        wr_touched_q[p] <= rd_touched_q[p];
        wr_old_q[p]     <= rd_forward_q[p] ? wr_last_q[p] : table_rd[p][rd_buf_q[p]];
        wr_forward_q[p] <= rd_matches_wr[p];
      end
      if (wr_valid_q[p]) wr_last_q[p] <= merged[p];
    end
  end

  // ==========================================================================
  // FLUSH
  // ==========================================================================
  // Touched inputs are visited in ascending order, so the event list starts in input order
  // and both stable passes keep equal values in that order.
  logic        [          1:0]            list_full_q;
  logic                                   list_wr_q;
  logic                                   list_rd_q;
  slot_t       [          1:0]            list_slot_q;

  logic                                   flush_start;
  logic        [     GsnW-1:0]            flush_gsn_q;
  logic        [ChPerPort-1:0]            remaining_q;
  logic                                   stage1_valid_q;
  logic                                   stage2_valid_q;
  logic        [   LocalW-1:0]            stage2_index_q;
  logic        [ NumPorts-1:0][ ValW-1:0] stage2_value_q;
  logic        [ NumPorts-1:0][HitsW-1:0] stage2_hits_q;
  logic                                   stage3_valid_q;
  pool_entry_t                            stage3_entry_q;
  logic        [ PoolCntW-1:0]            flush_count_q;
  histogram_t                             hist_low_q;
  histogram_t                             hist_high_q;
  logic        [    HitsW-1:0]            flush_hits_q;
  logic        [    HitsW-1:0]            flush_masked_q;

  logic        [ChPerPort-1:0]            touched_union;
  logic        [    HitsW-1:0]            masked_sum;
  logic        [     SumW-1:0]            event_sum;
  logic        [    HitsW-1:0]            event_hits;
  pool_entry_t                            event_entry;
  logic        [   DigitW-1:0]            digit_low;
  logic        [   DigitW-1:0]            digit_high;
  logic                                   all_sealed;

  always_comb begin
    touched_union = '0;
    masked_sum = '0;
    all_sealed = 1'b1;
    event_sum = '0;
    event_hits = '0;
    for (int p = 0; p < NumPorts; p++) begin
      touched_union = touched_union | touched_q[p][flush_buf_q];
      masked_sum = masked_sum + seal_hits_q[p][flush_buf_q];
      all_sealed = all_sealed & sealed_q[p][flush_buf_q];
      event_sum = event_sum + SumW'(stage2_value_q[p]);
      event_hits = event_hits + stage2_hits_q[p];
    end
  end

  assign event_entry.input_idx = InW'(Lane * ChPerPort) + InW'(stage2_index_q);
  assign event_entry.value = (event_sum > SumW'({ValW{1'b1}})) ? {ValW{1'b1}} : event_sum[ValW-1:0];
  assign event_entry.hits = event_hits;

  assign flush_addr = lowest_set(remaining_q);
  assign flush_start = ~flush_run_q & all_sealed & ~list_full_q[list_wr_q];
  assign flush_done = flush_run_q & (remaining_q == '0) & ~stage1_valid_q & ~stage2_valid_q
      & ~stage3_valid_q;

  assign digit_low  = sort_digit(stage3_entry_q.value, 1'b0);
  assign digit_high = sort_digit(stage3_entry_q.value, 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_run_q    <= 1'b0;
      flush_buf_q    <= 1'b0;
      flush_gsn_q    <= '0;
      remaining_q    <= '0;
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage3_valid_q <= 1'b0;
      flush_count_q  <= '0;
      hist_low_q     <= '0;
      hist_high_q    <= '0;
      flush_hits_q   <= '0;
      flush_masked_q <= '0;
    end else begin
      if (flush_start) begin
        flush_run_q    <= 1'b1;
        remaining_q    <= touched_union;
        flush_count_q  <= '0;
        hist_low_q     <= '0;
        hist_high_q    <= '0;
        flush_hits_q   <= '0;
        flush_masked_q <= masked_sum;
      end

      if (flush_run_q) begin
        stage1_valid_q <= (remaining_q != '0);
        remaining_q    <= remaining_q & (remaining_q - 1'b1);
        stage2_valid_q <= stage1_valid_q;
        stage3_valid_q <= stage2_valid_q;
        if (stage3_valid_q) begin
          flush_count_q           <= flush_count_q + 1'b1;
          hist_low_q[digit_low]   <= hist_low_q[digit_low] + 1'b1;
          hist_high_q[digit_high] <= hist_high_q[digit_high] + 1'b1;
          flush_hits_q            <= flush_hits_q + stage3_entry_q.hits;
        end
      end

      if (flush_done) begin
        flush_run_q <= 1'b0;
        flush_buf_q <= ~flush_buf_q;
        flush_gsn_q <= flush_gsn_q + 1'b1;
      end
    end
  end

  // Datapath registers of the flush pipeline
  always_ff @(posedge clk) begin
    flush_index_q  <= flush_addr;
    stage2_index_q <= flush_index_q;
    for (int p = 0; p < NumPorts; p++) begin
      if (touched_q[p][flush_buf_q][flush_index_q]) begin
        stage2_value_q[p] <= table_rd[p][flush_buf_q].value;
        stage2_hits_q[p]  <= HitsW'(table_rd[p][flush_buf_q].hits);
      end else begin
        stage2_value_q[p] <= '0;
        stage2_hits_q[p]  <= '0;
      end
    end

    // The summed event is registered ahead of the histograms and the list write, so the
    // four-port sum and the saturation do not share a cycle with the histogram update.
    stage3_entry_q <= event_entry;
  end

  // ==========================================================================
  // SORT BUFFERS
  // ==========================================================================
  logic        [       1:0] sorted_full_q;
  logic                     sorted_wr_q;
  logic                     sorted_rd_q;
  slot_t       [       1:0] sorted_slot_q;

  logic                     low_start;
  logic                     low_idle;
  logic                     low_done;
  logic                     low_list_q;
  logic                     low_sorted_q;
  logic                     low_src_en;
  logic        [LocalW-1:0] low_src_addr;
  pool_entry_t              low_dst_data;
  logic                     low_dst_en;
  logic        [LocalW-1:0] low_dst_addr;
  pool_entry_t [       1:0] list_rd_data;

  logic                     high_start;
  logic                     high_idle;
  logic                     high_done;
  logic                     high_sorted_q;
  logic                     high_src_en;
  logic        [LocalW-1:0] high_src_addr;
  pool_entry_t [       1:0] sorted_rd_data;
  logic                     high_dst_en;
  logic        [PoolAw-1:0] high_dst_addr;
  pool_entry_t              high_dst_data;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    cb_ram_2p #(
        .Depth(ChPerPort),
        .Width($bits(pool_entry_t))
    ) u_list (
        .clk    (clk),
        .wr_en  (stage3_valid_q && flush_run_q && list_wr_q == 1'(s)),
        .wr_addr(flush_count_q[LocalW-1:0]),
        .wr_data(stage3_entry_q),
        .rd_en  (low_src_en && (low_idle ? list_rd_q : low_list_q) == 1'(s)),
        .rd_addr(low_src_addr),
        .rd_data(list_rd_data[s])
    );

    cb_ram_2p #(
        .Depth(ChPerPort),
        .Width($bits(pool_entry_t))
    ) u_sorted (
        .clk    (clk),
        .wr_en  (low_dst_en && low_sorted_q == 1'(s)),
        .wr_addr(low_dst_addr),
        .wr_data(low_dst_data),
        .rd_en  (high_src_en && (high_idle ? sorted_rd_q : high_sorted_q) == 1'(s)),
        .rd_addr(high_src_addr),
        .rd_data(sorted_rd_data[s])
    );
  end

  // ==========================================================================
  // LOW DIGIT PASS
  // ==========================================================================
  assign low_start = low_idle & list_full_q[list_rd_q] & ~sorted_full_q[sorted_wr_q];

  cb_radix_pass #(
      .HighDigit(1'b0),
      .SrcAw    (LocalW),
      .DstAw    (LocalW)
  ) u_low_pass (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (low_start),
      .count   (list_slot_q[list_rd_q].count),
      .hist    (list_slot_q[list_rd_q].hist_low),
      .base    ('0),
      .idle    (low_idle),
      .done    (low_done),
      .src_en  (low_src_en),
      .src_addr(low_src_addr),
      .src_data(list_rd_data[low_list_q]),
      .dst_en  (low_dst_en),
      .dst_addr(low_dst_addr),
      .dst_data(low_dst_data)
  );

  // ==========================================================================
  // HIGH DIGIT PASS AND POOL
  // ==========================================================================
  logic [UsedW-1:0] used_q;  // pool entries reserved and not yet freed
  logic [PoolAw-1:0] wr_ptr_q;
  logic [PoolCntW-1:0] high_count;
  logic space_ok;
  logic [DoneAw:0] done_wr_q;
  logic [DoneAw:0] done_rd_q;
  logic done_full;
  lane_done_t high_rec_q;

  assign high_count = sorted_slot_q[sorted_rd_q].count;
  assign space_ok = (used_q + UsedW'(high_count)) <= UsedW'(PoolDepth);
  assign done_full = (done_wr_q[DoneAw] != done_rd_q[DoneAw]) &&
      (done_wr_q[DoneAw-1:0] == done_rd_q[DoneAw-1:0]);
  assign high_start = high_idle & sorted_full_q[sorted_rd_q] & space_ok & ~done_full;
  assign pool_stall = high_idle & sorted_full_q[sorted_rd_q] & ~space_ok;

  cb_radix_pass #(
      .HighDigit(1'b1),
      .SrcAw    (LocalW),
      .DstAw    (PoolAw)
  ) u_high_pass (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (high_start),
      .count   (high_count),
      .hist    (sorted_slot_q[sorted_rd_q].hist_high),
      .base    (wr_ptr_q),
      .idle    (high_idle),
      .done    (high_done),
      .src_en  (high_src_en),
      .src_addr(high_src_addr),
      .src_data(sorted_rd_data[high_sorted_q]),
      .dst_en  (high_dst_en),
      .dst_addr(high_dst_addr),
      .dst_data(high_dst_data)
  );

  // The pool data leaves the lane from a flop, because the macro's clock-to-output time
  // leaves too little of the cycle for the sequencer's merge.
  cb_ram_2p #(
      .Depth (PoolDepth),
      .Width ($bits(pool_entry_t)),
      .OutReg(1'b1)
  ) u_pool (
      .clk    (clk),
      .wr_en  (high_dst_en),
      .wr_addr(high_dst_addr),
      .wr_data(high_dst_data),
      .rd_en  (pool.rd_en),
      .rd_addr(pool.rd_addr),
      .rd_data(pool.rd_data)
  );

  // ==========================================================================
  // SLOT BOOKKEEPING
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_full_q <= '0;
      list_wr_q <= 1'b0;
      list_rd_q <= 1'b0;
      low_list_q <= 1'b0;
      low_sorted_q <= 1'b0;
      sorted_full_q <= '0;
      sorted_wr_q <= 1'b0;
      sorted_rd_q <= 1'b0;
      high_sorted_q <= 1'b0;
      used_q <= '0;
      wr_ptr_q <= '0;
    end else begin
      if (flush_done) begin
        list_full_q[list_wr_q] <= 1'b1;
        list_wr_q              <= ~list_wr_q;
      end

      if (low_start) begin
        low_list_q <= list_rd_q;
        low_sorted_q <= sorted_wr_q;
        list_rd_q <= ~list_rd_q;
        sorted_wr_q <= ~sorted_wr_q;
      end
      if (low_done) begin
        list_full_q[low_list_q] <= 1'b0;
        sorted_full_q[low_sorted_q] <= 1'b1;
      end

      if (high_start) begin
        high_sorted_q <= sorted_rd_q;
        sorted_rd_q <= ~sorted_rd_q;
        wr_ptr_q <= wr_ptr_q + PoolAw'(high_count);
      end
      if (high_done) sorted_full_q[high_sorted_q] <= 1'b0;

      used_q <= used_q + (high_start ? UsedW'(high_count) : '0)
          - (free_valid ? UsedW'(free_count) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (flush_done) begin
      list_slot_q[list_wr_q].gsn       <= flush_gsn_q;
      list_slot_q[list_wr_q].count     <= flush_count_q;
      list_slot_q[list_wr_q].hist_low  <= hist_low_q;
      list_slot_q[list_wr_q].hist_high <= hist_high_q;
      list_slot_q[list_wr_q].hits      <= flush_hits_q;
      list_slot_q[list_wr_q].masked    <= flush_masked_q;
    end
    if (low_start) sorted_slot_q[sorted_wr_q] <= list_slot_q[list_rd_q];
    if (high_start) begin
      high_rec_q.gsn    <= sorted_slot_q[sorted_rd_q].gsn;
      high_rec_q.count  <= high_count;
      high_rec_q.base   <= wr_ptr_q;
      high_rec_q.hits   <= sorted_slot_q[sorted_rd_q].hits;
      high_rec_q.masked <= sorted_slot_q[sorted_rd_q].masked;
    end
  end

  // ==========================================================================
  // DONE QUEUE
  // ==========================================================================
  // done_valid and done_data are driven from flip-flops. With a combinational queue read at the
  // port, the hold repair left the short path from the read pointer without delay cells.
  logic                    done_push;
  logic                    done_pop;
  logic       [  DoneAw:0] done_wr_next;
  logic       [  DoneAw:0] done_rd_next;
  logic                    done_valid_q;
  lane_done_t              done_head_q;  // entry at done_rd_q
  logic                    head_load;
  logic       [DoneAw-1:0] head_load_addr;
  lane_done_t              head_load_data;
  lane_done_t              head_ahead;
  lane_done_t              head_same;

  assign done_push  = high_done;
  assign done_pop   = done_valid_q & done_ready;
  assign done_valid = done_valid_q;
  assign done_data  = done_head_q;

  // Pointers after this edge
  always_comb begin
    if (!rst_n) begin
      done_wr_next = '0;
      done_rd_next = '0;
    end else begin
      done_wr_next = done_wr_q + (DoneAw + 1)'(done_push);
      done_rd_next = done_rd_q + (DoneAw + 1)'(done_pop);
    end
  end

  // The read port is addressed at the slot that the read pointer moves to on a pop, or slot 0 in
  // reset, so the head matches the queue slot in every cycle. A push into the slot that the head
  // will show is taken from high_rec_q, because the queue is written at the same edge.
  assign head_load      = done_pop | ~rst_n;
  assign head_load_addr = rst_n ? done_rd_q[DoneAw-1:0] + 1'b1 : '0;

  cb_ram_ff #(
      .Depth(DoneDepth),
      .Width($bits(lane_done_t))
  ) u_done_fifo (
      .clk    (clk),
      .wr_en  (done_push),
      .wr_addr(done_wr_q[DoneAw-1:0]),
      .wr_data(high_rec_q),
      .rd_addr(head_load_addr),
      .rd_data(head_load_data)
  );

  // done_ready arrives late in the cycle, so it only picks between two settled candidates.
  assign head_ahead = (done_push && done_wr_q[DoneAw-1:0] == head_load_addr) ? high_rec_q
      : head_load_data;
  assign head_same = (done_push && done_wr_q[DoneAw-1:0] == done_rd_q[DoneAw-1:0]) ? high_rec_q
      : done_head_q;

  always_ff @(posedge clk) begin
    done_wr_q    <= done_wr_next;
    done_rd_q    <= done_rd_next;
    done_valid_q <= done_wr_next != done_rd_next;
    done_head_q  <= head_load ? head_ahead : head_same;
  end

endmodule
