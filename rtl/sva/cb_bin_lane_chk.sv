// Assertions on one pooling lane: pool ring ownership, stage lengths and hit conservation.
module cb_bin_lane_chk
  import cb_pkg::*;
  import cb_bin_pkg::*;
#(
    parameter int NumPorts  = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic        [ NumPorts-1:0] accept_data,
    input logic        [ NumPorts-1:0] in_buf,
    input sample_t     [ NumPorts-1:0] in_data,
    input logic                        flush_start,
    input logic        [ChPerPort-1:0] touched_union,
    input logic                        flush_done,
    input logic                        flush_buf_q,
    input logic        [    HitsW-1:0] flush_hits_q,
    input logic                        low_start,
    input logic        [ PoolCntW-1:0] low_count,
    input logic                        low_done,
    input logic                        high_start,
    input logic        [ PoolCntW-1:0] high_count,
    input logic                        high_done,
    input logic                        high_dst_en,
    input logic        [   PoolAw-1:0] high_dst_addr,
    // verilator lint_off UNUSEDSIGNAL
    // Whole records are passed in and only their hit and position fields are checked.
    input pool_entry_t                 high_dst_data,
    input lane_done_t                  high_rec_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [     PoolAw:0] used_q,
    input logic                        free_valid,
    input logic        [ PoolCntW-1:0] free_count,
    input logic                        done_valid,
    input logic                        done_ready,
    input lane_done_t                  done_data,
    input lane_done_t                  done_slot
);

  // ==========================================================================
  // POOL RING
  // ==========================================================================
  // The ring is tracked here from the reservations and frees alone.
  logic [PoolAw-1:0] free_ptr_q;
  logic [  PoolAw:0] held_q;  // entries reserved and not freed
  logic [PoolAw-1:0] write_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_ptr_q <= '0;
      held_q     <= '0;
    end else begin
      if (free_valid) free_ptr_q <= free_ptr_q + PoolAw'(free_count);
      held_q <= held_q + (high_start ? (PoolAw + 1)'(high_count) : '0)
          - (free_valid ? (PoolAw + 1)'(free_count) : '0);
    end
  end

  assign write_offset = high_dst_addr - free_ptr_q;

  a_pool_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= (PoolAw + 1)'(PoolDepth))
  else $error("pool holds %0d entries", held_q);

  a_pool_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) used_q == held_q)
  else $error("pool reservation %0d, ring holds %0d", used_q, held_q);

  a_pool_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> (PoolAw + 1)'(free_count) <= held_q)
  else $error("pool freed %0d entries with %0d held", free_count, held_q);

  // A write lands inside the region of its own step, which lies in the held part of the ring
  a_pool_write_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      high_dst_en |-> PoolAw'(high_dst_addr - high_rec_q.base) < PoolAw'(high_rec_q.count))
  else $error("pool write at %0d outside the step at %0d", high_dst_addr, high_rec_q.base);

  a_pool_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      high_dst_en |-> (PoolAw + 1)'(write_offset) < held_q)
  else $error("pool write at %0d over an entry not yet freed", high_dst_addr);

  // ==========================================================================
  // STAGE LENGTHS
  // ==========================================================================
  // A stage of n events ends in its cycle n + 4 (flush, at most) or n + 2 (each pass), counted
  // from 0 at its start, so it takes n + 5 or n + 3 cycles with the start.
  localparam int Flush = 0;
  localparam int LowPass = 1;
  localparam int HighPass = 2;

  logic [2:0]               stage_start;
  logic [2:0]               stage_done;
  logic [2:0][PoolCntW-1:0] stage_count;
  logic [2:0]               busy_q;
  logic [2:0][PoolCntW-1:0] events_q;
  logic [2:0][PoolCntW-1:0] age_q;

  assign stage_start = {high_start, low_start, flush_start};
  assign stage_done  = {high_done, low_done, flush_done};
  assign stage_count = {high_count, low_count, PoolCntW'($countones(touched_union))};

  always_ff @(posedge clk) begin
    for (int s = 0; s < 3; s++) begin
      if (!rst_n) begin
        busy_q[s] <= 1'b0;
      end else if (stage_start[s]) begin
        busy_q[s]   <= 1'b1;
        events_q[s] <= stage_count[s];
        age_q[s]    <= PoolCntW'(1);
      end else if (stage_done[s]) begin
        busy_q[s] <= 1'b0;
      end else if (busy_q[s]) begin
        age_q[s] <= age_q[s] + 1'b1;
      end
    end
  end

  a_flush_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_done |-> busy_q[Flush] && age_q[Flush] <= events_q[Flush] + PoolCntW'(4))
  else $error("flush of %0d events ends in its cycle %0d", events_q[Flush], age_q[Flush]);

  a_low_pass_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      low_done |-> busy_q[LowPass] && age_q[LowPass] == events_q[LowPass] + PoolCntW'(2))
  else $error("low pass of %0d events ends in its cycle %0d", events_q[LowPass], age_q[LowPass]);

  a_high_pass_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      high_done |-> busy_q[HighPass] && age_q[HighPass] == events_q[HighPass] + PoolCntW'(2))
  else $error("high pass of %0d events ends in its cycle %0d", events_q[HighPass],
              age_q[HighPass]);

  // ==========================================================================
  // HIT CONSERVATION
  // ==========================================================================
  logic [      1:0][HitsW-1:0] in_hits_q;
  logic [HitsW-1:0]            pool_hits_q;
  logic [      1:0][HitsW-1:0] in_hits_next;

  always_comb begin
    in_hits_next = in_hits_q;
    if (flush_done) in_hits_next[flush_buf_q] = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (accept_data[p]) in_hits_next[in_buf[p]] = in_hits_next[in_buf[p]] + in_data[p].hits;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_hits_q   <= '0;
      pool_hits_q <= '0;
    end else begin
      in_hits_q <= in_hits_next;
      if (high_done) pool_hits_q <= '0;
      else if (high_dst_en) pool_hits_q <= pool_hits_q + high_dst_data.hits;
    end
  end

  // A partial entry sums at most four channels in PartHitsW bits
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_sample_hits :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept_data[p] |-> in_data[p].hits < HitsW'(1 << (PartHitsW - 2)))
    else $error("port %0d sample carries %0d hits", p, in_data[p].hits);
  end

  a_hits_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_done |-> flush_hits_q == in_hits_q[flush_buf_q])
  else $error("flush emits %0d hits, samples brought %0d", flush_hits_q, in_hits_q[flush_buf_q]);

  // The last pool write is in the finishing cycle of the pass
  a_hits_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      high_done |-> high_rec_q.hits == pool_hits_q + (high_dst_en ? high_dst_data.hits : '0))
  else $error("pool received %0d hits, step has %0d", pool_hits_q, high_rec_q.hits);

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && !done_ready |=> done_valid)
  else $error("finished step withdrawn");

  // done_data shows the queue slot at the read pointer whether the queue is empty or not
  a_done_head :
  assert property (@(posedge clk) disable iff (!rst_n) done_data == done_slot)
  else $error("done head %h, queue slot holds %h", done_data, done_slot);

endmodule

bind cb_pool_lane cb_bin_lane_chk #(
    .NumPorts (NumPorts),
    .ChPerPort(ChPerPort)
) u_lane_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .accept_data  (accept_data),
    .in_buf       (in_buf),
    .in_data      (in_data),
    .flush_start  (flush_start),
    .touched_union(touched_union),
    .flush_done   (flush_done),
    .flush_buf_q  (flush_buf_q),
    .flush_hits_q (flush_hits_q),
    .low_start    (low_start),
    .low_count    (list_slot_q[list_rd_q].count),
    .low_done     (low_done),
    .high_start   (high_start),
    .high_count   (high_count),
    .high_done    (high_done),
    .high_dst_en  (high_dst_en),
    .high_dst_addr(high_dst_addr),
    .high_dst_data(high_dst_data),
    .high_rec_q   (high_rec_q),
    .used_q       (used_q),
    .free_valid   (free_valid),
    .free_count   (free_count),
    .done_valid   (done_valid),
    .done_ready   (done_ready),
    .done_data    (done_data),
    .done_slot    (u_done_fifo.mem[done_rd_q[DoneAw-1:0]])
);
