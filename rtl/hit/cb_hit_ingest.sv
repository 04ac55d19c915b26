// Hit ingest of one port: parity, range, timestamp and duplicate checks, and the open step.
module cb_hit_ingest
  import cb_pkg::*;
#(
    parameter int Port = 0,
    parameter int ChPerPort = ChPerPortFull
) (
    input  logic            clk,
    input  logic            rst_n,
           cb_hit_if.dst    hit,
           cb_timer_if.port timer,
           cb_cfg_if.unit   cfg,
           cb_stat_if.hit   stat,
           cb_ingest_if.src ing,
    output logic            idle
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
  // FIELD CHECKS
  // ==========================================================================
  logic                s2_valid;
  logic                s2_bad_parity;
  logic                s2_bad_range;
  logic                s2_bad_stamp;  // no window with this tag, or beyond its last step
  logic [    GsnW-1:0] s2_gsn;
  logic [    GsnW-1:0] s2_base;
  logic                s2_rt_valid;
  logic [    GsnW-1:0] s2_rt_gsn;
  logic [    GsnW-1:0] s2_seal;
  logic [ChLocalW-1:0] s2_channel;
  logic [     TsW-1:0] s2_ts;
  logic [    AmpW-1:0] s2_amp;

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
      s2_bad_parity <= ^s1_word;
      s2_bad_range  <= s1_word.channel[ChW-1:ChLocalW] != PortGroup;
      s2_bad_stamp  <= !s1_win_valid || (s1_word.ts > TsW'(s1_last));
      s2_gsn        <= s1_base + GsnW'(s1_word.ts);
      s2_base       <= s1_base;
      s2_rt_valid   <= s1_rt_valid;
      s2_rt_gsn     <= s1_rt_gsn;
      s2_channel    <= s1_word.channel[ChLocalW-1:0];
      s2_ts         <= s1_word.ts;
      s2_amp        <= s1_word.amp;
    end
  end

  // ==========================================================================
  // STEP CHECKS AND OPEN STEP
  // ==========================================================================
  logic [GsnW-1:0] open_gsn;
  logic [GsnW-1:0] open_next;
  logic            field_ok;
  logic            future;
  logic            late;
  logic            window_ok;  // passed checks 1 to 3
  logic            duplicate;
  logic            pass;

  // The three step comparisons run in parallel to keep the open-step loop short.
  assign field_ok = s2_valid & !s2_bad_parity & !s2_bad_range;
  assign future = !s2_rt_valid | gsn_before(s2_rt_gsn, s2_gsn);
  assign late = gsn_before(s2_gsn, open_gsn) | gsn_before(s2_gsn, s2_seal);
  assign window_ok = field_ok & !s2_bad_stamp & !future & !late;
  assign pass = window_ok & !duplicate;

  always_comb begin
    if (pass) open_next = s2_gsn;
    else if (gsn_before(open_gsn, s2_seal)) open_next = s2_seal;
    else open_next = open_gsn;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) open_gsn <= '0;
    else open_gsn <= open_next;
  end

  // ==========================================================================
  // DUPLICATE TABLE
  // ==========================================================================
  logic [ChPerPort-1:0] dup_seen;
  logic                 dup_window_valid;
  logic [     GsnW-1:0] dup_window;  // base step of the window the table belongs to
  logic                 new_window;
  logic [     DupW-1:0] dup_rdata;

  assign new_window = !dup_window_valid | (s2_base != dup_window);
  assign duplicate = window_ok & !new_window & dup_seen[s2_channel] &
      (dup_rdata == {s2_ts, s2_amp});

  cb_ram_ff #(
      .Depth(ChPerPort),
      .Width(DupW)
  ) u_dup_table (
      .clk    (clk),
      .wr_en  (window_ok),
      .wr_addr(s2_channel),
      .wr_data({s2_ts, s2_amp}),
      .rd_addr(s2_channel),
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
      rej_timestamp_q <= field_ok & (s2_bad_stamp | future | late);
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
  logic   [FifoCntW-1:0] count;
  logic                  pop;
  entry_t                head;
  entry_t                tail;

  assign tail = '{gsn: s2_gsn, channel: s2_channel, amp: s2_amp};
  assign pop  = ing.valid & ing.ready;

  cb_ram_ff #(
      .Depth(FifoDepth),
      .Width(EntryW)
  ) u_fifo (
      .clk    (clk),
      .wr_en  (pass),
      .wr_addr(wr_ptr),
      .wr_data(tail),
      .rd_addr(rd_ptr),
      .rd_data(head)
  );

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
  assign idle = !s1_valid & !s2_valid & (count == '0);

endmodule
