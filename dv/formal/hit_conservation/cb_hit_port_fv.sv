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
    input logic smp_ready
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
  // CONSERVATION
  // ==========================================================================
  logic                       accept;
  logic        [         3:0] resolved_now;
  logic        [   HitsW-1:0] sampled_now;
  logic signed [BalanceW-1:0] outstanding;  // accepted minus resolved
  logic                       port_idle;
  logic                       idle_before;

  assign accept = hit.valid & hit.ready;
  assign resolved_now = 4'(stat.rej_parity[Port]) + 4'(stat.rej_range[Port]) +
      4'(stat.rej_timestamp[Port]) + 4'(stat.rej_duplicate[Port]) +
      4'(stat.rej_threshold[Port]) + 4'(stat.masked[Port]);
  assign sampled_now = (smp.valid && smp.ready && smp.data.kind == SmpData) ? smp.data.hits : '0;
  assign port_idle = ingest_idle & conditioner_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      idle_before <= 1'b0;
    end else begin
      outstanding <= outstanding + BalanceW'(accept) - BalanceW'(resolved_now) -
          BalanceW'(sampled_now);
      idle_before <= port_idle;
    end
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
  // PROPERTIES
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      a_never_over_resolved : assert (outstanding >= 0);
      if (port_idle && idle_before) a_conserved_at_rest : assert (outstanding == 0);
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

endmodule
