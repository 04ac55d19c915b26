// Step descriptor assembly, the descriptor queue and the release schedule.
module cb_desc_queue
  import cb_pkg::*;
  import cb_bin_pkg::*;
#(
    parameter int NumLanes = NumPortsFull,
    parameter int Depth    = DescDepth
) (
    input logic             clk,
    input logic             rst_n,
    input logic [TimeW-1:0] now,

    // STEP INFO FROM THE TIMER, in GSN order
    input logic       info_valid,
    input step_info_t info,

    // LANES
    input  logic       [NumLanes-1:0] done_valid,
    output logic       [NumLanes-1:0] done_ready,
    input  lane_done_t [NumLanes-1:0] done_data,

    // SEQUENCER
           cb_desc_if.binner desc,
    output logic             release_miss
);

  localparam int InfoAw = $clog2(InfoDepth);
  localparam int DescAw = $clog2(Depth);
  localparam int SliceW = 32;  // widest two-port macro of 64 rows
  localparam int NarrowW = 22;  // narrower macro for the last slice
  localparam int InfoW = $bits(step_info_t);
  localparam int InfoSlices = (InfoW + SliceW - 1) / SliceW;

  typedef struct packed {
    logic [GsnW-1:0]                   gsn;
    logic [WseqW-1:0]                  win_seq;
    logic [StepW-1:0]                  step;
    logic                              last;
    logic                              eos;
    logic [PqW-1:0]                    pq_idx;
    logic [TimeW-1:0]                  t_end;
    logic [MaxLanes-1:0][PoolCntW-1:0] lane_count;
    logic [MaxLanes-1:0][PoolAw-1:0]   lane_base;
    logic [HitsW-1:0]                  total_hits;
    logic [HitsW-1:0]                  masked_hits;
  } entry_t;

  function automatic logic time_reached(input logic [TimeW-1:0] t_now, input logic [TimeW-1:0] t);
    logic [TimeW-1:0] diff;
    diff = t_now - t;
    return ~diff[TimeW-1];
  endfunction

  // ==========================================================================
  // STEP INFO FIFO
  // ==========================================================================
  // The head entry is kept in flops and the macro reads the entry behind it one cycle ahead.
  // The macro has no read-during-write, so an entry written in the cycle it is read comes from
  // the copy of the last write, and an entry written into an empty FIFO goes straight to the
  // head.
  logic       [  InfoAw:0] info_wr_q;
  logic       [  InfoAw:0] info_rd_q;
  logic       [  InfoAw:0] info_rd_next;
  logic                    info_empty;
  logic                    info_pop;
  step_info_t              info_head;  // entry at info_rd_q
  step_info_t              info_last_q;  // last entry written
  logic                    info_last_sel_q;  // the entry behind the head was written last cycle
  logic       [ InfoW-1:0] info_ram_out;
  logic       [InfoAw-1:0] info_ram_addr;

  assign info_empty = (info_wr_q == info_rd_q);
  assign info_rd_next = info_rd_q + (InfoAw + 1)'(info_pop);
  assign info_ram_addr = info_rd_next[InfoAw-1:0] + 1'b1;

  for (genvar s = 0; s < InfoSlices; s++) begin : g_info_ram
    localparam int Lsb = s * SliceW;
    localparam int Bits = (InfoW - Lsb < SliceW) ? InfoW - Lsb : SliceW;
    localparam int RamW = (Bits <= NarrowW) ? NarrowW : SliceW;

    // verilator lint_off UNUSEDSIGNAL
    logic [RamW-1:0] rd_word;  // padding bits unused
    // verilator lint_on UNUSEDSIGNAL

    cb_ram_2p #(
        .Depth(InfoDepth),
        .Width(RamW)
    ) u_ram (
        .clk    (clk),
        .wr_en  (info_valid),
        .wr_addr(info_wr_q[InfoAw-1:0]),
        .wr_data(RamW'(info[Lsb+:Bits])),
        .rd_en  (~info_empty),
        .rd_addr(info_ram_addr),
        .rd_data(rd_word)
    );

    assign info_ram_out[Lsb+:Bits] = rd_word[Bits-1:0];
  end

  always_ff @(posedge clk) begin
    if (info_valid) info_last_q <= info;
    if (info_valid && info_wr_q == info_rd_next) info_head <= info;
    else if (info_pop) info_head <= info_last_sel_q ? info_last_q : step_info_t'(info_ram_out);
  end

  // ==========================================================================
  // ASSEMBLY
  // ==========================================================================
  logic   [ DescAw:0] wr_q;
  logic   [ DescAw:0] rd_q;
  logic               full;
  logic               push;
  logic               pop;
  entry_t             push_entry;
  logic   [HitsW-1:0] hits_sum;

  assign full = (wr_q[DescAw] != rd_q[DescAw]) && (wr_q[DescAw-1:0] == rd_q[DescAw-1:0]);
  assign push = (&done_valid) & ~info_empty & ~full;
  assign info_pop = push;
  assign done_ready = {NumLanes{push}};

  always_comb begin
    hits_sum = '0;
    for (int k = 0; k < NumLanes; k++) hits_sum = hits_sum + done_data[k].hits;
  end

  always_comb begin
    push_entry = '0;
    push_entry.gsn = info_head.gsn;
    push_entry.win_seq = info_head.win_seq;
    push_entry.step = info_head.step;
    push_entry.last = info_head.last;
    push_entry.eos = info_head.eos;
    push_entry.pq_idx = info_head.pq_idx;
    push_entry.t_end = info_head.t_end;
    for (int k = 0; k < NumLanes; k++) begin
      push_entry.lane_count[k] = done_data[k].count;
      push_entry.lane_base[k]  = done_data[k].base;
    end
    push_entry.total_hits  = hits_sum;
    push_entry.masked_hits = done_data[0].masked;
  end

  // A step that lands in the queue at or after its release cycle is late.
  assign release_miss = push & time_reached(now, info_head.t_release);

  // ==========================================================================
  // DESCRIPTOR FIFO
  // ==========================================================================
  // Same head prefetch as the step info FIFO. The macro has twice the rows of the queue, so
  // the pointers address it with their wrap bit and a row is rewritten only after a full lap.
  localparam int EntryW = $bits(entry_t);
  localparam int EntrySlices = (EntryW + SliceW - 1) / SliceW;

  logic   [  DescAw:0] rd_next;
  logic   [  DescAw:0] ram_addr;
  logic   [EntryW-1:0] ram_out;
  entry_t              head_entry;  // entry at rd_q
  entry_t              last_entry_q;  // last entry written
  logic                last_sel_q;  // the entry behind the head was written last cycle

  assign rd_next  = rd_q + (DescAw + 1)'(pop);
  assign ram_addr = rd_next + 1'b1;

  for (genvar s = 0; s < EntrySlices; s++) begin : g_desc_ram
    localparam int Lsb = s * SliceW;
    localparam int Bits = (EntryW - Lsb < SliceW) ? EntryW - Lsb : SliceW;
    localparam int RamW = (Bits <= NarrowW) ? NarrowW : SliceW;

    // verilator lint_off UNUSEDSIGNAL
    logic [RamW-1:0] rd_word;  // padding bits unused
    // verilator lint_on UNUSEDSIGNAL

    cb_ram_2p #(
        .Depth(2 * Depth),
        .Width(RamW)
    ) u_ram (
        .clk    (clk),
        .wr_en  (push),
        .wr_addr(wr_q),
        .wr_data(RamW'(push_entry[Lsb+:Bits])),
        .rd_en  (wr_q != rd_q),
        .rd_addr(ram_addr),
        .rd_data(rd_word)
    );

    assign ram_out[Lsb+:Bits] = rd_word[Bits-1:0];
  end

  always_ff @(posedge clk) begin
    if (push) last_entry_q <= push_entry;
    if (push && wr_q == rd_next) head_entry <= push_entry;
    else if (pop) head_entry <= last_sel_q ? last_entry_q : entry_t'(ram_out);
  end

  // ==========================================================================
  // RELEASE SCHEDULE
  // ==========================================================================
  // Release times never decrease along the queue, so the released entries are a prefix. Only
  // the first entry not yet released is compared with the clock. Entries with equal release
  // times form a group whose size is kept at its first entry, so a whole group is released in
  // the cycle its time is reached.
  logic [Depth-1:0][TimeW-1:0] release_q;
  logic [Depth-1:0][ DescAw:0] group_q;  // group size, kept at the group's first entry
  logic [ DescAw:0]            pend_q;  // first entry not yet released
  logic [ DescAw:0]            tail_q;  // first entry of the newest pending group
  logic [ DescAw:0]            tail_size_q;
  logic [TimeW-1:0]            last_release_q;  // release time of the newest entry
  logic [ DescAw:0]            released;
  logic [ DescAw:0]            release_count;  // entries released in this cycle
  logic [ DescAw:0]            released_stay;  // released after this cycle without a pop
  logic [ DescAw:0]            released_pop;
  logic [      5:0]            backlog_q;
  logic                        pending;
  logic                        pend_hit;
  logic                        pend_all;  // the pending entries all go this cycle
  logic [ DescAw:0]            pend_size;
  logic                        push_release;
  logic                        push_join;
  logic                        push_group;
  logic [TimeW-1:0]            now_next;


  assign pop = desc.valid & desc.ready;
  assign now_next = now + 1'b1;

  assign pending = (pend_q != wr_q);
  assign pend_size = group_q[pend_q[DescAw-1:0]];
  assign pend_hit = pending & time_reached(now_next, release_q[pend_q[DescAw-1:0]]);
  assign pend_all = ~pending | (pend_hit & (tail_q == pend_q));

  assign push_release = push & pend_all & time_reached(now_next, info_head.t_release);
  assign push_join = push & ~push_release & ~pend_all & (info_head.t_release == last_release_q);
  assign push_group = push & ~push_release & ~push_join;
  assign release_count = (pend_hit ? pend_size : '0) + (DescAw + 1)'(push_release);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      info_wr_q       <= '0;
      info_rd_q       <= '0;
      wr_q            <= '0;
      rd_q            <= '0;
      pend_q          <= '0;
      tail_q          <= '0;
      tail_size_q     <= '0;
      last_release_q  <= '0;
      info_last_sel_q <= 1'b0;
      last_sel_q      <= 1'b0;
    end else begin
      info_last_sel_q <= info_valid && info_wr_q == info_rd_next + 1'b1;
      last_sel_q <= push && wr_q == rd_next + 1'b1;
      if (info_valid) info_wr_q <= info_wr_q + 1'b1;
      if (push) begin
        info_rd_q      <= info_rd_q + 1'b1;
        wr_q           <= wr_q + 1'b1;
        last_release_q <= info_head.t_release;
      end
      if (pop) rd_q <= rd_q + 1'b1;
      pend_q <= pend_q + release_count;
      if (push_join) tail_size_q <= tail_size_q + 1'b1;
      if (push_group) begin
        tail_q      <= wr_q;
        tail_size_q <= (DescAw + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) release_q[wr_q[DescAw-1:0]] <= info_head.t_release;
    if (push_join) group_q[tail_q[DescAw-1:0]] <= tail_size_q + 1'b1;
    if (push_group) group_q[wr_q[DescAw-1:0]] <= (DescAw + 1)'(1);
  end

  // ==========================================================================
  // SEQUENCER SIDE
  // ==========================================================================
  function automatic logic [5:0] backlog_of(input logic [DescAw:0] count);
    return 6'(count) - 6'(count != '0);
  endfunction

  // The backlog is registered from the next pointers so that the port leaves from flip-flops.
  // The pop only selects between the counts with and without it, to keep the sequencer's ready
  // off the adders.
  assign released = pend_q - rd_q;
  assign released_stay = released + release_count;
  assign released_pop = released_stay - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) backlog_q <= '0;
    else backlog_q <= pop ? backlog_of(released_pop) : backlog_of(released_stay);
  end

  assign desc.valid   = (pend_q != rd_q);
  assign desc.backlog = backlog_q;

  always_comb begin
    desc.head = '0;
    desc.head.gsn = head_entry.gsn;
    desc.head.win_seq = head_entry.win_seq;
    desc.head.step = head_entry.step;
    desc.head.last = head_entry.last;
    desc.head.eos = head_entry.eos;
    desc.head.pq_idx = head_entry.pq_idx;
    desc.head.t_end = head_entry.t_end;
    desc.head.t_release = release_q[rd_q[DescAw-1:0]];
    desc.head.lane_count = head_entry.lane_count;
    desc.head.lane_base = head_entry.lane_base;
    desc.head.total_hits = head_entry.total_hits;
    desc.head.masked_hits = head_entry.masked_hits;
  end

endmodule
