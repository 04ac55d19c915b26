// Test plan cover points over the engine pins and the step and readout hooks.
module cb_tb_cover
  import cb_pkg::*;
#(
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int CoreLanes = CoreLanesFull
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [NumPorts-1:0]              hit_valid,
    input logic [NumPorts-1:0]              hit_ready,
    input logic [NumPorts-1:0][       31:0] hit_data,
    input logic                             window_start,
    input logic [    TagW-1:0]              window_tag,
    input logic                             eos,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic [        15:0]              paddr,
    input logic [        31:0]              pwdata,
    input logic [        31:0]              prdata,
    input logic                             pready,
    input logic                             pslverr,
    input logic                             trigger,
    input logic [    RecW-1:0]              m_axis_tdata,
    input logic                             m_axis_tvalid,
    input logic                             m_axis_tready,
    input logic                             irq,
    input logic                             mon_step_valid,
    input logic                             mon_step_shed,
    input logic [         8:0]              mon_n_in,
    input logic [         7:0]              mon_n_s1,
    input logic [         6:0]              mon_n_s2,
    input logic                             mon_ro_valid,
    input logic [CoreLanes-1:0][  MemW-1:0] mon_ro_values
);

  // ==========================================================================
  // APB AND RECORD EVENTS
  // ==========================================================================
  logic apb_done;
  logic apb_write;
  logic apb_read;
  logic shadow_write;
  logic record_taken;
  logic record_first;  // first cycle of a record on the stream, one after its push
  logic tvalid_q;

  assign apb_done = psel && penable && pready;
  assign apb_write = apb_done && pwrite && !pslverr;
  assign apb_read = apb_done && !pwrite && !pslverr;
  assign shadow_write = apb_write && paddr >= 16'h010 && paddr <= 16'h050;
  assign record_taken = m_axis_tvalid && m_axis_tready;
  assign record_first = m_axis_tvalid && !tvalid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) tvalid_q <= 1'b0;
    else tvalid_q <= m_axis_tvalid;
  end

  function automatic logic read_nonzero(logic [15:0] address);
    return apb_read && paddr == address && prdata != '0;
  endfunction

  // ==========================================================================
  // SOFTWARE VIEW
  // ==========================================================================
  int   now;
  logic pause;
  logic scrub_en;
  logic commit_pending;
  int   length_shadow;
  int   period_shadow;
  int   latency_shadow;
  int   rule_shadow;
  int   cap_in_shadow;
  int   cap_s1_shadow;
  int   cap_s2_shadow;
  int   mask_on;
  int   stuck_steps;
  int   pq_used_seen;
  logic [7:0][31:0] mask_seen;
  logic [7:0][31:0] stuck_seen;
  logic mask_released;
  logic stuck_cleared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now            <= 0;
      pause          <= 1'b1;
      scrub_en       <= 1'b0;
      length_shadow  <= 256;
      period_shadow  <= 96;
      latency_shadow <= 96;
      rule_shadow    <= 0;
      cap_in_shadow  <= 40;
      cap_s1_shadow  <= 16;
      cap_s2_shadow  <= 8;
      mask_on        <= 48;
      stuck_steps    <= 32;
      pq_used_seen   <= 0;
      mask_seen      <= '0;
      stuck_seen     <= '0;
      mask_released  <= 1'b0;
      stuck_cleared  <= 1'b0;
    end else begin
      now <= now + 1;
      mask_released <= 1'b0;
      stuck_cleared <= 1'b0;

      if (apb_write) begin
        case (paddr)
          16'h004: begin
            pause    <= pwdata[0];
            scrub_en <= pwdata[1];
          end
          16'h010: length_shadow <= int'(pwdata[8:0]);
          16'h014: period_shadow <= int'(pwdata[9:0]);
          16'h018: latency_shadow <= int'(pwdata[9:0]);
          16'h030: rule_shadow <= int'(pwdata[14:13]);
          16'h048: cap_in_shadow <= int'(pwdata[8:0]);
          16'h04C: cap_s1_shadow <= int'(pwdata[7:0]);
          16'h050: cap_s2_shadow <= int'(pwdata[6:0]);
          16'h060: begin
            mask_on     <= int'(pwdata[6:0]);
            stuck_steps <= int'(pwdata[23:16]);
          end
          default: ;
        endcase
      end

      // Masks released or cleared between two reads of one status word
      if (apb_read && paddr[15:5] == 11'h010) begin
        mask_released <= (mask_seen[paddr[4:2]] & ~prdata) != '0;
        mask_seen[paddr[4:2]] <= prdata;
      end
      if (apb_read && paddr[15:5] == 11'h011) begin
        stuck_cleared <= (stuck_seen[paddr[4:2]] & ~prdata) != '0;
        stuck_seen[paddr[4:2]] <= prdata;
      end
      if (apb_read && paddr == 16'h008) pq_used_seen <= int'(prdata[18:16]);
    end
  end

  // ==========================================================================
  // TIMING PINS
  // ==========================================================================
  // The window timer acts on window_start, window_tag and eos one cycle after their pin cycle,
  // so the tracker decides a start in ws_q, its start cycle T0.
  logic ws_q;
  logic [TagW-1:0] ws_tag_q;
  logic eos_q;
  logic ws_qq;
  logic [TagW-1:0] ws_tag_qq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ws_q      <= 1'b0;
      ws_tag_q  <= '0;
      eos_q     <= 1'b0;
      ws_qq     <= 1'b0;
      ws_tag_qq <= '0;
    end else begin
      ws_q      <= window_start;
      ws_tag_q  <= window_tag;
      eos_q     <= eos;
      ws_qq     <= ws_q;
      ws_tag_qq <= ws_tag_q;
    end
  end

  // ==========================================================================
  // WINDOW TRACKER
  // ==========================================================================
  // The live tag and the full queue are judged from the newest window and the last STATUS read,
  // so the tracker can lose step with the engine after such a start until the next one is
  // accepted. A record that first shows in the start cycle was pushed in the cycle before, and
  // the tracker takes it as freeing the oldest entry, which holds when it was that entry's last.
  logic start_refused;
  logic start_accepted;
  logic start_refused_q;
  logic start_accepted_q;
  logic start_pending;
  logic queue_empty;
  logic open;
  logic [TagW-1:0] tag;
  int   t0;
  int   period;
  int   latency;
  int   length;
  int   last_step;
  int   step;
  int   step_cycle;
  int   rule;
  int   cap_in;
  int   cap_s1;
  int   cap_s2;
  int   tseal_last;

  assign start_refused = ws_q && (open || pause || now < InitCycles ||
                                  (ws_tag_q == tag && now < tseal_last) ||
                                  (start_pending && pq_used_seen == PqDepth && !record_first) ||
                                  (!start_pending && queue_empty));
  assign start_accepted = ws_q && !start_refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open           <= 1'b0;
      tag            <= '0;
      t0             <= 0;
      period         <= 96;
      latency        <= 96;
      length         <= 256;
      last_step      <= 0;
      step           <= 0;
      step_cycle     <= 0;
      rule           <= 0;
      cap_in         <= 40;
      cap_s1         <= 16;
      cap_s2         <= 8;
      tseal_last     <= 0;
    end else begin
      if (start_accepted) begin
        open       <= 1'b1;
        tag        <= ws_tag_q;
        t0         <= now;
        step       <= 0;
        // The start cycle is cycle 0 of step 0, so the next one is cycle 1
        step_cycle <= 1;
        if (commit_pending) begin
          period    <= period_shadow;
          latency   <= latency_shadow;
          length    <= length_shadow;
          last_step <= eos_q ? 0 : length_shadow - 1;
          rule      <= rule_shadow;
          cap_in    <= cap_in_shadow;
          cap_s1    <= cap_s1_shadow;
          cap_s2    <= cap_s2_shadow;
        end else begin
          last_step <= eos_q ? 0 : length - 1;
        end
      end else if (open) begin
        automatic int closing = eos_q && step < last_step ? step : last_step;
        last_step <= closing;
        if (step_cycle == period - 1) begin
          step_cycle <= 0;
          if (step == closing) begin
            open       <= 1'b0;
            tseal_last <= now + 1 + latency;
          end else begin
            step <= step + 1;
          end
        end else begin
          step_cycle <= step_cycle + 1;
        end
      end
    end
  end

  // Outcome of the start decided in the cycle before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_refused_q  <= 1'b0;
      start_accepted_q <= 1'b0;
    end else begin
      start_refused_q  <= start_refused;
      start_accepted_q <= start_accepted;
    end
  end

  // Commit pending as the start sees it, before a COMMIT write of the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) commit_pending <= 1'b1;
    else if (apb_write && paddr == 16'h00C && pwdata[0]) commit_pending <= 1'b1;
    else if (start_accepted) commit_pending <= 1'b0;
  end

  // Pending for the refusal reasons, also withdrawn by an accepted shadow write. The queue is
  // empty until the first start with a commit, because the newest entry is never freed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pending <= 1'b1;
      queue_empty   <= 1'b1;
    end else begin
      if (apb_write && paddr == 16'h00C && pwdata[0]) start_pending <= 1'b1;
      else if (apb_write && paddr >= 16'h010 && paddr <= 16'h050) start_pending <= 1'b0;
      else if (start_accepted) start_pending <= 1'b0;
      if (start_accepted && start_pending) queue_empty <= 1'b0;
    end
  end

  // ==========================================================================
  // HITS AGAINST THE CYCLE RULES
  // ==========================================================================
  logic [NumPorts-1:0] hit_taken;
  logic [NumPorts-1:0] own_window;
  int                  hit_step     [NumPorts];
  int                  last_hit_step[NumPorts];
  logic [NumPorts-1:0] port_seen;
  logic any_t0_same;
  logic any_t0_next;
  logic any_step_first;
  logic any_step_before;
  logic any_seal_on_time;
  logic any_seal_late;
  logic any_seal_by_hit;
  logic any_seal_several;
  logic any_seal_by_timer;
  logic any_seal_update_hit;
  logic any_first_cycle_hit;
  int   elapsed;

  assign elapsed = now - t0;

  always_comb begin
    any_t0_same         = 1'b0;
    any_t0_next         = 1'b0;
    any_step_first      = 1'b0;
    any_step_before     = 1'b0;
    any_seal_on_time    = 1'b0;
    any_seal_late       = 1'b0;
    any_seal_by_hit     = 1'b0;
    any_seal_several    = 1'b0;
    any_seal_by_timer   = 1'b0;
    any_seal_update_hit = 1'b0;
    any_first_cycle_hit = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      automatic int seal = (hit_step[p] + 1) * period + latency;
      automatic int open_seal = (last_hit_step[p] + 1) * period + latency;
      hit_taken[p]  = hit_valid[p] && hit_ready[p];
      hit_step[p]   = int'(hit_data[p][17:8]);
      own_window[p] = hit_data[p][30:26] == tag && !start_accepted;
      if (hit_taken[p]) begin
        any_first_cycle_hit |= now == InitCycles + 1;
        any_t0_same |= ws_q && hit_data[p][30:26] == ws_tag_q;
        any_t0_next |= ws_qq && hit_data[p][30:26] == ws_tag_qq;
      end
      if (hit_taken[p] && own_window[p] && hit_step[p] >= 1) begin
        any_step_first  |= elapsed == hit_step[p] * period;
        any_step_before |= elapsed == hit_step[p] * period - 1;
      end
      if (hit_taken[p] && own_window[p]) begin
        any_seal_on_time |= elapsed == seal - 1;
        any_seal_late    |= elapsed == seal;
      end
      if (hit_taken[p] && own_window[p] && port_seen[p] && elapsed < open_seal) begin
        any_seal_by_hit  |= hit_step[p] == last_hit_step[p] + 1;
        any_seal_several |= hit_step[p] >= last_hit_step[p] + 2;
      end
      if (port_seen[p] && elapsed == open_seal) any_seal_by_timer = 1'b1;
      if (hit_taken[p] && port_seen[p] && elapsed > open_seal && elapsed <= open_seal + 8)
        any_seal_update_hit = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_seen <= '0;
      for (int p = 0; p < NumPorts; p++) last_hit_step[p] <= 0;
    end else begin
      if (start_accepted) port_seen <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (hit_taken[p] && own_window[p] && hit_step[p] >= last_hit_step[p] &&
            hit_step[p] <= last_step) begin
          last_hit_step[p] <= hit_step[p];
          port_seen[p]     <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // MASKING SETTINGS HELD FOR LATER UPDATES
  // ==========================================================================
  // A change of MASK_CFG or RELEASE_STEPS waits for the next seal update of every port. After a
  // hit that seals eight or more steps at once, the port's updates trail its seals by the flush
  // of those steps, so each later seal by hit that follows a change holds one more update. The
  // point covers a change that needs a fifth one within 16 cycles of such a hit. It follows the
  // pins only, and settings_queue_limit checks from its log that the updates were held.
  localparam int SettingsBurstSteps = 8;
  localparam int SettingsLagCycles = 16;

  logic                settings_write;
  logic [NumPorts-1:0] settings_waiting;  // a change waits for the port's next seal
  int                  settings_held [NumPorts];  // seals after the burst that took a change
  int                  settings_burst[NumPorts];  // cycle of the port's last burst
  logic                settings_fifth;

  assign settings_write = apb_write && (paddr == 16'h060 || paddr == 16'h064);

  always_comb begin
    settings_fifth = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (settings_write && !settings_waiting[p] && settings_held[p] >= 4 &&
          now - settings_burst[p] < SettingsLagCycles)
        settings_fifth = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings_waiting <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        settings_held[p]  <= 0;
        settings_burst[p] <= -SettingsLagCycles;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        automatic logic seal = hit_taken[p] && own_window[p] && port_seen[p] &&
            hit_step[p] > last_hit_step[p];
        if (seal && hit_step[p] >= last_hit_step[p] + SettingsBurstSteps) begin
          settings_held[p]    <= 0;
          settings_burst[p]   <= now;
          settings_waiting[p] <= settings_write;
        end else if (seal) begin
          if (settings_waiting[p]) settings_held[p] <= settings_held[p] + 1;
          settings_waiting[p] <= settings_write;
        end else if (settings_write) begin
          settings_waiting[p] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // STEPS, READOUT AND TRIGGER
  // ==========================================================================
  logic shed_q;
  logic shed_record;
  logic trigger_q;
  logic readout_tie;
  logic [RecW-1:0] record;

  assign record = m_axis_tdata;

  always_comb begin
    automatic logic signed [MemW-1:0] best = mon_ro_values[0];
    automatic int count = 1;
    for (int c = 1; c < CoreLanes; c++) begin
      if ($signed(mon_ro_values[c]) > best) begin
        best  = mon_ro_values[c];
        count = 1;
      end else if ($signed(mon_ro_values[c]) == best) begin
        count++;
      end
    end
    readout_tie = mon_ro_valid && count > 1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shed_q      <= 1'b0;
      shed_record <= 1'b0;
      trigger_q   <= 1'b0;
    end else begin
      trigger_q <= trigger;
      if (mon_step_valid) begin
        shed_q      <= mon_step_shed;
        shed_record <= 1'b0;
      end
      if (record_taken && record[60] && shed_q) shed_record <= 1'b1;
    end
  end

  // ==========================================================================
  // WINDOW EDGES
  // ==========================================================================
  logic window_closing;  // T_end(L) - 1 of the open window
  logic window_closed_q;  // T_end(L)
  logic status_access;  // first access cycle of a STATUS read
  logic record_first_q;
  logic full_refusal;  // start refused for the full queue alone
  logic full_refusal_q;

  assign window_closing = open && step_cycle == period - 1 && (step == last_step || eos_q);
  assign full_refusal = ws_q && !open && !pause && now >= InitCycles &&
                        !(ws_tag_q == tag && now < tseal_last) && start_pending &&
                        pq_used_seen == PqDepth && !record_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_closed_q <= 1'b0;
      status_access   <= 1'b0;
      record_first_q  <= 1'b0;
      full_refusal_q  <= 1'b0;
    end else begin
      window_closed_q <= window_closing;
      status_access   <= psel && !penable && !pwrite && paddr == 16'h008;
      record_first_q  <= record_first;
      full_refusal_q  <= full_refusal;
    end
  end

  // ==========================================================================
  // INTERRUPT PIN
  // ==========================================================================
  // With REC_DROP the only enabled bit and no IRQ_ENABLE write in the cycle before, a rise of
  // irq is the set cycle of REC_DROP, two cycles after the dropped push.
  logic [11:0] irq_enable;
  logic        irq_q;
  logic        enable_written_q;
  logic        record_taken_q;
  logic        record_taken_qq;
  logic        drop_rise;

  assign drop_rise = irq && !irq_q && !enable_written_q && irq_enable == 12'(1 << IrqRecDrop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable       <= '0;
      irq_q            <= 1'b0;
      enable_written_q <= 1'b0;
      record_taken_q   <= 1'b0;
      record_taken_qq  <= 1'b0;
    end else begin
      if (apb_write && paddr == 16'h084) irq_enable <= pwdata[11:0];
      irq_q            <= irq;
      enable_written_q <= apb_write && paddr == 16'h084;
      record_taken_q   <= record_taken;
      record_taken_qq  <= record_taken_q;
    end
  end

  // ==========================================================================
  // SEALS, STUCK RUNS AND OCCUPANCY
  // ==========================================================================
  // The seals of every port, the stuck runs and the occupancy of every channel follow the pins
  // by the rules of the specification, on the windows of the tracker. A clear is taken to apply
  // at the port's first seal update in a later cycle, which holds while the conditioner trails
  // its seals by fewer than four updates. Occupancy is kept only for a channel whose row was
  // last written from staging data that the pins show, because a table read replaces it.
  localparam int NumCh = NumPorts * ChPerPort;
  localparam int WindowSlots = 32;  // twice the most live windows
  localparam int HotCount = 8;  // occupancy of a hot channel
  localparam int RunCount = 8;  // run of a stuck channel

  int               win_base    [WindowSlots];
  int               win_t0      [WindowSlots];
  int               win_period  [WindowSlots];
  int               win_latency [WindowSlots];
  int               win_last    [WindowSlots];  // LENGTH - 1 while open, L once closed
  logic [WindowSlots-1:0] win_closed;
  int               win_count;  // windows opened since reset
  int               gsn_next;  // GSN of the next window's step 0
  int               tag_window  [32];  // newest window with the tag
  logic [31:0]      tag_valid;
  int               timer_gsn;  // next GSN for the timer
  int               timer_window;  // window of timer_gsn
  int               timer_last;  // Tseal(timer_gsn - 1)
  int               port_open   [NumPorts];
  int               port_hot_gsn[NumPorts];  // newest step with a hot channel
  int               port_run_gsn[NumPorts];  // newest step with a stuck channel
  int               ch_gsn      [NumCh];  // newest step with a hit
  int               ch_amp      [NumCh];  // first amplitude in that step
  int               ch_run      [NumCh];  // run after that step's update
  int               ch_cleared  [NumCh];  // update that applied the newest clear
  int               occ_gsn     [NumCh];  // newest occupied step
  logic [63:0]      occ_hist    [NumCh];  // bit i for step occ_gsn - i
  logic [7:0]       ch_pedestal [NumCh];
  logic [7:0]       ch_threshold[NumCh];
  logic [NumCh-1:0] ch_known;
  logic [NumCh-1:0] clear_pending;
  logic [11:0]      tbl_index;
  logic [1:0]       tbl_table;
  logic [31:0]      tbl_data0;
  logic             tbl_data0_known;
  logic             seal_found;
  logic             clear_found;
  logic             hot_found;
  logic             run_found;
  logic             settings_at_seal;
  logic             clear_new_stuck;
  logic             mask_on_zero_hot;
  logic             stuck_zero_run;

  // Seal updates of steps first to last on one port in this cycle
  function automatic void seal_port(int port, int first, int last);
    seal_found = 1'b1;
    if (clear_pending[port*ChPerPort+:ChPerPort] != '0) begin
      for (int c = port * ChPerPort; c < (port + 1) * ChPerPort; c++) begin
        if (clear_pending[c]) begin
          if (stuck_steps > 0 && ch_gsn[c] == first && ch_run[c] == stuck_steps)
            clear_found = 1'b1;
          ch_cleared[c]    = first;
          clear_pending[c] = 1'b0;
        end
      end
    end
    if (mask_on == 0 && port_hot_gsn[port] >= first && port_hot_gsn[port] <= last)
      hot_found = 1'b1;
    if (stuck_steps == 0 && port_run_gsn[port] >= first && port_run_gsn[port] <= last)
      run_found = 1'b1;
  endfunction

  // Checks 1 to 3, the seal by hit, then the run and the occupancy. A tag whose window is more
  // than WindowSlots windows old has all its steps sealed, so its hits are late.
  function automatic void conditioner_hit(int port, logic [31:0] word);
    automatic int tag_in = int'(word[30:26]);
    automatic int channel = int'(word[25:18]);
    automatic int stamp = int'(word[17:8]);
    automatic int amp = int'(word[7:0]);
    automatic int slot = tag_window[tag_in] % WindowSlots;
    automatic int current = (win_count - 1) % WindowSlots;
    automatic int gsn;
    if (^word || channel / ChPerPort != port || !tag_valid[tag_in] ||
        win_count - tag_window[tag_in] > WindowSlots || stamp > win_last[slot])
      return;
    gsn = win_base[slot] + stamp;
    if (gsn > win_base[current] + step || gsn < port_open[port]) return;
    if (gsn > port_open[port]) begin
      seal_port(port, port_open[port], gsn - 1);
      port_open[port] = gsn;
    end

    if (ch_gsn[channel] != gsn) begin
      if (ch_gsn[channel] == gsn - 1 && ch_amp[channel] == amp && ch_cleared[channel] != gsn - 1)
        ch_run[channel]++;
      else ch_run[channel] = 1;
      ch_gsn[channel] = gsn;
      ch_amp[channel] = amp;
      if (ch_run[channel] >= RunCount) port_run_gsn[port] = gsn;
    end

    if (ch_known[channel] && amp - int'(ch_pedestal[channel]) > int'(ch_threshold[channel]) &&
        occ_gsn[channel] != gsn) begin
      automatic int shift = gsn - occ_gsn[channel];
      occ_hist[channel] = shift >= 64 ? 64'd1 : occ_hist[channel] << shift | 64'd1;
      occ_gsn[channel]  = gsn;
      if ($countones(occ_hist[channel]) >= HotCount) port_hot_gsn[port] = gsn;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      win_closed      = '0;
      win_count       = 0;
      gsn_next        = 0;
      tag_valid       = '0;
      timer_gsn       = 0;
      timer_window    = 0;
      timer_last      = 0;
      ch_known        = '0;
      clear_pending   = '0;
      tbl_index       = '0;
      tbl_table       = '0;
      tbl_data0       = '0;
      tbl_data0_known = 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        port_open[p]    = 0;
        port_hot_gsn[p] = -1;
        port_run_gsn[p] = -1;
      end
      for (int c = 0; c < NumCh; c++) begin
        ch_gsn[c]     = -2;
        ch_run[c]     = 0;
        ch_cleared[c] = -2;
        occ_gsn[c]    = -64;
        occ_hist[c]   = '0;
      end
      settings_at_seal <= 1'b0;
      clear_new_stuck  <= 1'b0;
      mask_on_zero_hot <= 1'b0;
      stuck_zero_run   <= 1'b0;
    end else begin
      seal_found  = 1'b0;
      clear_found = 1'b0;
      hot_found   = 1'b0;
      run_found   = 1'b0;

      // Timer seals, before the hits of the cycle
      while (timer_window < win_count) begin
        automatic int slot = timer_window % WindowSlots;
        automatic int due;
        if (win_closed[slot] && timer_gsn > win_base[slot] + win_last[slot]) begin
          timer_window++;
          continue;
        end
        due = win_t0[slot] + (timer_gsn - win_base[slot] + 1) * win_period[slot] +
            win_latency[slot];
        if (due < timer_last) due = timer_last;
        if (due > now) break;
        for (int p = 0; p < NumPorts; p++) begin
          if (port_open[p] <= timer_gsn) begin
            seal_port(p, port_open[p], timer_gsn);
            port_open[p] = timer_gsn + 1;
          end
        end
        timer_last = due;
        timer_gsn++;
      end

      for (int p = 0; p < NumPorts; p++) if (hit_taken[p]) conditioner_hit(p, hit_data[p]);

      // Clears wait for a seal update in a later cycle
      if (apb_write && paddr[15:5] == 11'h011) begin
        for (int b = 0; b < 32; b++) begin
          automatic int c = 32 * int'(paddr[4:2]) + b;
          if (pwdata[b] && c < NumCh) clear_pending[c] = 1'b1;
        end
      end

      // Channel rows
      if (apb_write && paddr == 16'h300) begin
        tbl_index = pwdata[11:0];
        tbl_table = pwdata[17:16];
      end
      if (apb_write && paddr == 16'h304) begin
        tbl_data0       = pwdata;
        tbl_data0_known = 1'b1;
      end
      if (apb_write && paddr == 16'h314 && pwdata == 32'd2) tbl_data0_known = 1'b0;
      if (apb_write && paddr == 16'h314 && pwdata == 32'd1 && tbl_table == 2'd0 &&
          int'(tbl_index) < NumCh) begin
        ch_pedestal[tbl_index]  = tbl_data0[7:0];
        ch_threshold[tbl_index] = tbl_data0[15:8];
        ch_known[tbl_index]     = tbl_data0_known;
      end

      // Windows, seen by the hits from the cycle after
      if (window_closing) begin
        automatic int slot = (win_count - 1) % WindowSlots;
        win_last[slot]   = step;
        win_closed[slot] = 1'b1;
        gsn_next         = win_base[slot] + step + 1;
      end
      if (start_accepted) begin
        automatic int slot = win_count % WindowSlots;
        win_base[slot]        = gsn_next;
        win_t0[slot]          = now;
        win_period[slot]      = commit_pending ? period_shadow : period;
        win_latency[slot]     = commit_pending ? latency_shadow : latency;
        win_last[slot]        = (commit_pending ? length_shadow : length) - 1;
        win_closed[slot]      = 1'b0;
        tag_window[ws_tag_q]  = win_count;
        tag_valid[ws_tag_q]   = 1'b1;
        win_count++;
      end

      settings_at_seal <= settings_write && seal_found;
      clear_new_stuck  <= clear_found;
      mask_on_zero_hot <= hot_found;
      stuck_zero_run   <= run_found;
    end
  end

  // ==========================================================================
  // ERROR COUNTERS
  // ==========================================================================
  logic [31:0] parity_seen;
  logic [31:0] corrected_seen;
  logic [31:0] doubles_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_seen    <= '0;
      corrected_seen <= '0;
      doubles_seen   <= '0;
    end else if (apb_read) begin
      if (paddr == 16'h160) parity_seen <= prdata;
      if (paddr == 16'h164) corrected_seen <= prdata;
      if (paddr == 16'h168) doubles_seen <= prdata;
    end
  end

  // ==========================================================================
  // COVER POINTS
  // ==========================================================================
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Ingest outcomes, read back from the counters
  c_rej_parity: cover property (read_nonzero(16'h104));
  c_rej_range: cover property (read_nonzero(16'h108));
  c_rej_timestamp: cover property (read_nonzero(16'h10C));
  c_rej_duplicate: cover property (read_nonzero(16'h110));
  c_rej_threshold: cover property (read_nonzero(16'h114));
  c_masked: cover property (read_nonzero(16'h118));

  // Cycle rules
  c_hit_new_tag_at_t0: cover property (any_t0_same);
  c_hit_new_tag_after_t0: cover property (any_t0_next);
  c_hit_before_step: cover property (any_step_before);
  c_hit_first_step_cycle: cover property (any_step_first);
  c_hit_before_seal: cover property (any_seal_on_time);
  c_hit_at_seal: cover property (any_seal_late);
  c_first_hit_cycle_129: cover property (any_first_cycle_hit);

  // Seals
  c_seal_by_hit: cover property (any_seal_by_hit);
  c_seal_several_by_hit: cover property (any_seal_several);
  c_seal_by_timer: cover property (any_seal_by_timer);
  c_seal_update_with_hit: cover property (any_seal_update_hit);

  // Masks
  c_auto_mask_set: cover property (apb_read && paddr[15:5] == 11'h010 && prdata != '0);
  c_auto_mask_released: cover property (mask_released);
  c_stuck_mask_set: cover property (read_nonzero(16'h170));
  c_stuck_mask_cleared: cover property (stuck_cleared);
  c_mask_on_zero_hits: cover property (mask_on == 0 && hit_taken != '0);
  c_stuck_steps_zero_hits: cover property (stuck_steps == 0 && hit_taken != '0);
  c_settings_fifth_change: cover property (settings_fifth);
  c_mask_on_zero_hot: cover property (mask_on_zero_hot);
  c_stuck_steps_zero_run: cover property (stuck_zero_run);

  // Shedding
  c_shed_entered: cover property (mon_step_valid && mon_step_shed && !shed_q);
  c_shed_left: cover property (mon_step_valid && !mon_step_shed && shed_q);
  c_shed_across_window: cover property (mon_step_valid && mon_step_shed && shed_record);
  c_cap_inputs: cover property (mon_step_valid && mon_step_shed && int'(mon_n_in) == cap_in);
  c_cap_spikes1: cover property (mon_step_valid && mon_step_shed && int'(mon_n_s1) == cap_s1);
  c_cap_spikes2: cover property (mon_step_valid && mon_step_shed && int'(mon_n_s2) == cap_s2);

  // Decisions
  c_argmax_decided: cover property (record_taken && rule == 0 && record[56]);
  c_first_decided: cover property (record_taken && rule == 1 && record[56]);
  c_first_undecided: cover property (record_taken && rule == 1 && !record[56]);
  c_first_early: cover property (record_taken && record[57]);
  c_thr_argmax_decided: cover property (record_taken && rule == 2 && record[56]);
  c_thr_argmax_undecided: cover property (record_taken && rule == 2 && !record[56]);
  c_logit_decided: cover property (record_taken && record[63] && record[56]);
  c_readout_tie: cover property (readout_tie);

  // Triggers and records
  c_trigger_on_time: cover property (record_taken && record[58] && !record[59]);
  c_trigger_late: cover property (record_taken && record[59]);
  c_trigger_back_to_back: cover property (trigger && trigger_q);
  c_record_dropped: cover property (read_nonzero(16'h148));
  c_record_drop_at_pop: cover property (drop_rise && record_taken_qq);

  // Requests that meet, in the start cycle and in the pin cycle before it
  c_meet_write_start: cover property (apb_write && ws_q);
  c_meet_write_pin: cover property (apb_write && window_start);
  c_meet_unpause_start: cover property (apb_write && paddr == 16'h004 && !pwdata[0] && ws_q);
  c_meet_unpause_pin: cover property (apb_write && paddr == 16'h004 && !pwdata[0] &&
                                      window_start);
  c_meet_pause_start: cover property (apb_write && paddr == 16'h004 && pwdata[0] &&
                                      start_accepted);
  c_meet_commit_start: cover property (apb_write && paddr == 16'h00C && ws_q);
  c_meet_commit_pin: cover property (apb_write && paddr == 16'h00C && window_start);
  c_meet_shadow_start: cover property (shadow_write && ws_q);
  c_meet_shadow_pin: cover property (shadow_write && window_start);
  c_meet_start_after_accepted: cover property (start_refused && start_accepted_q);
  c_meet_start_after_refused: cover property (start_accepted && start_refused_q);
  c_meet_eos_step_end: cover property (eos_q && open && step_cycle == 0 && step > 0);
  c_meet_eos_start: cover property (eos_q && start_accepted);
  c_meet_eos_start_cycle: cover property (eos && start_accepted);
  c_meet_load_scrub: cover property (apb_write && paddr == 16'h314 && pwdata[1:0] == 2'd1 &&
                                     scrub_en);
  c_meet_stuck_clear_seal: cover property (apb_write && paddr[15:5] == 11'h011 &&
                                           any_seal_by_timer);
  c_meet_stuck_clear_new_stuck: cover property (clear_new_stuck);
  c_meet_settings_seal: cover property (settings_at_seal);
  c_meet_trigger_stream_held: cover property (trigger && m_axis_tvalid && !m_axis_tready);

  // Window start refusals
  c_refused_open: cover property (ws_q && open);
  c_refused_pause: cover property (ws_q && pause && !open && now >= InitCycles);
  c_refused_init: cover property (ws_q && now < InitCycles);
  c_refused_live_tag: cover property (ws_q && !open && !pause && now >= InitCycles &&
                                      ws_tag_q == tag && now < tseal_last);
  c_refused_queue_full: cover property (ws_q && start_pending && pq_used_seen == PqDepth);
  c_refused_no_set: cover property (ws_q && !start_pending && queue_empty && !open && !pause &&
                                    now >= InitCycles);

  // Starts at the edges of init and of a full parameter queue
  c_refused_init_last: cover property (ws_q && now == InitCycles - 1);
  c_start_after_init: cover property (start_accepted && now == InitCycles);
  c_start_queue_full_shared: cover property (start_accepted && !start_pending &&
                                             pq_used_seen == PqDepth);
  c_start_queue_freed: cover property (start_accepted && start_pending &&
                                       pq_used_seen == PqDepth && record_first);
  c_start_refused_at_push: cover property (full_refusal_q && record_first);

  // Errors of several cores or compares between two reads
  c_scrub_sec_and_ded: cover property (apb_read && paddr == 16'h080 && prdata[0] && prdata[11]);
  c_scrub_corrected_two: cover property (apb_read && paddr == 16'h164 &&
                                         prdata >= corrected_seen + 2);
  c_scrub_ded_two: cover property (apb_read && paddr == 16'h168 && prdata >= doubles_seen + 2);
  c_parity_two: cover property (apb_read && paddr == 16'h160 && prdata == parity_seen + 2);

  // Software during traffic
  c_budget_written_in_step: cover property (apb_write && paddr == 16'h068 && open);

  // STATUS around a window, eos with a start at its end, COMMIT decided at a record push
  c_status_at_start: cover property (status_access && start_accepted);
  c_status_after_start: cover property (status_access && open && step == 0 && step_cycle == 1);
  c_status_last_open: cover property (status_access && window_closing);
  c_status_at_end: cover property (status_access && window_closed_q);
  c_meet_eos_start_at_end: cover property (eos_q && start_accepted && window_closed_q);
  c_commit_at_push: cover property (apb_done && pwrite && paddr == 16'h00C && record_first);
  c_commit_after_push: cover property (apb_done && pwrite && paddr == 16'h00C && record_first_q);
endmodule

bind cb_snn cb_tb_cover #(
    .NumPorts (NumPorts),
    .ChPerPort(ChPerPort),
    .CoreLanes(CoreLanes)
) u_tb_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .hit_valid     (hit_valid),
    .hit_ready     (hit_ready),
    .hit_data      (hit_data),
    .window_start  (window_start),
    .window_tag    (window_tag),
    .eos           (eos),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .trigger       (trigger),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .irq           (irq),
    .mon_step_valid(u_sequencer.mon_step_valid),
    .mon_step_shed (u_sequencer.mon_step_shed),
    .mon_n_in      (u_sequencer.mon_n_in),
    .mon_n_s1      (u_sequencer.mon_n_s1),
    .mon_n_s2      (u_sequencer.mon_n_s2),
    .mon_ro_valid  (u_readout.mon_ro_valid),
    .mon_ro_values (u_readout.mon_ro_values)
);
