// Hit ingest of one port: parity, range, timestamp and duplicate checks, and the open step.
module cb_hit_ingest
  import cb_pkg::*;
#(
    parameter int Port = 0,
    parameter int ChPerPort = ChPerPortFull
) (
    input logic            clk,
    input logic            rst_n,
          cb_hit_if.dst    hit,
          cb_timer_if.port timer,
          cb_cfg_if.unit   cfg,
          cb_stat_if.hit   stat,
          cb_ingest_if.src ing
);

  localparam int ChLocalW = $clog2(ChPerPort);
  localparam int GroupW = ChW - ChLocalW;
  localparam int DupW = TsW + AmpW;
  localparam int FifoDepth = 16;
  localparam int FifoAw = $clog2(FifoDepth);
  localparam int FifoCntW = FifoAw + 1;
  localparam int PendW = FifoCntW + 2;
  localparam logic [GroupW-1:0] PortGroup = GroupW'(Port);

  typedef struct packed {
    logic [GsnW-1:0]     gsn;
    logic [ChLocalW-1:0] channel;
    logic [AmpW-1:0]     amp;
  } entry_t;

  localparam int EntryW = $bits(entry_t);

  // a is an earlier step than b, modulo the sequence number range
  function automatic logic gsn_before(input logic [GsnW-1:0] a, input logic [GsnW-1:0] b);
    logic [GsnW-1:0] diff;
    diff = a - b;
    return diff[GsnW-1];
  endfunction

  // The step base + stamp is earlier than b, as one three-input sum
  function automatic logic stamp_before(input logic [GsnW-1:0] base, input logic [TsW-1:0] stamp,
                                        input logic [GsnW-1:0] b);
    logic [GsnW-1:0] diff;
    diff = base + GsnW'(stamp) - b;
    return diff[GsnW-1];
  endfunction

  // b is earlier than the step base + stamp
  function automatic logic before_stamp(input logic [GsnW-1:0] b, input logic [GsnW-1:0] base,
                                        input logic [TsW-1:0] stamp);
    logic [GsnW-1:0] diff;
    diff = b - base - GsnW'(stamp);
    return diff[GsnW-1];
  endfunction

  // ==========================================================================
  // CAPTURE STAGE
  // ==========================================================================
  // The window table entry and the step pointers are taken in the acceptance cycle, so every
  // later check sees the timer exactly as it was when the hit was accepted.
  logic                  accept;
  logic                  ready_q;
  logic                  s1_valid;
  hit_word_t             s1_word;
  logic                  s1_win_valid;
  logic      [ GsnW-1:0] s1_base;
  logic      [StepW-1:0] s1_last;
  logic                  s1_rt_valid;
  logic      [ GsnW-1:0] s1_rt_gsn;
  logic      [ GsnW-1:0] s1_seal;

  assign accept = hit.valid & ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_seal  <= '0;
    end else begin
      s1_valid <= accept;
      s1_seal  <= timer.seal_ptr;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_word      <= hit.data;
      s1_win_valid <= timer.win_valid[hit.data.tag];
      s1_base      <= timer.win_base_gsn[hit.data.tag];
      s1_last      <= timer.win_last_step[hit.data.tag];
      s1_rt_valid  <= timer.rt_valid;
      s1_rt_gsn    <= timer.rt_gsn;
    end
  end

  // ==========================================================================
  // FIELD AND STEP CHECKS
  // ==========================================================================
  // Every step comparison of a hit is made one cycle ahead, against each value that the open
  // step and the duplicate table can take when the hit reaches the open-step loop. The loop
  // then only selects among registered results, so its path is a few gates.
  logic                s2_valid;
  logic                s2_bad_parity;
  logic                s2_bad_range;
  logic                s2_bad_stamp;  // no window with this tag, or beyond its last step
  logic                s2_future;
  logic                s2_seal_late;  // before the timer seal of its acceptance cycle
  logic                s2_behind_prev;  // before the hit ahead of it
  logic                s2_behind_open;  // before the open step of the cycle ahead
  logic [    GsnW-1:0] s2_gsn;
  logic [    GsnW-1:0] s2_base;
  logic [    GsnW-1:0] s2_seal;
  logic [ChLocalW-1:0] s2_channel;
  logic [     TsW-1:0] s2_ts;
  logic [    AmpW-1:0] s2_amp;
  logic [    GsnW-1:0] open_gsn;
  logic [    GsnW-1:0] s1_gsn;
  logic [ChLocalW-1:0] s1_channel;

  assign s1_gsn = s1_base + GsnW'(s1_word.ts);
  assign s1_channel = s1_word.channel[ChLocalW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_seal  <= '0;
    end else begin
      s2_valid <= s1_valid;
      s2_seal  <= s1_seal;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_bad_parity  <= ^s1_word;
      s2_bad_range   <= s1_word.channel[ChW-1:ChLocalW] != PortGroup;
      s2_bad_stamp   <= !s1_win_valid || (s1_word.ts > TsW'(s1_last));
      s2_future      <= !s1_rt_valid || before_stamp(s1_rt_gsn, s1_base, s1_word.ts);
      s2_seal_late   <= stamp_before(s1_base, s1_word.ts, s1_seal);
      s2_behind_prev <= stamp_before(s1_base, s1_word.ts, s2_gsn);
      s2_behind_open <= stamp_before(s1_base, s1_word.ts, open_gsn);
      s2_gsn         <= s1_gsn;
      s2_base        <= s1_base;
      s2_channel     <= s1_channel;
      s2_ts          <= s1_word.ts;
      s2_amp         <= s1_word.amp;
    end
  end

  // ==========================================================================
  // OPEN STEP
  // ==========================================================================
  logic [GsnW-1:0] open_next;
  logic            field_ok;
  logic            late;
  logic            window_ok;  // passed checks 1 to 3
  logic            duplicate;
  logic            pass;
  logic            pass_q;

  // The open step is the hit ahead when that hit passed, else it caught up with the timer
  // seal, which the seal comparison made against a later seal already covers.
  assign field_ok = s2_valid & !s2_bad_parity & !s2_bad_range;
  assign late = s2_seal_late | (pass_q ? s2_behind_prev : s2_behind_open);
  assign window_ok = field_ok & !s2_bad_stamp & !s2_future & !late;
  assign pass = window_ok & !duplicate;

  always_comb begin
    if (pass) open_next = s2_gsn;
    else if (gsn_before(open_gsn, s2_seal)) open_next = s2_seal;
    else open_next = open_gsn;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_gsn <= '0;
      pass_q   <= 1'b0;
    end else begin
      open_gsn <= open_next;
      pass_q   <= pass;
    end
  end

  // ==========================================================================
  // DUPLICATE TABLE
  // ==========================================================================
  // The table is read and compared in the field-check cycle. A write by the hit ahead in that
  // cycle is forwarded by comparing with that hit as well.
  logic [ChPerPort-1:0] dup_seen;
  logic                 dup_window_valid;
  logic [     GsnW-1:0] dup_window;  // base step of the window the table belongs to
  logic                 new_window;
  logic [     DupW-1:0] dup_rdata;
  logic                 new_window_q;
  logic                 window_ok_q;
  logic                 s2_same_table;  // same window as the table
  logic                 s2_same_prev;  // same window as the hit ahead
  logic                 s2_seen;
  logic                 s2_equal_table;
  logic                 s2_equal_prev;
  logic                 s2_channel_prev;  // same channel as the hit ahead
  logic                 same_window;
  logic                 seen;
  logic                 equal;

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_same_table   <= dup_window_valid && (s1_base == dup_window);
      s2_same_prev    <= s1_base == s2_base;
      s2_seen         <= dup_seen[s1_channel];
      s2_equal_table  <= dup_rdata == {s1_word.ts, s1_word.amp};
      s2_equal_prev   <= {s2_ts, s2_amp} == {s1_word.ts, s1_word.amp};
      s2_channel_prev <= s2_channel == s1_channel;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_window_q <= 1'b0;
      window_ok_q  <= 1'b0;
    end else begin
      new_window_q <= new_window;
      window_ok_q  <= window_ok;
    end
  end

  // Table state as the hit ahead leaves it
  assign same_window = (window_ok_q & new_window_q) ? s2_same_prev : s2_same_table;
  assign seen = window_ok_q ? (s2_channel_prev | (!new_window_q & s2_seen)) : s2_seen;
  assign equal = (window_ok_q & s2_channel_prev) ? s2_equal_prev : s2_equal_table;
  assign new_window = !same_window;
  assign duplicate = window_ok & same_window & seen & equal;

  cb_ram_ff #(
      .Depth(ChPerPort),
      .Width(DupW)
  ) u_dup_table (
      .clk    (clk),
      .wr_en  (window_ok),
      .wr_addr(s2_channel),
      .wr_data({s2_ts, s2_amp}),
      .rd_addr(s1_channel),
      .rd_data(dup_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dup_seen         <= '0;
      dup_window_valid <= 1'b0;
      dup_window       <= '0;
    end else if (window_ok) begin
      if (new_window) begin
        dup_seen         <= '0;
        dup_window_valid <= 1'b1;
        dup_window       <= s2_base;
      end
      dup_seen[s2_channel] <= 1'b1;
    end
  end

  // ==========================================================================
  // COUNTER PULSES
  // ==========================================================================
  logic rej_parity_q;
  logic rej_range_q;
  logic rej_timestamp_q;
  logic rej_duplicate_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rej_parity_q    <= 1'b0;
      rej_range_q     <= 1'b0;
      rej_timestamp_q <= 1'b0;
      rej_duplicate_q <= 1'b0;
    end else begin
      rej_parity_q    <= s2_valid & s2_bad_parity;
      rej_range_q     <= s2_valid & !s2_bad_parity & s2_bad_range;
      rej_timestamp_q <= field_ok & (s2_bad_stamp | s2_future | late);
      rej_duplicate_q <= duplicate;
    end
  end

  assign stat.hit_accepted[Port]  = s1_valid;
  assign stat.rej_parity[Port]    = rej_parity_q;
  assign stat.rej_range[Port]     = rej_range_q;
  assign stat.rej_timestamp[Port] = rej_timestamp_q;
  assign stat.rej_duplicate[Port] = rej_duplicate_q;

  // ==========================================================================
  // OUTPUT FIFO
  // ==========================================================================
  logic   [  FifoAw-1:0] wr_ptr;
  logic   [  FifoAw-1:0] rd_ptr;
  logic   [  FifoAw-1:0] rd_after;  // entry behind the head
  logic   [FifoCntW-1:0] count;
  logic                  pop;
  entry_t                head;
  entry_t                head_next;
  entry_t                after_head;
  entry_t                tail;

  assign tail = '{gsn: s2_gsn, channel: s2_channel, amp: s2_amp};
  assign pop = ing.valid & ing.ready & (ing.gsn == ing.take_gsn);
  assign rd_after = rd_ptr + 1'b1;

  cb_ram_ff #(
      .Depth(FifoDepth),
      .Width(EntryW)
  ) u_fifo (
      .clk    (clk),
      .wr_en  (pass),
      .wr_addr(wr_ptr),
      .wr_data(tail),
      .rd_addr(rd_after),
      .rd_data(after_head)
  );

  // The head entry is kept in a register, so the step compares on both sides and the pop start
  // at a flip-flop. It follows the entry at rd_ptr, including a write into that entry.
  always_comb begin
    if (pass && (wr_ptr == (pop ? rd_after : rd_ptr))) head_next = tail;
    else if (pop) head_next = after_head;
    else head_next = head;
  end

  always_ff @(posedge clk) begin
    head <= head_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (pass) wr_ptr <= wr_ptr + 1'b1;
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      count <= count + FifoCntW'(pass) - FifoCntW'(pop);
    end
  end

  assign ing.valid = count != '0;
  assign ing.gsn = head.gsn;
  assign ing.channel = head.channel;
  assign ing.amp = head.amp;
  assign ing.open_gsn = open_gsn;

  // ==========================================================================
  // READY
  // ==========================================================================
  // Ready is registered and counts every hit in flight as if it passes, so an accepted hit
  // always finds a FIFO entry. The FIFO only fills while the conditioner seals or is stalled.
  logic [PendW-1:0] pending;

  assign pending = PendW'(count) - PendW'(pop) + PendW'(s2_valid) + PendW'(s1_valid) +
      PendW'(accept);

  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= !cfg.init_busy && (pending < PendW'(FifoDepth));
  end

  // Gated by the reset input so that no hit is taken in the first cycle of a reset
  assign hit.ready = ready_q & rst_n;

endmodule
