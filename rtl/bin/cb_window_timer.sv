// Window timer: cycle count, window and step sequence, tag table and timer seal schedule.
module cb_window_timer
  import cb_pkg::*;
  import cb_bin_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        window_start,
    input  logic             [TagW-1:0] window_tag,
    input  logic                        eos,
           cb_timer_if.timer            timer,
           cb_cfg_if.binner             cfg,
    output logic                        info_valid,    // a step ended this cycle
    output step_info_t                  info,
    output logic                        window_open,
    output logic                        win_opened,
    output logic                        win_refused
);

  localparam int NumTags = 1 << TagW;
  localparam int SealDepth = 32;
  localparam int SealAw = $clog2(SealDepth);

  // ==========================================================================
  // STATE
  // ==========================================================================
  logic       [  TimeW-1:0]            now_q;
  logic       [  TimeW-1:0]            now_prev_q;  // now_q - 1
  logic                                init_q;
  logic                                open_q;
  logic       [   TagW-1:0]            tag_q;
  fe_params_t                          fe_q;  // parameters of the open or most recent window
  logic                                fe_loaded_q;
  logic       [   GsnW-1:0]            gsn_next_q;  // GSN of the next step to start
  logic       [   GsnW-1:0]            gsn_q;  // step in progress
  logic       [  StepW-1:0]            step_q;
  logic       [  TimeW-1:0]            t_end_q;
  logic       [  TimeW-1:0]            t_last_q;  // last cycle of the step in progress
  logic                                eos_q;
  logic       [  WseqW-1:0]            wseq_next_q;
  logic       [  WseqW-1:0]            wseq_q;
  logic       [    PqW-1:0]            pq_q;
  logic       [  TimeW-1:0]            release_q;  // R of the previous step
  logic                                release_any_q;
  logic       [  TimeW-1:0]            seal_last_q;  // Tseal of the previous step, minus one
  logic                                seal_any_q;

  logic                                rt_valid_q;
  logic       [   GsnW-1:0]            rt_gsn_q;
  logic       [   GsnW-1:0]            seal_ptr_q;
  logic       [NumTags-1:0]            tag_valid_q;
  logic       [NumTags-1:0][ GsnW-1:0] tag_base_q;
  logic       [NumTags-1:0][StepW-1:0] tag_last_step_q;
  logic       [NumTags-1:0]            tag_live_q;
  logic       [NumTags-1:0]            tag_closed_q;
  logic       [NumTags-1:0][ GsnW-1:0] tag_last_gsn_q;
  logic       [NumTags-1:0]            tag_ended_q;  // closed and sealed

  // ==========================================================================
  // TIMING-SYSTEM INPUTS
  // ==========================================================================
  // The start, its tag and eos act one cycle after the pins carry them, so that the start
  // decision begins at flip-flops and the parameter queue behind it gets most of the cycle.
  logic                                start_in_q;
  logic       [   TagW-1:0]            tag_in_q;
  logic                                eos_in_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_in_q <= 1'b0;
      tag_in_q   <= '0;
      eos_in_q   <= 1'b0;
    end else begin
      start_in_q <= window_start;
      tag_in_q   <= window_tag;
      eos_in_q   <= eos;
    end
  end

  // ==========================================================================
  // WINDOW START
  // ==========================================================================
  fe_params_t                          fe_new;
  logic                                tag_live;
  logic                                accept;
  logic       [  StepW-1:0]            last_programmed;

  function automatic logic gsn_reached(input logic [GsnW-1:0] ptr, input logic [GsnW-1:0] gsn);
    logic [GsnW-1:0] diff;
    diff = ptr - gsn - 1'b1;
    return ~diff[GsnW-1];
  endfunction

  function automatic logic time_reached(input logic [TimeW-1:0] now, input logic [TimeW-1:0] t);
    logic [TimeW-1:0] diff;
    diff = now - t;
    return ~diff[TimeW-1];
  endfunction

  // The init window is rebuilt here from the cycle count instead of taking the register
  // block's init_busy, which fans out to every unit. Both cover cycles 0 to InitCycles - 1.

  // The first window after reset always takes the shadows, even if no commit is flagged.
  assign fe_new = (cfg.ws_commit_pending | ~fe_loaded_q) ? cfg.ws_fe : fe_q;

  // A closed window stays live until the timer has sealed its last step. The end flags are
  // compared on the next seal pointer and tag table and registered, so the GSN subtraction
  // stays off the path to the accept and the registered tag only selects a bit.
  assign tag_live = tag_live_q[tag_in_q] & ~tag_ended_q[tag_in_q];

  assign accept = start_in_q & ~open_q & ~cfg.ws_pause & ~init_q & ~tag_live & ~cfg.ws_pq_full;

  assign cfg.ws_accept = accept;
  assign cfg.ws_refuse = start_in_q & ~accept;
  assign win_opened = accept;
  assign win_refused = start_in_q & ~accept;

  // ==========================================================================
  // STEP BOUNDARY
  // ==========================================================================
  logic             boundary;
  logic             eos_step;
  logic             last_step;
  logic [TimeW-1:0] t_end_next_q;
  logic [TimeW-1:0] t_last_next_q;
  logic [TimeW-1:0] release_raw_q;
  logic [TimeW-1:0] release_now;

  assign last_programmed = StepW'(fe_q.length - 1'b1);
  assign boundary = open_q & (now_q == t_last_q);
  assign eos_step = eos_q | eos_in_q;
  assign last_step = (step_q == last_programmed) | eos_step;

  // The next step's end and last cycle are summed ahead from the registers of the step in
  // progress, which are stable long before its boundary.
  always_ff @(posedge clk) begin
    t_end_next_q  <= t_end_q + TimeW'(fe_q.period);
    t_last_next_q <= t_last_q + TimeW'(fe_q.period);
  end

  // The sum is taken from the step's own registers, which are stable long before its boundary.
  always_ff @(posedge clk) release_raw_q <= t_end_q + TimeW'(fe_q.release_delay);

  assign release_now = (release_any_q & ~time_reached(
      release_raw_q, release_q
  )) ? release_q : release_raw_q;

  assign info_valid = boundary;
  assign info.gsn = gsn_q;
  assign info.win_seq = wseq_q;
  assign info.step = step_q;
  assign info.last = last_step;
  assign info.eos = last_step & eos_step;
  assign info.pq_idx = pq_q;
  assign info.t_end = t_end_q;
  assign info.t_release = release_now;

  // ==========================================================================
  // SEAL SCHEDULE
  // ==========================================================================
  // Tseal(g) = max(T_end(g) + HIT_LATENCY, Tseal(g-1)). Steps whose seal is clamped to the
  // previous one join its group, so the seal pointer may advance by several steps at once.
  // The seal cycle minus one is summed in the cycle after the step starts and compared and
  // written in the cycle after that, which keeps one add in each cycle. Seals fall at least P
  // cycles after the start, so the delay is never visible.
  logic                       step_start;
  logic                       seal_add_q;
  logic                       seal_push_q;
  logic        [   TimeW-1:0] seal_t_last_q;
  logic        [ HitLatW-1:0] seal_latency_q;
  logic        [   TimeW-1:0] seal_raw_q;  // seal cycle minus one, before the clamp
  logic        [   TimeW-1:0] start_t_end;
  logic        [   TimeW-1:0] start_t_last;
  logic        [ HitLatW-1:0] start_latency;
  logic        [   TimeW-1:0] seal_gap;
  logic                       seal_merge;
  logic        [   TimeW-1:0] seal_new;

  logic        [    SealAw:0] seal_wr_q;
  logic        [    SealAw:0] seal_rd_q;
  logic        [SealCntW-1:0] seal_tail_count_q;
  logic                       seal_empty;
  logic                       seal_pop;
  logic        [    GsnW-1:0] seal_ptr_next;
  logic                       seal_wr_en;
  logic        [  SealAw-1:0] seal_wr_addr;
  seal_group_t                seal_wr_data;
  seal_group_t                seal_head;

  assign step_start = accept | (boundary & ~last_step);
  assign start_t_end = accept ? now_q + TimeW'(fe_new.period) : t_end_next_q;
  assign start_t_last = accept ? now_prev_q + TimeW'(fe_new.period) : t_last_next_q;
  assign start_latency = accept ? fe_new.hit_latency : fe_q.hit_latency;
  assign seal_gap = seal_raw_q + ~seal_last_q;  // raw - last - 1
  assign seal_merge = seal_any_q & seal_gap[TimeW-1];
  assign seal_new = seal_merge ? seal_last_q : seal_raw_q;

  assign seal_empty = (seal_wr_q == seal_rd_q);
  assign seal_pop = ~seal_empty & time_reached(now_q, seal_head.due);
  assign seal_ptr_next = seal_pop ? seal_ptr_q + GsnW'(seal_head.count) : seal_ptr_q;

  assign seal_wr_en = seal_push_q;
  assign seal_wr_addr = seal_merge ? SealAw'(seal_wr_q - 1'b1) : seal_wr_q[SealAw-1:0];
  assign seal_wr_data.due = seal_new;
  assign seal_wr_data.count = seal_merge ? seal_tail_count_q + 1'b1 : SealCntW'(1);

  cb_ram_ff #(
      .Depth(SealDepth),
      .Width($bits(seal_group_t))
  ) u_seal_fifo (
      .clk    (clk),
      .wr_en  (seal_wr_en),
      .wr_addr(seal_wr_addr),
      .wr_data(seal_wr_data),
      .rd_addr(seal_rd_q[SealAw-1:0]),
      .rd_data(seal_head)
  );

  always_ff @(posedge clk) begin
    if (step_start) begin
      seal_t_last_q  <= start_t_last;
      seal_latency_q <= start_latency;
    end
    if (seal_add_q) seal_raw_q <= seal_t_last_q + TimeW'(seal_latency_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seal_wr_q         <= '0;
      seal_rd_q         <= '0;
      seal_tail_count_q <= '0;
      seal_last_q       <= '0;
      seal_any_q        <= 1'b0;
      seal_ptr_q        <= '0;
      seal_add_q        <= 1'b0;
      seal_push_q       <= 1'b0;
    end else begin
      seal_add_q  <= step_start;
      seal_push_q <= seal_add_q;
      seal_ptr_q  <= seal_ptr_next;
      if (seal_push_q) begin
        if (!seal_merge) seal_wr_q <= seal_wr_q + 1'b1;
        seal_tail_count_q <= seal_wr_data.count;
        seal_last_q       <= seal_new;
        seal_any_q        <= 1'b1;
      end
      if (seal_pop) seal_rd_q <= seal_rd_q + 1'b1;
    end
  end

  // ==========================================================================
  // WINDOW AND STEP REGISTERS
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q         <= '0;
      now_prev_q    <= '1;
      init_q        <= 1'b1;
      open_q        <= 1'b0;
      tag_q         <= '0;
      fe_q          <= '0;
      fe_loaded_q   <= 1'b0;
      gsn_next_q    <= '0;
      gsn_q         <= '0;
      step_q        <= '0;
      t_end_q       <= '0;
      t_last_q      <= '0;
      eos_q         <= 1'b0;
      wseq_next_q   <= '0;
      wseq_q        <= '0;
      pq_q          <= '0;
      release_q     <= '0;
      release_any_q <= 1'b0;
      rt_valid_q    <= 1'b0;
      rt_gsn_q      <= '0;
    end else begin
      now_q      <= now_q + 1'b1;
      now_prev_q <= now_q;
      if (now_q == TimeW'(InitCycles - 1)) init_q <= 1'b0;

      if (accept) begin
        open_q      <= 1'b1;
        tag_q       <= tag_in_q;
        fe_q        <= fe_new;
        fe_loaded_q <= 1'b1;
        gsn_q       <= gsn_next_q;
        gsn_next_q  <= gsn_next_q + 1'b1;
        step_q      <= '0;
        t_end_q     <= start_t_end;
        t_last_q    <= start_t_last;
        eos_q       <= eos_in_q;
        wseq_q      <= wseq_next_q;
        wseq_next_q <= wseq_next_q + 1'b1;
        pq_q        <= cfg.ws_pq_idx;
        rt_valid_q  <= 1'b1;
        rt_gsn_q    <= gsn_next_q;
      end else if (boundary) begin
        release_q     <= release_now;
        release_any_q <= 1'b1;
        eos_q         <= 1'b0;
        if (last_step) begin
          open_q <= 1'b0;
        end else begin
          gsn_q      <= gsn_next_q;
          gsn_next_q <= gsn_next_q + 1'b1;
          step_q     <= step_q + 1'b1;
          t_end_q    <= t_end_next_q;
          t_last_q   <= t_last_next_q;
          rt_gsn_q   <= gsn_next_q;
        end
      end else if (open_q && eos_in_q) begin
        eos_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // TAG TABLE
  // ==========================================================================
  logic [NumTags-1:0]           tag_closed_next;
  logic [NumTags-1:0][GsnW-1:0] tag_last_gsn_next;

  // Next closed flags and last GSNs
  always_comb begin
    tag_closed_next   = tag_closed_q;
    tag_last_gsn_next = tag_last_gsn_q;
    if (accept) begin
      tag_closed_next[tag_in_q] = 1'b0;
    end else if (boundary && last_step) begin
      tag_closed_next[tag_q]   = 1'b1;
      tag_last_gsn_next[tag_q] = gsn_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_q     <= '0;
      tag_base_q      <= '0;
      tag_last_step_q <= '0;
      tag_live_q      <= '0;
      tag_closed_q    <= '0;
      tag_last_gsn_q  <= '0;
      tag_ended_q     <= '0;
    end else begin
      tag_live_q     <= tag_live_q & ~tag_ended_q;
      tag_closed_q   <= tag_closed_next;
      tag_last_gsn_q <= tag_last_gsn_next;
      for (int t = 0; t < NumTags; t++) begin
        tag_ended_q[t] <= tag_closed_next[t] & gsn_reached(seal_ptr_next, tag_last_gsn_next[t]);
      end

      if (accept) begin
        tag_valid_q[tag_in_q]     <= 1'b1;
        tag_base_q[tag_in_q]      <= gsn_next_q;
        tag_last_step_q[tag_in_q] <= StepW'(fe_new.length - 1'b1);
        tag_live_q[tag_in_q]      <= 1'b1;
      end else if (boundary && last_step) begin
        tag_last_step_q[tag_q] <= step_q;
      end
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign timer.now           = now_q;
  assign timer.rt_valid      = rt_valid_q;
  assign timer.rt_gsn        = rt_gsn_q;
  assign timer.seal_ptr      = seal_ptr_q;
  assign timer.win_valid     = tag_valid_q;
  assign timer.win_base_gsn  = tag_base_q;
  assign timer.win_last_step = tag_last_step_q;
  assign window_open         = open_q;

endmodule
