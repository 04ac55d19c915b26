// Formal harness for hit conservation from the sample streams to the step descriptors.
module cb_time_binner_fv
  import cb_pkg::*;
#(
    parameter int NumPorts  = 2,
    parameter int ChPerPort = 8,
    parameter int NumCores  = 2
) (
    input logic clk,
    input logic rst_n,

    // SAMPLE SOURCES
    input logic    [NumPorts-1:0] smp_valid,
    input sample_t [NumPorts-1:0] smp_data,

    // DESCRIPTOR SINK
    input logic desc_ready
);

  localparam int NumInputs = NumPorts * ChPerPort;
  localparam int NumLanes = NumPorts;
  localparam int LocalW = $clog2(ChPerPort);

  // ==========================================================================
  // DEVICE UNDER TEST
  // ==========================================================================
  cb_timer_if timer ();
  cb_cfg_if #(.NumCh(NumInputs)) cfg ();
  cb_sample_if smp[NumPorts] ();
  cb_desc_if desc ();
  cb_pool_rd_if pool[NumPorts] ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();

  logic [NumPorts-1:0] smp_ready;

  // The window timer is cut at its step info and time (cutpoint in the script), so step info
  // and releases can come in any cycle. Its own inputs stay quiet.
  assign cfg.init_busy = 1'b0;
  assign cfg.paused = 1'b0;
  assign cfg.glob = '0;
  assign cfg.pq = '0;
  assign cfg.ws_pause = 1'b1;
  assign cfg.ws_commit_pending = 1'b0;
  assign cfg.ws_pq_full = 1'b0;
  assign cfg.ws_pq_idx = '0;
  assign cfg.ws_fe = '0;
  assign cfg.stuck_clear = '0;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign smp[p].valid = smp_valid[p];
    assign smp[p].data = smp_data[p];
    assign smp_ready[p] = smp[p].ready;
    assign pool[p].rd_en = 1'b0;
    assign pool[p].rd_addr = '0;
  end

  assign desc.ready = desc_ready;

  cb_time_binner #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) u_binner (
      .clk         (clk),
      .rst_n       (rst_n),
      .window_start(1'b0),
      .window_tag  ('0),
      .eos         (1'b0),
      .timer       (timer),
      .cfg         (cfg),
      .smp         (smp),
      .desc        (desc),
      .pool        (pool),
      .stat        (stat)
  );

  // Pool entries return one cycle after the pop, earlier than the sequencer would return them
  logic pop;
  logic free_q;
  logic [MaxLanes-1:0][PoolCntW-1:0] free_count_q;

  assign pop = desc.valid & desc.ready;
  assign desc.free_valid = free_q;
  assign desc.free_count = free_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q       <= 1'b0;
      free_count_q <= '0;
    end else begin
      free_q       <= pop;
      free_count_q <= desc.head.lane_count;
    end
  end

  // ==========================================================================
  // PREVIOUS CYCLE
  // ==========================================================================
  logic                             started = 1'b0;
  logic                             past_rst_n;
  logic    [NumPorts-1:0]           past_smp_valid;
  logic    [NumPorts-1:0]           past_smp_ready;
  sample_t [NumPorts-1:0]           past_smp_data;
  logic    [NumPorts-1:0][GsnW-1:0] next_seal;  // step each port is flushing

  always_ff @(posedge clk) begin
    started        <= 1'b1;
    past_rst_n     <= rst_n;
    past_smp_valid <= smp_valid;
    past_smp_ready <= smp_ready;
    past_smp_data  <= smp_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seal <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (smp_valid[p] && smp_ready[p] && smp_data[p].kind == SmpSeal) begin
          next_seal[p] <= next_seal[p] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // RESET
  // ==========================================================================
  always_comb assume (rst_n == started);

  // ==========================================================================
  // SAMPLE PROTOCOL
  // ==========================================================================
  // What each port guarantees, proved on the port by hit_conservation: a sample holds until
  // it is taken, samples carry the step that the port flushes, seals come once per step in
  // order, and a data sample names an existing input.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!rst_n) assume (!smp_valid[p]);
      if (started && past_rst_n && past_smp_valid[p] && !past_smp_ready[p]) begin
        assume (smp_valid[p] && smp_data[p] == past_smp_data[p]);
      end
      if (smp_valid[p]) begin
        assume (smp_data[p].gsn == next_seal[p]);
        if (smp_data[p].kind == SmpData) assume (smp_data[p].input_idx < InW'(NumInputs));
      end
    end
  end

  // ==========================================================================
  // ONE COUNTED HIT
  // ==========================================================================
  // Hit counts only pass through adders and storage in the binner, and no control decision
  // reads them, so the counts that leave are a sum of the counts taken, and conservation
  // follows from conservation of every single hit. One sample of the run, data or seal,
  // carries a count of one and every other a count of zero. That sample is chosen freely, so
  // every position, port, input and step is covered.
  logic counted_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted_taken <= 1'b0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (smp_valid[p] && smp_ready[p] && smp_data[p].hits != '0) counted_taken <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      if (smp_valid[p]) begin
        assume (smp_data[p].hits <= HitsW'(1));
        if (counted_taken) assume (smp_data[p].hits == '0 || !smp_ready[p]);
      end
    end
    assume (!(smp_valid[0] && smp_ready[0] && smp_data[0].hits != '0 && smp_valid[1] &&
              smp_ready[1] && smp_data[1].hits != '0));
  end

  // ==========================================================================
  // HITS IN AND OUT
  // ==========================================================================
  // Hits in: every sample's hit count, data or seal. Hits queued: total and masked hits of
  // every descriptor written into the descriptor queue. Hits out: the same of every popped
  // descriptor.
  logic [HitsW-1:0] hits_in;
  logic [HitsW-1:0] hits_queued;
  logic [HitsW-1:0] hits_out;
  logic [HitsW-1:0] in_now;
  logic             queue_push;
  logic [HitsW-1:0] queue_total;
  logic [HitsW-1:0] queue_masked;

  assign queue_push   = u_binner.u_front.u_desc_queue.push;
  assign queue_total  = u_binner.u_front.u_desc_queue.push_entry.total_hits;
  assign queue_masked = u_binner.u_front.u_desc_queue.push_entry.masked_hits;

  always_comb begin
    in_now = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (smp_valid[p] && smp_ready[p]) in_now = in_now + smp_data[p].hits;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hits_in     <= '0;
      hits_queued <= '0;
      hits_out    <= '0;
    end else begin
      hits_in <= hits_in + in_now;
      if (queue_push) begin
        hits_queued <= hits_queued + queue_total + queue_masked;
      end
      if (pop) hits_out <= hits_out + desc.head.total_hits + desc.head.masked_hits;
    end
  end

  // ==========================================================================
  // EMPTY BINNER
  // ==========================================================================
  // Nothing is held in the sample queues, partial tables, flush, slots or done queues, and for
  // the whole binner also nothing in the descriptor queue.
  logic [NumPorts-1:0] queue_empty;
  logic [NumLanes-1:0] lane_empty;
  logic                lanes_empty;
  logic                binner_empty;

  for (genvar p = 0; p < NumPorts; p++) begin : g_queue
    assign queue_empty[p] = u_binner.u_front.g_queue[p].u_queue.rows_q == '0 &&
        !u_binner.u_front.g_queue[p].u_queue.read_pending_q &&
        u_binner.u_front.g_queue[p].u_queue.head_count_q == '0;
  end

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane
    assign lane_empty[k] = u_binner.g_lane[k].u_lane.touched_q == '0 &&
        u_binner.g_lane[k].u_lane.sealed_q == '0 && !u_binner.g_lane[k].u_lane.flush_run_q &&
        u_binner.g_lane[k].u_lane.list_full_q == '0 &&
        u_binner.g_lane[k].u_lane.sorted_full_q == '0 &&
        u_binner.g_lane[k].u_lane.done_wr_q == u_binner.g_lane[k].u_lane.done_rd_q;
  end

  assign lanes_empty = queue_empty == '1 && lane_empty == '1;
  assign binner_empty = lanes_empty &&
      u_binner.u_front.u_desc_queue.wr_q == u_binner.u_front.u_desc_queue.rd_q;

  // ==========================================================================
  // HITS HELD
  // ==========================================================================
  // Every place where a taken hit can wait before its descriptor is queued, counted once. A
  // seal's masked hits reach every lane and only lane 0's copy goes into the descriptor. A
  // table entry counts once its first write is done, and in the flush of its buffer only
  // until the flush has read it.
  localparam int HeldW = 24;  // no sum of the held fields can wrap
  localparam int DoneDepth = cb_bin_pkg::DoneDepth;
  localparam int DoneAw = $clog2(DoneDepth);
  localparam int PartHitsW = cb_bin_pkg::PartHitsW;

  localparam int Rows = cb_bin_pkg::queue_rows(ChPerPort);
  localparam int RowAw = $clog2(Rows);
  localparam int HeadDepth = cb_bin_pkg::HeadDepth;
  localparam int HeadAw = $clog2(HeadDepth);
  localparam int QueueHitsW = cb_bin_pkg::QueueHitsW;

  logic [NumPorts-1:0][HeldW-1:0] held_queue;
  logic [NumLanes-1:0][HeldW-1:0] held_lane;
  logic [NumLanes-1:0][HeldW-1:0] held_slot;
  logic [   HeldW-1:0]            held;
  logic [NumPorts-1:0]            queue_ok;  // pointers, counts and hits of each queue
  logic [NumLanes-1:0]            port_ok;  // partial tables and flush
  logic [NumLanes-1:0]            slot_ok;  // slots, passes and done queue

  // SAMPLE QUEUES
  // The harness follows the counted hit through its queue: a macro row, the row read in
  // flight or a head entry. Every other valid head entry, every other row from the read to the
  // write pointer and a read in flight that is not the counted hit hold no hits.
  for (genvar p = 0; p < NumPorts; p++) begin : g_queue_held
    logic                     [    RowAw-1:0] wr_ptr;
    logic                     [    RowAw-1:0] rd_ptr;
    logic                     [      RowAw:0] rows;
    logic                                     full;
    logic                                     pending;
    logic                     [     HeadAw:0] head_count;
    logic                     [   HeadAw-1:0] head_wr;
    logic                     [   HeadAw-1:0] head_rd;
    logic                                     push;
    logic                                     bypass;
    logic                                     row_read;
    logic                                     pop;
    cb_bin_pkg::queue_entry_t                 row_data;
    cb_bin_pkg::queue_entry_t                 head_out;
    cb_bin_pkg::queue_entry_t [HeadDepth-1:0] head;
    cb_bin_pkg::queue_entry_t [     Rows-1:0] row;

    assign wr_ptr = u_binner.u_front.g_queue[p].u_queue.wr_ptr_q;
    assign rd_ptr = u_binner.u_front.g_queue[p].u_queue.rd_ptr_q;
    assign rows = u_binner.u_front.g_queue[p].u_queue.rows_q;
    assign full = u_binner.u_front.g_queue[p].u_queue.full_q;
    assign pending = u_binner.u_front.g_queue[p].u_queue.read_pending_q;
    assign head_count = u_binner.u_front.g_queue[p].u_queue.head_count_q;
    assign head_wr = u_binner.u_front.g_queue[p].u_queue.head_wr_q;
    assign head_rd = u_binner.u_front.g_queue[p].u_queue.head_rd_q;
    assign push = u_binner.u_front.g_queue[p].u_queue.push;
    assign bypass = u_binner.u_front.g_queue[p].u_queue.bypass;
    assign row_read = u_binner.u_front.g_queue[p].u_queue.row_read;
    assign pop = u_binner.u_front.g_queue[p].u_queue.pop;
    assign row_data = u_binner.u_front.g_queue[p].u_queue.row_data;
    assign head_out = u_binner.u_front.g_queue[p].u_queue.head_out_q;

    for (genvar j = 0; j < HeadDepth; j++) begin : g_head
      assign head[j] = u_binner.u_front.g_queue[p].u_queue.head_q[j];
    end
    for (genvar r = 0; r < Rows; r++) begin : g_row
      assign row[r] = u_binner.u_front.g_queue[p].u_queue.u_rows.g_behav.mem[r];
    end

    // COUNTED HIT
    logic              in_row_q;
    logic [ RowAw-1:0] row_q;
    logic              in_read_q;
    logic              in_head_q;
    logic [HeadAw-1:0] slot_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_row_q  <= 1'b0;
        row_q     <= '0;
        in_read_q <= 1'b0;
        in_head_q <= 1'b0;
        slot_q    <= '0;
      end else begin
        if (push && smp_data[p].hits != '0) begin
          if (bypass) begin
            in_head_q <= 1'b1;
            slot_q    <= head_wr;
          end else begin
            in_row_q <= 1'b1;
            row_q    <= wr_ptr;
          end
        end
        if (in_row_q && row_read && rd_ptr == row_q) begin
          in_row_q  <= 1'b0;
          in_read_q <= 1'b1;
        end
        if (in_read_q) begin
          in_read_q <= 1'b0;
          in_head_q <= 1'b1;
          slot_q    <= head_wr;
        end
        if (in_head_q && pop && head_rd == slot_q) in_head_q <= 1'b0;
      end
    end

    assign held_queue[p] = HeldW'(in_row_q) + HeldW'(in_read_q) + HeldW'(in_head_q);

    always_comb begin
      queue_ok[p] = rows <= (RowAw + 1)'(Rows) && RowAw'(wr_ptr - rd_ptr) == RowAw'(rows) &&
          full == (rows == (RowAw + 1)'(Rows)) &&
          (HeadAw + 2)'(head_count) + (HeadAw + 2)'(pending) <= (HeadAw + 2)'(HeadDepth) &&
          HeadAw'(head_wr - head_rd) == HeadAw'(head_count);
      queue_ok[p] &= head_out == head[head_rd];

      if (in_row_q) queue_ok[p] &= {1'b0, row_q - rd_ptr} < rows;
      if (in_read_q) queue_ok[p] &= pending;
      if (in_head_q) queue_ok[p] &= {1'b0, slot_q - head_rd} < head_count;

      if (pending) queue_ok[p] &= row_data.hits == QueueHitsW'(in_read_q);
      for (int j = 0; j < HeadDepth; j++) begin
        if ({1'b0, HeadAw'(j) - head_rd} < head_count) begin
          queue_ok[p] &= head[j].hits == QueueHitsW'(in_head_q && slot_q == HeadAw'(j));
        end
      end
      for (int r = 0; r < Rows; r++) begin
        if ({1'b0, RowAw'(r) - rd_ptr} < rows) begin
          queue_ok[p] &= row[r].hits == QueueHitsW'(in_row_q && row_q == RowAw'(r));
        end
      end
    end
  end

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane_held
    localparam bit CountsMasked = k == 0;

    // LANE STATE
    logic [NumPorts-1:0][1:0][ChPerPort-1:0] touched;
    logic [NumPorts-1:0][1:0] sealed;
    logic [NumPorts-1:0][1:0][HitsW-1:0] seal_hits;
    logic [NumPorts-1:0][1:0][ChPerPort-1:0][PartHitsW-1:0] table_hits;
    logic [NumPorts-1:0][1:0][PartHitsW-1:0] read_hits;

    logic [NumPorts-1:0] rd_valid;
    logic [NumPorts-1:0] rd_buf;
    logic [NumPorts-1:0][LocalW-1:0] rd_index;
    logic [NumPorts-1:0][PartHitsW-1:0] rd_hits;
    logic [NumPorts-1:0] rd_touched;
    logic [NumPorts-1:0] rd_forward;
    logic [NumPorts-1:0] wr_valid;
    logic [NumPorts-1:0] wr_buf;
    logic [NumPorts-1:0][LocalW-1:0] wr_index;
    logic [NumPorts-1:0][PartHitsW-1:0] wr_hits;
    logic [NumPorts-1:0] wr_touched;
    logic [NumPorts-1:0][PartHitsW-1:0] last_hits;
    logic [NumPorts-1:0][PartHitsW-1:0] previous_hits;

    logic flush_run;
    logic flush_buf;
    logic [ChPerPort-1:0] remaining;
    logic stage1_valid;
    logic [LocalW-1:0] flush_index;
    logic stage2_valid;
    logic [NumPorts-1:0][HitsW-1:0] stage2_hits;
    logic stage3_valid;
    logic [HitsW-1:0] stage3_hits;

    logic [1:0] list_full;
    logic list_wr;
    logic [1:0] sorted_full;
    logic low_busy;
    logic low_list;
    logic low_sorted;
    logic high_busy;
    logic high_sorted;
    logic done_full;
    logic [DoneAw:0] done_rd;
    logic [DoneAw:0] done_used;
    logic done_valid;
    cb_bin_pkg::lane_done_t done_head;
    logic [1:0][HitsW-1:0] list_hits;
    logic [1:0][HitsW-1:0] list_masked;
    logic [1:0][HitsW-1:0] sorted_hits;
    logic [1:0][HitsW-1:0] sorted_masked;
    cb_bin_pkg::lane_done_t high_rec;
    cb_bin_pkg::lane_done_t [DoneDepth-1:0] done_entry;

    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      for (genvar b = 0; b < 2; b++) begin : g_buf
        for (genvar i = 0; i < ChPerPort; i++) begin : g_entry
          assign table_hits[p][b][i] =
              u_binner.g_lane[k].u_lane.g_port[p].g_buf[b].u_table.g_behav.mem[i][PartHitsW-1:0];
        end
        assign read_hits[p][b] = u_binner.g_lane[k].u_lane.table_rd[p][b].hits;
      end
      assign rd_hits[p] = u_binner.g_lane[k].u_lane.rd_sample_q[p].hits;
      assign wr_hits[p] = u_binner.g_lane[k].u_lane.wr_sample_q[p].hits;
      assign last_hits[p] = u_binner.g_lane[k].u_lane.wr_last_q[p].hits;
      assign previous_hits[p] = u_binner.g_lane[k].u_lane.g_port[p].previous.hits;
    end

    assign touched = u_binner.g_lane[k].u_lane.touched_q;
    assign sealed = u_binner.g_lane[k].u_lane.sealed_q;
    assign seal_hits = u_binner.g_lane[k].u_lane.seal_hits_q;
    assign rd_valid = u_binner.g_lane[k].u_lane.rd_valid_q;
    assign rd_buf = u_binner.g_lane[k].u_lane.rd_buf_q;
    assign rd_index = u_binner.g_lane[k].u_lane.rd_index_q;
    assign rd_touched = u_binner.g_lane[k].u_lane.rd_touched_q;
    assign rd_forward = u_binner.g_lane[k].u_lane.rd_forward_q;
    assign wr_valid = u_binner.g_lane[k].u_lane.wr_valid_q;
    assign wr_buf = u_binner.g_lane[k].u_lane.wr_buf_q;
    assign wr_index = u_binner.g_lane[k].u_lane.wr_index_q;
    assign wr_touched = u_binner.g_lane[k].u_lane.wr_touched_q;

    assign flush_run = u_binner.g_lane[k].u_lane.flush_run_q;
    assign flush_buf = u_binner.g_lane[k].u_lane.flush_buf_q;
    assign remaining = u_binner.g_lane[k].u_lane.remaining_q;
    assign stage1_valid = u_binner.g_lane[k].u_lane.stage1_valid_q;
    assign flush_index = u_binner.g_lane[k].u_lane.flush_index_q;
    assign stage2_valid = u_binner.g_lane[k].u_lane.stage2_valid_q;
    assign stage2_hits = u_binner.g_lane[k].u_lane.stage2_hits_q;
    assign stage3_valid = u_binner.g_lane[k].u_lane.stage3_valid_q;
    assign stage3_hits = u_binner.g_lane[k].u_lane.stage3_entry_q.hits;

    assign list_full = u_binner.g_lane[k].u_lane.list_full_q;
    assign list_wr = u_binner.g_lane[k].u_lane.list_wr_q;
    assign sorted_full = u_binner.g_lane[k].u_lane.sorted_full_q;
    assign low_busy = !u_binner.g_lane[k].u_lane.low_idle;
    assign low_list = u_binner.g_lane[k].u_lane.low_list_q;
    assign low_sorted = u_binner.g_lane[k].u_lane.low_sorted_q;
    assign high_busy = !u_binner.g_lane[k].u_lane.high_idle;
    assign high_sorted = u_binner.g_lane[k].u_lane.high_sorted_q;
    assign done_full = u_binner.g_lane[k].u_lane.done_full;
    assign done_rd = u_binner.g_lane[k].u_lane.done_rd_q;
    assign done_used = u_binner.g_lane[k].u_lane.done_wr_q - done_rd;
    assign high_rec = u_binner.g_lane[k].u_lane.high_rec_q;
    assign done_valid = u_binner.g_lane[k].u_lane.done_valid_q;
    assign done_head = u_binner.g_lane[k].u_lane.done_head_q;

    for (genvar slot = 0; slot < 2; slot++) begin : g_slot
      assign list_hits[slot] = u_binner.g_lane[k].u_lane.list_slot_q[slot].hits;
      assign list_masked[slot] = u_binner.g_lane[k].u_lane.list_slot_q[slot].masked;
      assign sorted_hits[slot] = u_binner.g_lane[k].u_lane.sorted_slot_q[slot].hits;
      assign sorted_masked[slot] = u_binner.g_lane[k].u_lane.sorted_slot_q[slot].masked;
    end

    for (genvar j = 0; j < DoneDepth; j++) begin : g_done
      assign done_entry[j] = u_binner.g_lane[k].u_lane.u_done_fifo.mem[j];
    end

    // PARTIAL TABLES AND FLUSH
    // A sample in the pipeline has its entry touched and its buffer open. A second sample to
    // an entry sees it touched. The value that a sample adds to is the entry's value in the
    // cycle it writes. The flush owns a sealed buffer and reads every entry once.
    always_comb begin
      held_lane[k] = '0;
      port_ok[k]   = 1'b1;

      for (int p = 0; p < NumPorts; p++) begin
        if (rd_valid[p]) held_lane[k] += HeldW'(rd_hits[p]);
        if (wr_valid[p]) held_lane[k] += HeldW'(wr_hits[p]);

        for (int b = 0; b < 2; b++) begin
          for (int i = 0; i < ChPerPort; i++) begin
            logic counted;
            counted = touched[p][b][i];
            if (rd_valid[p] && !rd_touched[p] && rd_buf[p] == 1'(b) &&
                rd_index[p] == LocalW'(i)) begin
              counted = 1'b0;
            end
            if (wr_valid[p] && !wr_touched[p] && wr_buf[p] == 1'(b) &&
                wr_index[p] == LocalW'(i)) begin
              counted = 1'b0;
            end
            if (flush_run && flush_buf == 1'(b)) begin
              counted &= remaining[i] || (stage1_valid && flush_index == LocalW'(i));
            end
            if (counted) held_lane[k] += HeldW'(table_hits[p][b][i]);
          end

          if (CountsMasked && sealed[p][b] && !(flush_run && flush_buf == 1'(b))) begin
            held_lane[k] += HeldW'(seal_hits[p][b]);
          end
        end

        if (rd_valid[p]) begin
          port_ok[k] &= touched[p][rd_buf[p]][rd_index[p]] && !sealed[p][rd_buf[p]];
          if (!rd_touched[p]) port_ok[k] &= !rd_forward[p];
          if (wr_valid[p] && wr_buf[p] == rd_buf[p] && wr_index[p] == rd_index[p]) begin
            port_ok[k] &= rd_touched[p];
          end else if (rd_touched[p]) begin
            port_ok[k] &= (rd_forward[p] ? last_hits[p] : read_hits[p][rd_buf[p]]) ==
                table_hits[p][rd_buf[p]][rd_index[p]];
          end
        end
        if (wr_valid[p]) begin
          port_ok[k] &= touched[p][wr_buf[p]][wr_index[p]];
          if (flush_run) port_ok[k] &= wr_buf[p] != flush_buf;
          if (wr_touched[p]) begin
            port_ok[k] &= previous_hits[p] == table_hits[p][wr_buf[p]][wr_index[p]];
          end
        end
      end

      if (flush_run) begin
        for (int p = 0; p < NumPorts; p++) begin
          port_ok[k] &= sealed[p][flush_buf];
          if (stage1_valid && touched[p][flush_buf][flush_index]) begin
            port_ok[k] &= read_hits[p][flush_buf] == table_hits[p][flush_buf][flush_index];
          end
          if (stage2_valid) held_lane[k] += HeldW'(stage2_hits[p]);
        end
        if (stage3_valid) held_lane[k] += HeldW'(stage3_hits);
        held_lane[k] += HeldW'(u_binner.g_lane[k].u_lane.flush_hits_q);
        if (CountsMasked) held_lane[k] += HeldW'(u_binner.g_lane[k].u_lane.flush_masked_q);
        port_ok[k] &= !list_full[list_wr];
        if (stage1_valid) port_ok[k] &= !remaining[flush_index];
      end else begin
        port_ok[k] &= !stage1_valid && !stage2_valid && !stage3_valid;
      end
    end

    // SLOTS, PASSES AND DONE QUEUE
    // A pass owns the slot it reads from its start to its end. The slot that the low pass
    // writes is counted from the start of the pass, the slot that the high pass reads only
    // up to its start.
    always_comb begin
      logic [HeldW-1:0] held_slots;
      held_slots = '0;
      slot_ok[k] = 1'b1;

      for (int slot = 0; slot < 2; slot++) begin
        if (list_full[slot] && !(low_busy && low_list == 1'(slot))) begin
          held_slots += HeldW'(list_hits[slot]);
          if (CountsMasked) held_slots += HeldW'(list_masked[slot]);
        end
        if ((sorted_full[slot] && !(high_busy && high_sorted == 1'(slot))) ||
            (low_busy && low_sorted == 1'(slot))) begin
          held_slots += HeldW'(sorted_hits[slot]);
          if (CountsMasked) held_slots += HeldW'(sorted_masked[slot]);
        end
      end

      if (low_busy) slot_ok[k] &= list_full[low_list] && !sorted_full[low_sorted];
      if (high_busy) begin
        held_slots += HeldW'(high_rec.hits);
        if (CountsMasked) held_slots += HeldW'(high_rec.masked);
        slot_ok[k] &= sorted_full[high_sorted] && !done_full;
      end

      slot_ok[k] &= done_used <= (DoneAw + 1)'(DoneDepth);
      slot_ok[k] &= done_valid == (done_used != '0);
      slot_ok[k] &= done_head == done_entry[done_rd[DoneAw-1:0]];
      for (int j = 0; j < DoneDepth; j++) begin
        if ({1'b0, DoneAw'(j) - done_rd[DoneAw-1:0]} < done_used) begin
          held_slots += HeldW'(done_entry[j].hits);
          if (CountsMasked) held_slots += HeldW'(done_entry[j].masked);
        end
      end

      held_slot[k] = held_slots;
    end
  end

  always_comb begin
    held = '0;
    for (int p = 0; p < NumPorts; p++) held += held_queue[p];
    for (int k = 0; k < NumLanes; k++) held += held_lane[k] + held_slot[k];
  end

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // The a_ assertions are the properties. The h_ assertions are the invariants that make
  // bin_conservation inductive. bin_release proves the released side, bounded.
  always_comb begin
    if (rst_n) begin
      a_never_over_queued : assert (hits_queued <= hits_in);
      if (lanes_empty) a_queued_at_rest : assert (hits_queued == hits_in);
      a_never_over_resolved : assert (hits_out <= hits_in);
      if (binner_empty) a_conserved_at_rest : assert (hits_out == hits_in);

      h_one_counted : assert (hits_in == HitsW'(counted_taken));
      h_held : assert (HeldW'(hits_in) == HeldW'(hits_queued) + held);
      h_queues : assert (queue_ok == '1);
      h_tables : assert (port_ok == '1);
      h_slots : assert (slot_ok == '1);
    end
  end

endmodule
