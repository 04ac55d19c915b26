// Formal harness for hit conservation in port 0 of the small configuration.
module cb_hit_port_fv
  import cb_pkg::*;
#(
    parameter int Port = 0,
    parameter int NumPorts = 2,
    parameter int ChPerPort = 8,
    parameter int NumCores = 2,
    parameter int MaxUnsealed = 32  // steps started but not yet sealed by the timer
) (
    input logic clk,
    input logic rst_n,

    // HIT SOURCE
    input logic      hit_valid,
    input hit_word_t hit_data,

    // TIMER
    input logic                            rt_valid,
    input logic [     GsnW-1:0]            rt_gsn,
    input logic [     GsnW-1:0]            seal_ptr,
    input logic [(1<<TagW)-1:0]            win_valid,
    input logic [(1<<TagW)-1:0][ GsnW-1:0] win_base_gsn,
    input logic [(1<<TagW)-1:0][StepW-1:0] win_last_step,

    // CONFIGURATION
    input logic                               init_busy,
    input glob_cfg_t                          glob,
    input logic      [NumPorts*ChPerPort-1:0] stuck_clear,

    // TABLE HOST
    input logic                tbl_req,
    input logic                tbl_we,
    input logic [ TblIdxW-1:0] tbl_index,
    input logic [TblDataW-1:0] tbl_wdata,

    // SAMPLE SINK
    input logic smp_ready,

    // WATCHED CHANNEL
    input logic [$clog2(ChPerPort)-1:0] watch_channel
);

  localparam int NumCh = NumPorts * ChPerPort;
  localparam int NumTargets = NumPorts + NumCores;
  localparam int ChLocalW = $clog2(ChPerPort);
  localparam int BalanceW = 18;

  // A later step, modulo the sequence number range
  function automatic logic gsn_after(input logic [GsnW-1:0] a, input logic [GsnW-1:0] b);
    logic [GsnW-1:0] diff;
    diff = b - a;
    return diff[GsnW-1];
  endfunction

  // ==========================================================================
  // DEVICE UNDER TEST
  // ==========================================================================
  cb_hit_if hit ();
  cb_timer_if timer ();
  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_tbl_if #(.NumTargets(NumTargets)) tbl ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();
  cb_sample_if smp ();

  logic [TimeW-1:0] now_q;

  assign hit.valid = hit_valid;
  assign hit.data = hit_data;

  assign timer.now = now_q;
  assign timer.rt_valid = rt_valid;
  assign timer.rt_gsn = rt_gsn;
  assign timer.seal_ptr = seal_ptr;
  assign timer.win_valid = win_valid;
  assign timer.win_base_gsn = win_base_gsn;
  assign timer.win_last_step = win_last_step;

  assign cfg.init_busy = init_busy;
  assign cfg.paused = 1'b0;
  assign cfg.glob = glob;
  assign cfg.pq = '0;
  assign cfg.stuck_clear = stuck_clear;

  assign tbl.req = tbl_req;
  assign tbl.we = tbl_we;
  assign tbl.sel = TblChannel;
  assign tbl.index = tbl_index;
  assign tbl.wdata = tbl_wdata;

  assign smp.ready = smp_ready;

  cb_hit_port #(
      .Port      (Port),
      .NumPorts  (NumPorts),
      .ChPerPort (ChPerPort),
      .NumCores  (NumCores),
      .NumTargets(NumTargets)
  ) u_port (
      .clk  (clk),
      .rst_n(rst_n),
      .hit  (hit),
      .timer(timer),
      .cfg  (cfg),
      .tbl  (tbl),
      .stat (stat),
      .smp  (smp)
  );

  // ==========================================================================
  // PREVIOUS CYCLE
  // ==========================================================================
  logic                     started = 1'b0;
  logic                     past_rst_n;
  logic                     past_hit_valid;
  logic                     past_hit_ready;
  hit_word_t                past_hit_data;
  logic                     past_rt_valid;
  logic      [    GsnW-1:0] past_rt_gsn;
  logic      [    GsnW-1:0] past_seal_ptr;
  logic                     past_init_busy;
  logic                     past_tbl_req;
  logic                     past_tbl_we;
  logic      [ TblIdxW-1:0] past_tbl_index;
  logic      [TblDataW-1:0] past_tbl_wdata;
  logic                     past_tbl_ack;

  always_ff @(posedge clk) begin
    started        <= 1'b1;
    past_rst_n     <= rst_n;
    past_hit_valid <= hit.valid;
    past_hit_ready <= hit.ready;
    past_hit_data  <= hit.data;
    past_rt_valid  <= rt_valid;
    past_rt_gsn    <= rt_gsn;
    past_seal_ptr  <= seal_ptr;
    past_init_busy <= init_busy;
    past_tbl_req   <= tbl_req;
    past_tbl_we    <= tbl_we;
    past_tbl_index <= tbl_index;
    past_tbl_wdata <= tbl_wdata;
    past_tbl_ack   <= tbl.ack[Port];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // ==========================================================================
  // RESET AND INIT
  // ==========================================================================
  // Reset is held in the first cycle only. Init may last any number of cycles, which covers
  // the fixed 128.
  always_comb begin
    assume (rst_n == started);
    if (started && !past_rst_n) assume (init_busy);
    if (started && past_rst_n && !past_init_busy) assume (!init_busy);
  end

  // ==========================================================================
  // TIMER PROTOCOL
  // ==========================================================================
  logic [GsnW-1:0] unsealed;

  assign unsealed = rt_gsn + 1'b1 - seal_ptr;

  always_comb begin
    if (!rst_n || (started && !past_rst_n)) begin
      assume (!rt_valid && rt_gsn == '0 && seal_ptr == '0);
    end else begin
      if (past_rt_valid) begin
        assume (rt_valid);
        assume (rt_gsn == past_rt_gsn || rt_gsn == past_rt_gsn + 1'b1);
      end else begin
        assume (rt_gsn == '0);
      end
      if (rt_valid) begin
        assume (!gsn_after(past_seal_ptr, seal_ptr));
        assume (unsealed <= GsnW'(MaxUnsealed));
      end else begin
        assume (seal_ptr == '0);
      end
    end

    // Ingest reads the window table only at acceptance, for the tag of the hit
    if (hit_valid && win_valid[hit_data.tag]) begin
      assume (rt_valid && !gsn_after(win_base_gsn[hit_data.tag], rt_gsn));
    end
  end

  // ==========================================================================
  // HIT AND TABLE PROTOCOL
  // ==========================================================================
  // Pipeline state of the port, read by name
  logic ingest_idle;
  logic conditioner_idle;

  assign ingest_idle = !u_port.u_ingest.s1_valid & !u_port.u_ingest.s2_valid &
      (u_port.u_ingest.count == '0);
  assign conditioner_idle = !u_port.u_conditioner.h1_valid & !u_port.u_conditioner.h2_valid &
      (u_port.u_conditioner.seal_state == 2'd0) & !u_port.u_conditioner.flush_active &
      !u_port.u_conditioner.pick_valid & !smp.valid & (u_port.u_conditioner.touched == '0);

  always_comb begin
    if (started && past_rst_n) begin
      if (past_hit_valid && !past_hit_ready) assume (hit_valid && hit_data == past_hit_data);
      if (past_tbl_req && !past_tbl_ack) begin
        assume (tbl_req && tbl_we == past_tbl_we && tbl_index == past_tbl_index &&
                tbl_wdata == past_tbl_wdata);
      end
      if (past_tbl_ack) assume (!tbl_req);
    end
    if (!rst_n) assume (!tbl_req);
    if (tbl_req) assume (tbl_index[TblIdxW-1:ChLocalW] == (TblIdxW - ChLocalW)'(Port));

    // The registers refuse a channel mapped to an input that does not exist, and they accept
    // table commands only while paused, when no step is open. The conditioner reads a
    // channel's input at the flush, so a write under an open step would move its sample.
    if (tbl_req && tbl_we && tbl_wdata[ChMappedBit]) begin
      assume (tbl_wdata[ChInputLsb+:InW] < InW'(NumCh));
    end
    if (tbl_req) assume (!hit_valid && ingest_idle && conditioner_idle);
  end

  // ==========================================================================
  // PORT STATE
  // ==========================================================================
  localparam int ChHitsW = 11;  // hits of one channel in one step, as the conditioner keeps them

  logic [1:0][ChPerPort-1:0][ChHitsW-1:0] acc_hits;
  logic [1:0][ChPerPort-1:0]              touched;
  logic [ChPerPort-1:0]                   chan_mapped;
  logic [ChPerPort-1:0][InW-1:0]          chan_input;
  logic                                   cur_bank;
  logic [1:0]                             seal_state;
  logic                                   seal_start;
  logic                                   flush_active;
  logic                                   pick_valid;
  logic                                   pick_seal;
  logic [ChLocalW-1:0]                    pick_channel;
  logic [ChHitsW-1:0]                     pick_hits;
  logic                                   smp_load;
  logic [GsnW-1:0]                        flush_gsn;
  logic [HitsW-1:0]                       flush_masked;
  logic [HitsW-1:0]                       masked_count;
  logic                                   cond_pop;
  logic [ChLocalW-1:0]                    pop_channel;
  logic                                   h1_valid;
  logic [ChLocalW-1:0]                    h1_channel;
  logic                                   h2_valid;
  logic [ChLocalW-1:0]                    h2_channel;
  logic                                   flush_busy;
  logic                                   token_out;  // seal token waiting at the output
  logic                                   data_out;  // data sample waiting at the output
  logic [5:0]                             ingest_load;  // FIFO entries and hits ahead of it
  logic [2:0]                             ingest_pulses;
  logic                                   cond_pulse;
  logic                                   pulses;

  // Hits are the low bits of an accumulator word
  for (genvar ch = 0; ch < ChPerPort; ch++) begin : g_acc
    assign acc_hits[0][ch] = u_port.u_conditioner.g_bank[0].u_acc.mem[ch][ChHitsW-1:0];
    assign acc_hits[1][ch] = u_port.u_conditioner.g_bank[1].u_acc.mem[ch][ChHitsW-1:0];
  end

  assign touched = u_port.u_conditioner.touched;
  assign chan_mapped = u_port.u_conditioner.chan_mapped;
  assign chan_input = u_port.u_conditioner.u_chan_map.mem;
  assign cur_bank = u_port.u_conditioner.cur_bank;
  assign seal_state = u_port.u_conditioner.seal_state;
  assign seal_start = u_port.u_conditioner.seal_start;
  assign flush_active = u_port.u_conditioner.flush_active;
  assign pick_valid = u_port.u_conditioner.pick_valid;
  assign pick_seal = u_port.u_conditioner.pick_seal;
  assign pick_channel = u_port.u_conditioner.pick_channel;
  assign pick_hits = acc_hits[!cur_bank][pick_channel];
  assign smp_load = u_port.u_conditioner.smp_load;
  assign flush_gsn = u_port.u_conditioner.flush_gsn;
  assign flush_masked = u_port.u_conditioner.flush_masked;
  assign masked_count = u_port.u_conditioner.masked_count;
  assign cond_pop = u_port.u_conditioner.pop;
  assign pop_channel = u_port.u_conditioner.ing.channel;
  assign h1_valid = u_port.u_conditioner.h1_valid;
  assign h1_channel = u_port.u_conditioner.h1_channel;
  assign h2_valid = u_port.u_conditioner.h2_valid;
  assign h2_channel = u_port.u_conditioner.h2_channel;
  assign flush_busy = flush_active | pick_valid;
  assign token_out = smp.valid & (smp.data.kind == SmpSeal);
  assign data_out = smp.valid & (smp.data.kind == SmpData);

  assign ingest_load = 6'(u_port.u_ingest.count) + 6'(u_port.u_ingest.s1_valid) +
      6'(u_port.u_ingest.s2_valid);
  assign ingest_pulses = 3'(stat.rej_parity[Port]) + 3'(stat.rej_range[Port]) +
      3'(stat.rej_timestamp[Port]) + 3'(stat.rej_duplicate[Port]);
  assign cond_pulse = stat.rej_threshold[Port] | stat.masked[Port];
  assign pulses = (ingest_pulses != '0) | cond_pulse;

  // ==========================================================================
  // CONSERVATION
  // ==========================================================================
  // The balance is kept in two parts that meet where the conditioner takes a hit from the
  // ingest FIFO. The conditioner part is kept for one channel, picked freely and then held,
  // because an invariant summed over all channels did not close within ten minutes. Every
  // channel can be picked, so the parts add up to the whole port.
  logic                       accept;
  logic                       both_pulses;  // threshold and masked pulse together
  logic                       watch_pop;
  logic                       watch_resolved;
  logic        [   HitsW-1:0] watch_sampled;
  logic        [ChLocalW-1:0] pulse_channel;  // channel of the conditioner's pulse
  logic        [ChLocalW-1:0] sample_channel;  // channel of the data sample at the output
  logic signed [BalanceW-1:0] ingest_outstanding;  // accepted minus rejected and taken
  logic signed [BalanceW-1:0] watch_outstanding;  // taken minus resolved, watched channel
  logic                       port_idle;
  logic                       idle_before;
  logic        [BalanceW-1:0] ingest_held;
  logic        [BalanceW-1:0] watch_held;

  assign accept = hit.valid & hit.ready;
  assign both_pulses = stat.rej_threshold[Port] & stat.masked[Port];
  assign watch_pop = cond_pop & (pop_channel == watch_channel);
  assign watch_resolved = cond_pulse & (pulse_channel == watch_channel);
  assign watch_sampled = (smp.ready && data_out && sample_channel == watch_channel) ?
      smp.data.hits : '0;
  assign port_idle = ingest_idle & conditioner_idle;

  always_ff @(posedge clk) begin
    pulse_channel <= h2_channel;
    if (smp_load && !pick_seal) sample_channel <= pick_channel;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ingest_outstanding <= '0;
      watch_outstanding  <= '0;
      idle_before        <= 1'b0;
    end else begin
      ingest_outstanding <= ingest_outstanding + BalanceW'(accept) - BalanceW'(ingest_pulses) -
          BalanceW'(cond_pop);
      watch_outstanding <= watch_outstanding + BalanceW'(watch_pop) -
          BalanceW'(watch_resolved) - BalanceW'(watch_sampled);
      idle_before <= port_idle;
    end
  end

  assign ingest_held = BalanceW'(ingest_load) + BalanceW'(ingest_pulses);

  always_comb begin
    watch_held = BalanceW'(h1_valid && h1_channel == watch_channel) +
        BalanceW'(h2_valid && h2_channel == watch_channel) + BalanceW'(watch_resolved);
    if (touched[0][watch_channel]) watch_held = watch_held + BalanceW'(acc_hits[0][watch_channel]);
    if (touched[1][watch_channel]) watch_held = watch_held + BalanceW'(acc_hits[1][watch_channel]);
    if (pick_valid && !pick_seal && pick_channel == watch_channel) begin
      watch_held = watch_held + BalanceW'(pick_hits);
    end
    if (data_out && sample_channel == watch_channel) begin
      watch_held = watch_held + BalanceW'(smp.data.hits);
    end
  end

  logic [ChLocalW-1:0] past_watch_channel;

  always_ff @(posedge clk) past_watch_channel <= watch_channel;

  always_comb begin
    if (started) assume (watch_channel == past_watch_channel);
  end

  // ==========================================================================
  // SAMPLE STREAM
  // ==========================================================================
  // The binner proof assumes these of every port. A masked hit belongs to the step that the
  // conditioner has open when it is counted, and that step's seal token carries it. The flush
  // of a step can overlap the next step's hits, so counts are kept for four steps.
  localparam int StepSlots = 4;

  logic                                  smp_take;
  logic                                  seal_take;
  logic                                  past_smp_valid;
  logic                                  past_smp_ready;
  sample_t                               past_smp_data;
  logic    [     GsnW-1:0]               next_seal;
  logic    [     GsnW-1:0]               cond_open;
  logic    [StepSlots-1:0][BalanceW-1:0] masked_step;
  logic    [     GsnW-1:0]               steps_ahead;

  assign smp_take = smp.valid & smp.ready;
  assign seal_take = smp_take & (smp.data.kind == SmpSeal);
  assign cond_open = u_port.u_conditioner.cond_open;
  assign steps_ahead = cond_open - next_seal;

  always_ff @(posedge clk) begin
    past_smp_valid <= smp.valid;
    past_smp_ready <= smp.ready;
    past_smp_data  <= smp.data;
    if (!rst_n) begin
      next_seal   <= '0;
      masked_step <= '0;
    end else begin
      if (seal_take) begin
        next_seal <= next_seal + 1'b1;
        masked_step[next_seal[1:0]] <= '0;
      end
      if (stat.masked[Port]) begin
        masked_step[cond_open[1:0]] <= masked_step[cond_open[1:0]] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // STEP LIMIT
  // ==========================================================================
  // A hit arrives from the start of its step up to the step's timer seal, at most
  // STEP_PERIOD + HIT_LATENCY = 2046 cycles, so a step brings at most 2046 hits to the port.
  // The free timer does not keep this, so the limit is assumed on the hits that the
  // conditioner takes in its open step. Past it a channel's sum saturates at 2047 hits.
  localparam int StepHitsMax = 2046;

  logic [               11:0] step_pops;
  logic [ChPerPort-1:0][11:0] channel_pops;

  always_ff @(posedge clk) begin
    if (!rst_n || seal_start) begin
      step_pops    <= '0;
      channel_pops <= '0;
    end else if (cond_pop) begin
      step_pops <= step_pops + 1'b1;
      channel_pops[pop_channel] <= channel_pops[pop_channel] + 1'b1;
    end
  end

  always_comb assume (step_pops <= 12'(StepHitsMax));

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // The a_ assertions are the properties, the h_ assertions the invariants that make them
  // inductive.
  always_comb begin
    if (rst_n) begin
      a_never_over_resolved : assert (ingest_outstanding >= 0 && watch_outstanding >= 0);
      if (port_idle && idle_before) begin
        a_conserved_at_rest : assert (ingest_outstanding == 0 && watch_outstanding == 0);
      end
      if (started && past_rst_n && past_smp_valid && !past_smp_ready) begin
        a_sample_held : assert (smp.valid && smp.data == past_smp_data);
      end
      if (smp.valid) a_sample_of_open_step : assert (smp.data.gsn == next_seal);
      if (smp.valid && smp.data.kind == SmpData) begin
        a_sample_input : assert (smp.data.hits != '0 && smp.data.input_idx < InW'(NumCh));
      end
      if (seal_take) begin
        a_seal_carries_masked : assert (BalanceW'(smp.data.hits) == masked_step[next_seal[1:0]]);
      end
      a_seal_lag :
      assert (steps_ahead < GsnW'(StepSlots) &&
                           !(seal_take && stat.masked[Port] && cond_open[1:0] == next_seal[1:0]));
    end
  end

  // HIT BALANCE
  always_comb begin
    if (rst_n) begin
      h_ingest_balance : assert (ingest_outstanding == $signed(ingest_held));
      h_watch_balance : assert (watch_outstanding == $signed(watch_held));
      h_ingest_load :
      assert (ingest_load <= 6'(16) && (!u_port.u_ingest.ready_q || ingest_load <= 6'(15)));
      h_one_pulse : assert (!both_pulses);
      if (idle_before) h_quiet : assert (!pulses);
      h_open_masked :
      assert (BalanceW'(masked_count) + BalanceW'(h1_valid) + BalanceW'(h2_valid) <=
              BalanceW'(step_pops));
    end
  end

  // SEAL AND FLUSH
  always_comb begin
    if (rst_n) begin
      h_seal_state : assert (seal_state != 2'd3);
      if (seal_state != 2'd0) begin
        h_sealing :
        assert (flush_gsn == cond_open && !h1_valid && !h2_valid &&
                !u_port.u_conditioner.masked_q && masked_count == '0 && step_pops == '0 &&
                touched[cur_bank] == '0);
      end
      if (seal_state == 2'd1) h_seal_read : assert (flush_active && !pick_valid);
      if (seal_state == 2'd2) h_seal_apply : assert (pick_valid);
      if (!flush_active) h_flushed : assert (touched[!cur_bank] == '0);
      if (pick_valid && pick_seal) h_flush_end : assert (!flush_active);
      if (pick_valid && !pick_seal) begin
        h_pick :
        assert (flush_active && !touched[!cur_bank][pick_channel] && pick_hits != '0 &&
                chan_mapped[pick_channel]);
      end
      if (data_out) h_data_out : assert (flush_busy && smp.data.gsn == flush_gsn);
    end
  end

  // SAMPLE ORDER
  always_comb begin
    if (rst_n) begin
      if (flush_busy && !token_out) h_flush_next : assert (next_seal == flush_gsn);
      if (flush_busy && token_out) h_flush_behind : assert (next_seal + 1'b1 == flush_gsn);
      if (!flush_busy && token_out) h_token_last : assert (next_seal == flush_gsn);
      if (!flush_busy && !smp.valid) h_stream_empty : assert (next_seal == cond_open);
      if (seal_state == 2'd0 && (flush_busy || token_out)) begin
        h_open_after : assert (cond_open == flush_gsn + 1'b1);
      end
    end
  end

  // MASKED COUNTS
  always_comb begin
    if (rst_n) begin
      if (token_out) begin
        h_token_masked : assert (BalanceW'(smp.data.hits) == masked_step[next_seal[1:0]]);
      end
      if (flush_busy) begin
        h_flush_masked : assert (BalanceW'(flush_masked) == masked_step[flush_gsn[1:0]]);
      end
      if (seal_state == 2'd0) begin
        h_open_masked_step :
        assert (masked_step[cond_open[1:0]] + BalanceW'(u_port.u_conditioner.masked_q) ==
                BalanceW'(masked_count));
      end
    end
  end

  for (genvar i = 0; i < StepSlots; i++) begin : g_slot
    logic [1:0] offset;  // steps after the oldest unsealed one

    assign offset = 2'(i) - next_seal[1:0];

    always_comb begin
      if (rst_n && GsnW'(offset) > steps_ahead) h_slot_free : assert (masked_step[i] == '0);
    end
  end

  // CHANNELS
  for (genvar ch = 0; ch < ChPerPort; ch++) begin : g_channel
    always_comb begin
      if (rst_n) begin
        h_channel_open :
        assert (BalanceW'(touched[cur_bank][ch] ? acc_hits[cur_bank][ch] : '0) +
                BalanceW'(h1_valid && h1_channel == ChLocalW'(ch)) +
                BalanceW'(h2_valid && h2_channel == ChLocalW'(ch)) <=
                BalanceW'(channel_pops[ch]) && channel_pops[ch] <= step_pops);
        if (chan_mapped[ch]) h_input : assert (chan_input[ch] < InW'(NumCh));
        if (touched[0][ch]) h_touched_0 : assert (acc_hits[0][ch] != '0 && chan_mapped[ch]);
        if (touched[1][ch]) h_touched_1 : assert (acc_hits[1][ch] != '0 && chan_mapped[ch]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (h1_valid && !u_port.u_conditioner.h1_blocked) begin
        h_h1_mapped : assert (chan_mapped[h1_channel]);
      end
      if (h2_valid && !u_port.u_conditioner.h2_blocked) begin
        h_h2_mapped : assert (chan_mapped[h2_channel]);
      end
    end
  end

  // ==========================================================================
  // COVER POINTS
  // ==========================================================================
  logic watch_sample_seen;  // a data sample of the watched channel was taken

  always_ff @(posedge clk) begin
    if (!rst_n) watch_sample_seen <= 1'b0;
    else if (watch_sampled != '0) watch_sample_seen <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      c_pileup : cover (watch_sampled >= HitsW'(2));
      c_masked_seal : cover (seal_take && smp.data.hits != '0);
      c_rest : cover (port_idle && idle_before && watch_sample_seen);
    end
  end

endmodule
