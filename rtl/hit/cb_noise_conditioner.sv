// Noise conditioner of one port: channel table, masking, pile-up sums and step flush.
module cb_noise_conditioner
  import cb_pkg::*;
#(
    parameter int Port = 0,
    parameter int ChPerPort = ChPerPortFull
) (
    input logic            clk,
    input logic            rst_n,
          cb_ingest_if.dst ing,
          cb_cfg_if.unit   cfg,
          cb_tbl_if.target tbl,
          cb_stat_if.hit   stat,
          cb_sample_if.src smp
);

  localparam int ChLocalW = $clog2(ChPerPort);
  localparam int ChHitsW = 11;  // survivors of one channel in one step, at most P + 1023
  localparam int BankW = ValW + ChHitsW;
  localparam int LevelW = 2 * AmpW;  // pedestal and threshold
  localparam int HistAw = $clog2(HistSteps);
  localparam int RateW = $clog2(HistSteps + 1);
  localparam int RunW = 8;
  localparam int AgeW = 16;
  localparam int TblGroupW = TblIdxW - ChLocalW;
  localparam logic [TblGroupW-1:0] TblGroup = TblGroupW'(Port);
  localparam logic [ChHitsW-1:0] HitsMax = '1;
  localparam logic [RunW-1:0] RunMax = '1;
  localparam logic [AgeW-1:0] AgeMax = '1;
  localparam int ClearDelay = 2;
  localparam int ClearDepth = 4;  // seal updates with clears waiting
  localparam int ClearCntW = $clog2(ClearDepth + 1);
  localparam int SetDepth = 4;  // seal updates with new masking settings waiting
  localparam int SetCntW = $clog2(SetDepth + 1);

  typedef enum logic [1:0] {
    SealIdle,
    SealRead,
    SealApply
  } seal_state_e;

  typedef struct packed {
    logic [6:0]  mask_on;
    logic [6:0]  mask_off;
    logic [15:0] release_steps;
    logic [7:0]  stuck_steps;
  } mask_set_t;

  typedef struct packed {
    logic [ValW-1:0]    value;
    logic [ChHitsW-1:0] hits;
  } acc_t;

  // Per bit, whether a lower bit of the vector is set. Written as a log-depth prefix OR,
  // because a borrow chain through all channels was the longest path of the port.
  function automatic logic [ChPerPort-1:0] lower_set(input logic [ChPerPort-1:0] vector);
    logic [ChPerPort-1:0] prefix;
    prefix = vector << 1;
    for (int span = 1; span < ChPerPort; span = span * 2) prefix = prefix | (prefix << span);
    return prefix;
  endfunction

  // Index of the lowest set bit; the vector must not be empty. Each index bit is an OR over
  // the isolated one-hot bit, to keep the encoder a balanced tree.
  function automatic logic [ChLocalW-1:0] lowest_set(input logic [ChPerPort-1:0] vector);
    logic [ChPerPort-1:0] onehot;
    logic [ChPerPort-1:0] select;
    logic [ ChLocalW-1:0] index;
    onehot = vector & ~lower_set(vector);
    for (int bit_idx = 0; bit_idx < ChLocalW; bit_idx++) begin
      for (int ch = 0; ch < ChPerPort; ch++) select[ch] = ((ch >> bit_idx) & 1) == 1;
      index[bit_idx] = |(onehot & select);
    end
    return index;
  endfunction

  // ==========================================================================
  // CHANNEL TABLE
  // ==========================================================================
  logic [ChPerPort-1:0] chan_enable;
  logic [ChPerPort-1:0] chan_mapped;
  logic [ ChLocalW-1:0] level_addr;
  logic [   LevelW-1:0] level_rdata;
  logic [ ChLocalW-1:0] map_addr;
  logic [      InW-1:0] map_rdata;
  logic [ ChLocalW-1:0] tbl_channel;
  logic                 tbl_hit;
  logic                 tbl_write;
  logic                 tbl_read;
  logic                 tbl_ack_q;
  logic [ TblDataW-1:0] tbl_rdata_q;
  logic                 pop;
  logic                 flush_take;
  logic [ ChLocalW-1:0] flush_channel;

  assign tbl_channel = tbl.index[ChLocalW-1:0];
  assign tbl_hit = tbl.req & !tbl_ack_q & (tbl.sel == TblChannel) &
      (tbl.index[TblIdxW-1:ChLocalW] == TblGroup);
  assign tbl_write = tbl_hit & tbl.we;

  // A table read waits for a cycle in which neither the hit path nor the flush uses the
  // read ports. Reads are only allowed while paused, so the wait is normally zero.
  assign tbl_read = tbl_hit & !tbl.we & !pop & !flush_take;
  assign level_addr = pop ? ing.channel : tbl_channel;
  assign map_addr = flush_take ? flush_channel : tbl_channel;

  cb_ram_ff #(
      .Depth(ChPerPort),
      .Width(LevelW)
  ) u_chan_level (
      .clk    (clk),
      .wr_en  (tbl_write),
      .wr_addr(tbl_channel),
      .wr_data(tbl.wdata[ChPedLsb+:LevelW]),
      .rd_addr(level_addr),
      .rd_data(level_rdata)
  );

  cb_ram_ff #(
      .Depth(ChPerPort),
      .Width(InW)
  ) u_chan_map (
      .clk    (clk),
      .wr_en  (tbl_write),
      .wr_addr(tbl_channel),
      .wr_data(tbl.wdata[ChInputLsb+:InW]),
      .rd_addr(map_addr),
      .rd_data(map_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_enable <= '0;
      chan_mapped <= '0;
      tbl_ack_q   <= 1'b0;
    end else begin
      if (tbl_write) begin
        chan_enable[tbl_channel] <= tbl.wdata[ChEnableBit];
        chan_mapped[tbl_channel] <= tbl.wdata[ChMappedBit];
      end
      tbl_ack_q <= tbl_write | tbl_read;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_read) begin
      tbl_rdata_q                   <= '0;
      tbl_rdata_q[ChPedLsb+:LevelW] <= level_rdata;
      tbl_rdata_q[ChInputLsb+:InW]  <= map_rdata;
      tbl_rdata_q[ChMappedBit]      <= chan_mapped[tbl_channel];
      tbl_rdata_q[ChEnableBit]      <= chan_enable[tbl_channel];
    end
  end

  assign tbl.ack[Port]   = tbl_ack_q;
  assign tbl.rdata[Port] = tbl_rdata_q;

  // ==========================================================================
  // SEAL CONTROL
  // ==========================================================================
  seal_state_e            seal_state;
  logic        [GsnW-1:0] cond_open;  // first step not yet sealed here
  logic        [GsnW-1:0] seal_target;
  logic                   seal_due;
  logic                   drained;
  logic                   seal_start;
  logic                   flush_active;
  logic                   pick_valid;
  logic                   h1_valid;
  logic                   h2_valid;

  // Hits of the open step are taken first; the seal starts once they have all been summed.
  assign seal_target = ing.valid ? ing.gsn : ing.open_gsn;
  assign seal_due = seal_target != cond_open;
  assign drained = !h1_valid & !h2_valid;
  assign seal_start = (seal_state == SealIdle) & seal_due & drained & !flush_active &
      !pick_valid & !cfg.init_busy;

  // Pops stop for the whole seal so the next step's hits see the updated masks. The ingest
  // compares the head's step with take_gsn itself, so ready does not depend on ing.gsn, whose
  // early change at the fast corner leaves no room for the compare between the two ports.
  assign ing.ready = seal_state == SealIdle;
  assign ing.take_gsn = cond_open;
  assign pop = ing.valid & ing.ready & (ing.gsn == cond_open);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seal_state <= SealIdle;
      cond_open  <= '0;
    end else begin
      unique case (seal_state)
        SealIdle: if (seal_start) seal_state <= SealRead;
        SealRead: seal_state <= SealApply;
        SealApply: begin
          seal_state <= SealIdle;
          cond_open  <= cond_open + 1'b1;
        end
        default:  seal_state <= SealIdle;
      endcase
    end
  end

  // ==========================================================================
  // HIT PIPELINE
  // ==========================================================================
  logic [ChPerPort-1:0] auto_mask;
  logic [ChPerPort-1:0] stuck_mask;
  logic [ ChLocalW-1:0] h1_channel;
  logic [     AmpW-1:0] h1_amp;
  logic [     AmpW-1:0] h1_pedestal;
  logic [     AmpW-1:0] h1_threshold;
  logic                 h1_blocked;
  logic [ ChLocalW-1:0] h2_channel;
  logic [     AmpW-1:0] h2_amp;
  logic [     ValW-1:0] h2_eff;
  logic                 h2_above;
  logic                 h2_blocked;
  logic                 survivor;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h1_valid <= 1'b0;
      h2_valid <= 1'b0;
    end else begin
      h1_valid <= pop;
      h2_valid <= h1_valid;
    end
  end

  // Table and mask lookup
  always_ff @(posedge clk) begin
    if (pop) begin
      h1_channel <= ing.channel;
      h1_amp <= ing.amp;
      h1_pedestal <= level_rdata[ChPedLsb+:AmpW];
      h1_threshold <= level_rdata[ChThrLsb+:AmpW];
      h1_blocked   <= !chan_enable[ing.channel] | !chan_mapped[ing.channel] |
          auto_mask[ing.channel] | stuck_mask[ing.channel];
    end
  end

  // Pedestal and threshold
  always_ff @(posedge clk) begin
    if (h1_valid) begin
      h2_channel <= h1_channel;
      h2_amp     <= h1_amp;
      h2_eff     <= (h1_amp > h1_pedestal) ? h1_amp - h1_pedestal : '0;
      h2_above   <= (h1_amp > h1_pedestal) && ((h1_amp - h1_pedestal) > h1_threshold);
      h2_blocked <= h1_blocked;
    end
  end

  assign survivor = h2_valid & !h2_blocked & h2_above;

  // Counter pulses
  logic rej_threshold_q;
  logic masked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rej_threshold_q <= 1'b0;
      masked_q        <= 1'b0;
    end else begin
      rej_threshold_q <= h2_valid & !h2_blocked & !h2_above;
      masked_q        <= h2_valid & h2_blocked;
    end
  end

  assign stat.rej_threshold[Port] = rej_threshold_q;
  assign stat.masked[Port] = masked_q;

  // ==========================================================================
  // STEP ACCUMULATORS
  // ==========================================================================
  logic                            cur_bank;
  logic [      1:0][ChPerPort-1:0] touched;
  logic [HitsW-1:0]                masked_count;
  acc_t                            acc_rdata    [2];
  acc_t                            acc_old;
  acc_t                            acc_new;
  acc_t                            flush_rdata;
  logic [   ValW:0]                value_sum;

  assign acc_old = acc_rdata[cur_bank];
  assign flush_rdata = acc_rdata[!cur_bank];
  assign value_sum = {1'b0, acc_old.value} + {1'b0, h2_eff};

  always_comb begin
    if (!touched[cur_bank][h2_channel]) begin
      acc_new = '{value: h2_eff, hits: ChHitsW'(1)};
    end else begin
      acc_new.value = value_sum[ValW] ? '1 : value_sum[ValW-1:0];
      acc_new.hits  = (acc_old.hits == HitsMax) ? HitsMax : acc_old.hits + 1'b1;
    end
  end

  // One bank sums the open step while the other is flushed.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    cb_ram_ff #(
        .Depth(ChPerPort),
        .Width(BankW)
    ) u_acc (
        .clk    (clk),
        .wr_en  (survivor && (cur_bank == 1'(b))),
        .wr_addr(h2_channel),
        .wr_data(acc_new),
        .rd_addr((cur_bank == 1'(b)) ? h2_channel : flush_channel),
        .rd_data(acc_rdata[b])
    );
  end

  // ==========================================================================
  // STEP ACTIVITY
  // ==========================================================================
  logic [ChPerPort-1:0] occupied;  // a hit above threshold, masked or not
  logic [ChPerPort-1:0] had_hit;
  logic [ChPerPort-1:0] same_amp;  // first amplitude equals that of the last step with a hit
  logic [     AmpW-1:0] first_amp;

  cb_ram_ff #(
      .Depth(ChPerPort),
      .Width(AmpW)
  ) u_first_amp (
      .clk    (clk),
      .wr_en  (h2_valid && !had_hit[h2_channel]),
      .wr_addr(h2_channel),
      .wr_data(h2_amp),
      .rd_addr(h2_channel),
      .rd_data(first_amp)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      had_hit  <= '0;
      same_amp <= '0;
    end else if (seal_state == SealApply) begin
      occupied <= '0;
      had_hit  <= '0;
    end else if (h2_valid) begin
      if (h2_above) occupied[h2_channel] <= 1'b1;
      if (!had_hit[h2_channel]) begin
        had_hit[h2_channel]  <= 1'b1;
        same_amp[h2_channel] <= first_amp == h2_amp;
      end
    end
  end

  // ==========================================================================
  // OCCUPANCY HISTORY
  // ==========================================================================
  logic                 hist_en;
  logic                 hist_we;
  logic [   HistAw-1:0] hist_addr;
  logic [ChPerPort-1:0] hist_wdata;
  logic [ChPerPort-1:0] hist_rdata;
  logic [ChPerPort-1:0] hist_old;
  logic [   HistAw-1:0] init_addr;

  // The history is cleared during init; GSN mod 64 selects the row of a step.
  assign hist_en = cfg.init_busy | seal_start | (seal_state == SealApply);
  assign hist_we = cfg.init_busy | (seal_state == SealApply);
  assign hist_addr = cfg.init_busy ? init_addr : cond_open[HistAw-1:0];
  assign hist_wdata = cfg.init_busy ? '0 : occupied;

  cb_ram_1p #(
      .Depth(HistSteps),
      .Width(ChPerPort)
  ) u_history (
      .clk  (clk),
      .en   (hist_en),
      .we   (hist_we),
      .addr (hist_addr),
      .wdata(hist_wdata),
      .rdata(hist_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) init_addr <= '0;
    else if (cfg.init_busy) init_addr <= init_addr + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (seal_state == SealRead) hist_old <= hist_rdata;
  end

  // ==========================================================================
  // RATE, AUTO MASK AND STUCK UPDATE
  // ==========================================================================
  logic [ChPerPort-1:0][RateW-1:0] rate;
  logic [ChPerPort-1:0][ AgeW-1:0] mask_age;  // seal updates since the channel was masked
  logic [ChPerPort-1:0][ RunW-1:0] run;
  logic [ChPerPort-1:0]            prev_had;
  logic [ChPerPort-1:0]            stuck_clear;
  logic [ChPerPort-1:0]            stuck_new;
  logic [ChPerPort-1:0]            event_pending;
  logic                            stuck_event_q;
  logic [ChPerPort-1:0][RateW-1:0] rate_next;
  logic [ChPerPort-1:0][ AgeW-1:0] age_next;
  logic [ChPerPort-1:0][ RunW-1:0] run_next;
  logic                            apply;

  logic                            mask_enable;
  logic                            stuck_enable;
  logic [ChPerPort-1:0]            clear_now;

  assign apply = seal_state == SealApply;
  assign stuck_clear = cfg.stuck_clear[Port*ChPerPort+:ChPerPort];

  // ==========================================================================
  // SOFTWARE STUCK CLEARS
  // ==========================================================================
  // A clear belongs to the first seal of the port in a cycle after its APB write, whenever
  // this conditioner gets to that seal update. The pulse comes one cycle after the write and
  // the open step from ingest trails the seal events by three cycles, so the pulse is delayed
  // two cycles and then tagged with the open step it meets. Clears with one tag are merged.
  logic [ClearDelay-1:0][ChPerPort-1:0] clear_delay;
  logic [ ChPerPort-1:0]                clear_in;
  logic [ ChPerPort-1:0]                clear_head;
  logic [      GsnW-1:0]                clear_head_gsn;
  logic [ ClearCntW-1:0]                clear_count;
  logic                                 clear_merge;
  logic                                 clear_pop;
  // Only the settings queue compares a change against its newest entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ ChPerPort-1:0]                clear_newest;
  /* verilator lint_on UNUSEDSIGNAL */

  assign clear_in  = clear_delay[ClearDelay-1];
  assign clear_now = clear_pop ? clear_head : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) clear_delay <= '0;
    else clear_delay <= {clear_delay[ClearDelay-2:0], stuck_clear};
  end

  cb_tagged_queue #(
      .Depth  (ClearDepth),
      .Width  (ChPerPort),
      .MergeOr(1'b1)
  ) u_clear_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (clear_in != '0),
      .push_data(clear_in),
      .open_gsn (ing.open_gsn),
      .apply    (apply),
      .cond_open(cond_open),
      .pop      (clear_pop),
      .merge    (clear_merge),
      .count    (clear_count),
      .head     (clear_head),
      .head_gsn (clear_head_gsn),
      .newest   (clear_newest)
  );

  // ==========================================================================
  // MASKING SETTINGS
  // ==========================================================================
  // An update takes MASK_CFG and RELEASE_STEPS as they were when the port sealed its step, not
  // when this conditioner applies it. A change is tagged like a stuck clear, with the open step
  // it meets after the same two-cycle delay, and the update of that step takes it over. A change
  // with the tag of the newest entry replaces its values, and with every entry taken the newest
  // one takes the change and its later tag.
  mask_set_t               set_delay [2];
  mask_set_t               set_in;
  mask_set_t               set_head;
  mask_set_t               set_last;
  mask_set_t               set_newest;
  mask_set_t               set_used;  // settings of the last applied update
  mask_set_t               upd_set;
  logic      [   GsnW-1:0] set_head_gsn;
  logic      [SetCntW-1:0] set_count;
  logic                    set_change;
  logic                    set_merge;
  logic                    set_pop;

  assign set_in = set_delay[1];
  assign set_newest = (set_count != '0) ? set_last : set_used;
  assign set_change = set_in != set_newest;
  assign upd_set = set_pop ? set_head : set_used;

  cb_tagged_queue #(
      .Depth(SetDepth),
      .Width($bits(mask_set_t))
  ) u_set_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (set_change),
      .push_data(set_in),
      .open_gsn (ing.open_gsn),
      .apply    (apply),
      .cond_open(cond_open),
      .pop      (set_pop),
      .merge    (set_merge),
      .count    (set_count),
      .head     (set_head),
      .head_gsn (set_head_gsn),
      .newest   (set_last)
  );

  // The used settings reset to zero, so settings other than zero are queued for the update of
  // step 0 in the first cycles after reset, while the history is still being cleared.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_delay[0] <= '0;
      set_delay[1] <= '0;
      set_used     <= '0;
    end else begin
      set_delay[0] <= '{
          mask_on: cfg.glob.mask_on,
          mask_off: cfg.glob.mask_off,
          release_steps: cfg.glob.release_steps,
          stuck_steps: cfg.glob.stuck_steps
      };
      set_delay[1] <= set_delay[0];
      if (apply) set_used <= upd_set;
    end
  end

  // A zero MASK_ON or STUCK_STEPS turns that detector off
  assign mask_enable  = upd_set.mask_on != '0;
  assign stuck_enable = upd_set.stuck_steps != '0;

  always_comb begin
    for (int ch = 0; ch < ChPerPort; ch++) begin
      rate_next[ch] = rate[ch] + RateW'(occupied[ch]) - RateW'(hist_old[ch]);
      age_next[ch]  = (mask_age[ch] == AgeMax) ? AgeMax : mask_age[ch] + 1'b1;
      if (had_hit[ch] && prev_had[ch] && same_amp[ch]) begin
        run_next[ch] = (run[ch] == RunMax) ? RunMax : run[ch] + 1'b1;
      end else begin
        run_next[ch] = RunW'(had_hit[ch]);
      end
      stuck_new[ch] = apply && !stuck_mask[ch] && !clear_now[ch] && stuck_enable &&
          (run_next[ch] >= upd_set.stuck_steps);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate       <= '0;
      mask_age   <= '0;
      auto_mask  <= '0;
      run        <= '0;
      prev_had   <= '0;
      stuck_mask <= '0;
    end else begin
      for (int ch = 0; ch < ChPerPort; ch++) begin
        if (apply) begin
          rate[ch]     <= rate_next[ch];
          prev_had[ch] <= had_hit[ch];
          run[ch]      <= run_next[ch];
          if (auto_mask[ch]) begin
            mask_age[ch] <= age_next[ch];
            if (rate_next[ch] <= RateW'(upd_set.mask_off) &&
                age_next[ch] >= upd_set.release_steps) begin
              auto_mask[ch] <= 1'b0;
            end
          end else if (mask_enable && rate_next[ch] >= RateW'(upd_set.mask_on)) begin
            auto_mask[ch] <= 1'b1;
            mask_age[ch]  <= '0;
          end
          if (stuck_new[ch]) stuck_mask[ch] <= 1'b1;

          // Software clear
          if (clear_now[ch]) begin
            stuck_mask[ch] <= 1'b0;
            run[ch]        <= '0;
            prev_had[ch]   <= 1'b0;
          end
        end
      end
    end
  end

  // Stuck events are reported one channel per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_pending <= '0;
      stuck_event_q <= 1'b0;
    end else begin
      event_pending <= (event_pending & lower_set(event_pending)) | stuck_new;
      stuck_event_q <= event_pending != '0;
    end
  end

  assign stat.stuck_event[Port] = stuck_event_q;
  assign stat.mask_state[Port]  = auto_mask;
  assign stat.stuck_state[Port] = stuck_mask;

  // ==========================================================================
  // BANK SWAP
  // ==========================================================================
  logic [ GsnW-1:0] flush_gsn;
  logic [HitsW-1:0] flush_masked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_bank     <= 1'b0;
      masked_count <= '0;
      flush_gsn    <= '0;
      flush_masked <= '0;
    end else if (seal_start) begin
      cur_bank     <= !cur_bank;
      masked_count <= '0;
      flush_gsn    <= cond_open;
      flush_masked <= masked_count;
    end else if (h2_valid && h2_blocked) begin
      masked_count <= masked_count + 1'b1;
    end
  end

  // ==========================================================================
  // FLUSH
  // ==========================================================================
  // The channel is picked one cycle before its sum is read, so the priority encoder and the
  // bank read sit in separate cycles.
  logic                   pick_seal;
  logic    [ChLocalW-1:0] pick_channel;
  logic                   pick_next;
  logic                   flush_more;
  logic                   smp_valid_q;
  sample_t                smp_data_q;
  logic                   smp_load;

  assign flush_more = touched[!cur_bank] != '0;
  assign smp_load = pick_valid & (!smp_valid_q | smp.ready);
  assign pick_next = flush_active & (!pick_valid | smp_load);
  assign flush_take = smp_load & !pick_seal;
  assign flush_channel = pick_channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touched      <= '0;
      flush_active <= 1'b0;
      pick_valid   <= 1'b0;
      pick_seal    <= 1'b0;
      pick_channel <= '0;
      smp_valid_q  <= 1'b0;
    end else begin
      if (survivor) touched[cur_bank][h2_channel] <= 1'b1;

      // Pick the next touched channel, then the seal token
      if (seal_start) begin
        flush_active <= 1'b1;
      end else if (pick_next) begin
        pick_valid <= 1'b1;
        if (flush_more) begin
          pick_seal <= 1'b0;
          pick_channel <= lowest_set(touched[!cur_bank]);
          touched[!cur_bank] <= touched[!cur_bank] & lower_set(touched[!cur_bank]);
        end else begin
          pick_seal    <= 1'b1;
          flush_active <= 1'b0;
        end
      end else if (smp_load) begin
        pick_valid <= 1'b0;
      end

      if (smp_load) smp_valid_q <= 1'b1;
      else if (smp.ready) smp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (smp_load) begin
      if (!pick_seal) begin
        smp_data_q <= '{
            kind: SmpData,
            gsn: flush_gsn,
            input_idx: map_rdata,
            value: flush_rdata.value,
            hits: HitsW'(flush_rdata.hits)
        };
      end else begin
        smp_data_q <= '{
            kind: SmpSeal,
            gsn: flush_gsn,
            input_idx: '0,
            value: '0,
            hits: flush_masked
        };
      end
    end
  end

  assign smp.valid = smp_valid_q;
  assign smp.data  = smp_data_q;


endmodule
