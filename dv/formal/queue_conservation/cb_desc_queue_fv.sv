// Formal harness for hit conservation through the descriptor queue and its release schedule.
module cb_desc_queue_fv
  import cb_pkg::*;
  import cb_bin_pkg::*;
#(
    parameter int NumLanes = 2,
    parameter int Depth    = DescDepth
) (
    input logic clk,
    input logic rst_n,
    input logic [TimeW-1:0] now,

    // STEP INFO AND LANES
    input logic                      info_valid,
    input step_info_t                info,
    input logic       [NumLanes-1:0] done_valid,
    input lane_done_t [NumLanes-1:0] done_data,

    // DESCRIPTOR SINK
    input logic desc_ready,

    // FOLLOWED ENTRY
    input logic pick  // follow the entry pushed in this cycle
);

  localparam int Aw = $clog2(Depth);

  // ==========================================================================
  // DEVICE UNDER TEST
  // ==========================================================================
  // Step info, lane results, time and the sink are free in every cycle, so release times
  // need not grow and a step can be due in any cycle.
  cb_desc_if desc ();

  logic [NumLanes-1:0] done_ready;
  logic                release_miss;

  assign desc.ready = desc_ready;
  assign desc.free_valid = 1'b0;
  assign desc.free_count = '0;

  cb_desc_queue #(
      .NumLanes(NumLanes),
      .Depth   (Depth)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (now),
      .info_valid  (info_valid),
      .info        (info),
      .done_valid  (done_valid),
      .done_ready  (done_ready),
      .done_data   (done_data),
      .desc        (desc),
      .release_miss(release_miss)
  );

  // ==========================================================================
  // RESET
  // ==========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb assume (rst_n == started);

  // ==========================================================================
  // QUEUE STATE
  // ==========================================================================
  logic [     Aw:0]       wr;
  logic [     Aw:0]       rd;
  logic [     Aw:0]       pend;
  logic [     Aw:0]       tail;
  logic [     Aw:0]       tail_size;
  logic [     Aw:0]       level;
  logic [     Aw:0]       pend_level;  // entries not yet released
  logic [     Aw:0]       tail_offset;  // from the first pending entry to the newest group
  logic                   pending;
  logic                   push;
  logic                   pop;
  logic [Depth-1:0][Aw:0] group;

  assign wr = u_queue.wr_q;
  assign rd = u_queue.rd_q;
  assign pend = u_queue.pend_q;
  assign tail = u_queue.tail_q;
  assign tail_size = u_queue.tail_size_q;
  assign group = u_queue.group_q;
  assign push = u_queue.push;
  assign pop = desc.valid & desc.ready;
  assign level = wr - rd;
  assign pend_level = wr - pend;
  assign tail_offset = tail - pend;
  assign pending = pend != wr;

  // ==========================================================================
  // FOLLOWED ENTRY
  // ==========================================================================
  // One entry, picked freely among the pushes, is followed from its push to its pop. Its
  // place is counted from the pushes and pops, apart from the queue's own pointers.
  logic [       Aw:0] pushes;
  logic [       Aw:0] pops;
  logic               watch_q;  // followed entry is in the queue
  logic               watch_left_q;  // followed entry was popped
  logic [       Aw:0] watch_place_q;  // pushes before it
  logic [  HitsW-1:0] watch_total_q;
  logic [  HitsW-1:0] watch_masked_q;
  logic               watch_joined_q;  // followed entry joined a group
  logic               watch_push;
  logic               watch_pop;
  logic [       Aw:0] watch_distance;  // from the head
  logic [2*HitsW-1:0] watch_row;
  logic [2*HitsW-1:0] next_word;  // word that becomes the head on a pop

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushes       <= '0;
      pops         <= '0;
      watch_q      <= 1'b0;
      watch_left_q <= 1'b0;
    end else begin
      if (push) pushes <= pushes + 1'b1;
      if (pop) pops <= pops + 1'b1;
      if (watch_push) begin
        watch_q        <= 1'b1;
        watch_place_q  <= pushes;
        watch_total_q  <= u_queue.push_entry.total_hits;
        watch_masked_q <= u_queue.push_entry.masked_hits;
        watch_joined_q <= u_queue.push_join;
      end
      if (watch_pop) begin
        watch_q      <= 1'b0;
        watch_left_q <= 1'b1;
      end
    end
  end

  assign watch_push = push && pick && !watch_q && !watch_left_q;
  assign watch_pop = pop && watch_q && pops == watch_place_q;
  assign watch_distance = watch_place_q - pops;

  // Both hit fields sit in the lowest macro slice
  assign watch_row = u_queue.g_desc_ram[0].u_ram.g_behav.mem[watch_place_q][2*HitsW-1:0];
  assign next_word = u_queue.last_sel_q ? {u_queue.last_entry_q.total_hits,
      u_queue.last_entry_q.masked_hits} : u_queue.g_desc_ram[0].rd_word[2*HitsW-1:0];

  // ==========================================================================
  // RELEASE GROUPS
  // ==========================================================================
  // Mirrored from the pushes: which entries start a group. The first pending entry and the
  // tail start one. The size kept at a pending start reaches no further than the write
  // pointer, the entry behind its group starts the next one, and only the tail group ends at
  // the write pointer.
  logic [Depth-1:0] group_start;
  logic             tail_ok;

  always_ff @(posedge clk) begin
    if (push) group_start[wr[Aw-1:0]] <= u_queue.push_group;
  end

  function automatic logic start_ok(input logic [Aw-1:0] index);
    logic [Aw:0] offset;
    logic [Aw:0] size;
    logic [Aw:0] after;  // offset of the entry behind the group

    offset = {1'b0, index - pend[Aw-1:0]};
    size   = group[index];
    after  = offset + size;
    return !(offset < pend_level && group_start[index]) ||
        (size != '0 && size <= pend_level - offset &&
         (offset == tail_offset || after <= tail_offset) &&
         (after == pend_level || group_start[index+size[Aw-1:0]]));
  endfunction

  assign tail_ok = !pending || (group_start[pend[Aw-1:0]] && tail_offset < pend_level &&
      group_start[tail[Aw-1:0]] && tail_offset + tail_size == pend_level &&
      group[tail[Aw-1:0]] == tail_size);

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // The a_ assertions are the properties, the h_ assertions the invariants that make them
  // inductive.
  always_comb begin
    if (rst_n) begin
      a_no_underflow : assert (!pop || level != '0);
      if (watch_pop) begin
        a_watch_out :
        assert (desc.head.total_hits == watch_total_q && desc.head.masked_hits == watch_masked_q);
      end
      if (level == '0) a_watch_gone : assert (!watch_q);

      h_level : assert (level <= (Aw + 1)'(Depth) && pend_level <= level);
      h_pointers : assert (pushes == wr && pops == rd);
      h_tail : assert (tail_ok);
      h_watch : assert (!(watch_q && watch_left_q));
      if (watch_q) begin
        h_watch_queued : assert (watch_distance < level);
        h_watch_row : assert (watch_row == {watch_total_q, watch_masked_q});
        if (watch_distance == '0) begin
          h_watch_head :
          assert (u_queue.head_entry.total_hits == watch_total_q &&
                  u_queue.head_entry.masked_hits == watch_masked_q);
        end
        if (watch_distance == (Aw + 1)'(1)) begin
          h_watch_next : assert (next_word == {watch_total_q, watch_masked_q});
        end
      end
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    always_comb begin
      if (rst_n) h_group : assert (start_ok(Aw'(i)));
    end
  end

  // ==========================================================================
  // COVER POINTS
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_watch_group :
      cover (watch_pop && watch_joined_q && watch_total_q != '0 && watch_masked_q != '0);
      c_full : cover (level == (Aw + 1)'(Depth) && !watch_q && watch_left_q);
    end
  end

endmodule
