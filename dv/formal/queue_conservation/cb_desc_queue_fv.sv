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
    input logic desc_ready
);

  localparam int Aw = $clog2(Depth);
  localparam int HeldW = 24;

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
  logic [       Aw:0]            wr;
  logic [       Aw:0]            rd;
  logic [       Aw:0]            pend;
  logic [       Aw:0]            tail;
  logic [       Aw:0]            tail_size;
  logic [       Aw:0]            level;
  logic [       Aw:0]            pend_level;  // entries not yet released
  logic [       Aw:0]            tail_offset;  // from the first pending entry to the newest group
  logic                          pending;
  logic                          push;
  logic                          pop;
  logic [  Depth-1:0][     Aw:0] group;
  logic [2*Depth-1:0][HitsW-1:0] ram_total;  // hit fields of every macro row
  logic [2*Depth-1:0][HitsW-1:0] ram_masked;
  logic [  HitsW-1:0]            next_total;  // word that becomes the head on a pop
  logic [  HitsW-1:0]            next_masked;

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

  // Both hit fields sit in the lowest macro slice
  for (genvar i = 0; i < 2 * Depth; i++) begin : g_row
    assign ram_total[i]  = u_queue.g_desc_ram[0].u_ram.g_behav.mem[i][2*HitsW-1:HitsW];
    assign ram_masked[i] = u_queue.g_desc_ram[0].u_ram.g_behav.mem[i][HitsW-1:0];
  end

  assign next_total = u_queue.last_sel_q ? u_queue.last_entry_q.total_hits :
      u_queue.g_desc_ram[0].rd_word[2*HitsW-1:HitsW];
  assign next_masked = u_queue.last_sel_q ? u_queue.last_entry_q.masked_hits :
      u_queue.g_desc_ram[0].rd_word[HitsW-1:0];

  // Mirrored from the pushes: which entries start a group, and how many entries of its group
  // are left from each entry on
  logic [Depth-1:0] group_start;
  logic [Depth-1:0][Aw:0] group_left;
  logic [Depth-1:0] in_tail_group;

  always_ff @(posedge clk) begin
    if (push) begin
      group_start[wr[Aw-1:0]] <= u_queue.push_group;
      group_left[wr[Aw-1:0]]  <= (Aw + 1)'(1);
    end
    for (int i = 0; i < Depth; i++) begin
      if (u_queue.push_join && in_tail_group[i]) begin
        group_left[i] <= group_left[i] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // HITS IN AND OUT
  // ==========================================================================
  logic [HeldW-1:0] hits_pushed;
  logic [HeldW-1:0] hits_popped;
  logic [HeldW-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hits_pushed <= '0;
      hits_popped <= '0;
    end else begin
      if (push) begin
        hits_pushed <= hits_pushed + HeldW'(u_queue.push_entry.total_hits) +
            HeldW'(u_queue.push_entry.masked_hits);
      end
      if (pop) begin
        hits_popped <= hits_popped + HeldW'(desc.head.total_hits) + HeldW'(desc.head.masked_hits);
      end
    end
  end

  logic [2*Depth-1:0] queued;  // macro rows that hold a queued entry

  for (genvar i = 0; i < 2 * Depth; i++) begin : g_queued
    logic [Aw:0] distance;
    assign distance  = (Aw + 1)'(i) - rd;
    assign queued[i] = distance < level;
  end

  always_comb begin
    held = '0;
    for (int i = 0; i < 2 * Depth; i++) begin
      if (queued[i]) held += HeldW'(ram_total[i]) + HeldW'(ram_masked[i]);
    end
  end

  // ==========================================================================
  // RELEASE GROUPS
  // ==========================================================================
  // The pending entries split into groups from the first pending entry on. Every group counts
  // down to its last entry, the next entry starts a group, and the size kept at a group's first
  // entry is the count there. The newest group ends at the write pointer.
  logic             tail_ok;
  logic [Depth-1:0] entry_ok;

  assign tail_ok = !pending || (tail_offset < pend_level && group_start[tail[Aw-1:0]] &&
      tail_offset + group_left[tail[Aw-1:0]] == pend_level &&
      tail_size == group_left[tail[Aw-1:0]]);

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    localparam int Previous = (i + Depth - 1) % Depth;
    localparam int Next = (i + 1) % Depth;
    localparam logic [Aw-1:0] Index = Aw'(i);

    logic [Aw-1:0] distance;  // from the first pending entry
    logic [  Aw:0] offset;
    logic [  Aw:0] left;
    logic [Aw-1:0] after;  // first entry after the group
    logic          first;
    logic          pending_entry;
    logic          count_ok;
    logic          start_ok;

    assign distance = Index - pend[Aw-1:0];
    assign offset = {1'b0, distance};
    assign left = group_left[i];
    assign after = Index + left[Aw-1:0];
    assign first = offset == '0 || group_left[Previous] == (Aw + 1)'(1);
    assign pending_entry = offset < pend_level;
    assign count_ok = left != '0 && offset + left <= pend_level &&
        (offset + 1'b1 == pend_level || left == (Aw + 1)'(1) ||
         group_left[Next] == left - 1'b1);
    assign start_ok = !first ||
        (group[i] == left && (offset + left == pend_level || group_start[after]));
    assign in_tail_group[i] = pending_entry && offset >= tail_offset;
    assign entry_ok[i] = !pending_entry || (count_ok && group_start[i] == first && start_ok);
  end

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // The a_ assertions are the properties, the h_ assertions the invariants that make them
  // inductive.
  always_comb begin
    if (rst_n) begin
      a_no_underflow : assert (!pop || level != '0);
      if (level == '0) a_conserved_at_rest : assert (hits_popped == hits_pushed);

      h_level : assert (level <= (Aw + 1)'(Depth) && wr - pend <= level);
      h_held : assert (hits_pushed == hits_popped + held);
      if (level != '0) begin
        h_head :
        assert (u_queue.head_entry.total_hits == ram_total[rd] &&
                         u_queue.head_entry.masked_hits == ram_masked[rd]);
      end
      if (level >= (Aw + 1)'(2)) begin
        h_next : assert (next_total == ram_total[rd+1'b1] && next_masked == ram_masked[rd+1'b1]);
      end
      h_tail : assert (tail_ok);
      h_groups : assert (entry_ok == '1);
    end
  end

endmodule
