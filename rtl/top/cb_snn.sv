// Cobourg-SNN event-driven spiking trigger engine, top level.
module cb_snn
  import cb_pkg::*;
#(
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    parameter int CoreLanes = CoreLanesFull,
    localparam int NumCh = NumPorts * ChPerPort,
    localparam int NumTargets = NumPorts + NumCores,
    localparam int RoCore = NumCores / 2
) (
    input logic clk,
    input logic rst_n,

    // HIT PORTS
    input  logic [NumPorts-1:0]       hit_valid,
    output logic [NumPorts-1:0]       hit_ready,
    input  logic [NumPorts-1:0][31:0] hit_data,

    // TIMING SYSTEM
    input logic            window_start,
    input logic [TagW-1:0] window_tag,
    input logic            eos,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // TRIGGER AND RECORDS
    output logic            trigger,
    output logic [RecW-1:0] m_axis_tdata,
    output logic            m_axis_tvalid,
    output logic            m_axis_tlast,
    input  logic            m_axis_tready,
    output logic            irq
);

  // ==========================================================================
  // INTERFACES
  // ==========================================================================
  cb_hit_if hit[NumPorts] ();
  cb_sample_if smp[NumPorts] ();
  cb_pool_rd_if pool[NumPorts] ();
  cb_timer_if timer ();
  cb_desc_if desc ();
  cb_evbus_if #(
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) bus ();
  cb_readout_if #(.CoreLanes(CoreLanes)) ro ();
  cb_decision_if dec ();
  cb_cfg_if #(.NumCh(NumCh)) cfg ();
  cb_tbl_if #(.NumTargets(NumTargets)) tbl ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat ();
  cb_apb_if apb ();
  cb_axis_if axis ();

  // Every unit instance drives only its own interface instance, and the slots are merged
  // below. Synthesis treats an interface port as driven in whole by each instance, so
  // instances sharing one interface would become conflicting drivers.
  cb_tbl_if #(.NumTargets(NumTargets)) tbl_target[NumTargets] ();
  cb_evbus_if #(
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) bus_core[NumCores] ();
  cb_readout_if #(.CoreLanes(CoreLanes)) ro_core[NumCores] ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat_port[NumPorts] ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat_core[NumCores] ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat_bin ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat_seq ();
  cb_stat_if #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) stat_trig ();

  // ==========================================================================
  // FLAT PORTS
  // ==========================================================================
  for (genvar p = 0; p < NumPorts; p++) begin : g_hit_ports
    assign hit[p].valid = hit_valid[p];
    assign hit[p].data  = hit_word_t'(hit_data[p]);
    assign hit_ready[p] = hit[p].ready;
  end

  assign apb.psel      = psel;
  assign apb.penable   = penable;
  assign apb.pwrite    = pwrite;
  assign apb.paddr     = paddr;
  assign apb.pwdata    = pwdata;
  assign apb.pstrb     = pstrb;
  assign apb.pprot     = pprot;
  assign prdata        = apb.prdata;
  assign pready        = apb.pready;
  assign pslverr       = apb.pslverr;

  assign m_axis_tdata  = axis.tdata;
  assign m_axis_tvalid = axis.tvalid;
  assign m_axis_tlast  = axis.tlast;
  assign axis.tready   = m_axis_tready;

  // ==========================================================================
  // SLOT MERGE
  // ==========================================================================
  for (genvar t = 0; t < NumTargets; t++) begin : g_tbl
    assign tbl_target[t].req   = tbl.req;
    assign tbl_target[t].we    = tbl.we;
    assign tbl_target[t].sel   = tbl.sel;
    assign tbl_target[t].index = tbl.index;
    assign tbl_target[t].wdata = tbl.wdata;
    assign tbl.ack[t]          = tbl_target[t].ack[t];
    assign tbl.rdata[t]        = tbl_target[t].rdata[t];
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_bus
    assign bus_core[c].ev_valid   = bus.ev_valid;
    assign bus_core[c].ev_phase   = bus.ev_phase;
    assign bus_core[c].ev_src     = bus.ev_src;
    assign bus_core[c].ev_value   = bus.ev_value;
    assign bus_core[c].ev_carry   = bus.ev_carry;
    assign bus_core[c].fire_valid = bus.fire_valid;
    assign bus_core[c].fire_phase = bus.fire_phase;
    assign bus_core[c].fire_last  = bus.fire_last;
    assign bus_core[c].fire_pq    = bus.fire_pq;
    assign bus.spk_bits[c]        = bus_core[c].spk_bits[c];
  end

  assign ro.ro_valid = ro_core[RoCore].ro_valid;
  assign ro.ro_v     = ro_core[RoCore].ro_v;
  assign ro.ro_spike = ro_core[RoCore].ro_spike;

  for (genvar p = 0; p < NumPorts; p++) begin : g_stat_port
    assign stat.hit_accepted[p]  = stat_port[p].hit_accepted[p];
    assign stat.rej_parity[p]    = stat_port[p].rej_parity[p];
    assign stat.rej_range[p]     = stat_port[p].rej_range[p];
    assign stat.rej_timestamp[p] = stat_port[p].rej_timestamp[p];
    assign stat.rej_duplicate[p] = stat_port[p].rej_duplicate[p];
    assign stat.rej_threshold[p] = stat_port[p].rej_threshold[p];
    assign stat.masked[p]        = stat_port[p].masked[p];
    assign stat.stuck_event[p]   = stat_port[p].stuck_event[p];
    assign stat.mask_state[p]    = stat_port[p].mask_state[p];
    assign stat.stuck_state[p]   = stat_port[p].stuck_state[p];
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_stat_core
    assign stat.sec[c]       = stat_core[c].sec[c];
    assign stat.ded[c]       = stat_core[c].ded[c];
    assign stat.parity[c]    = stat_core[c].parity[c];
    assign stat.scrub_sec[c] = stat_core[c].scrub_sec[c];
    assign stat.scrub_ded[c] = stat_core[c].scrub_ded[c];
  end

  assign stat.win_opened     = stat_bin.win_opened;
  assign stat.win_refused    = stat_bin.win_refused;
  assign stat.release_miss   = stat_bin.release_miss;
  assign stat.pool_stall     = stat_bin.pool_stall;
  assign stat.window_open    = stat_bin.window_open;
  assign stat.backlog        = stat_bin.backlog;

  assign stat.step_done      = stat_seq.step_done;
  assign stat.step_cycles    = stat_seq.step_cycles;
  assign stat.shed_step      = stat_seq.shed_step;
  assign stat.binned_hits    = stat_seq.binned_hits;
  assign stat.shed_hits      = stat_seq.shed_hits;
  assign stat.spikes_dropped = stat_seq.spikes_dropped;
  assign stat.seq_busy       = stat_seq.seq_busy;

  assign stat.rec_written    = stat_trig.rec_written;
  assign stat.rec_dropped    = stat_trig.rec_dropped;
  assign stat.trig_issued    = stat_trig.trig_issued;
  assign stat.trig_late      = stat_trig.trig_late;
  assign stat.trig_dropped   = stat_trig.trig_dropped;
  assign stat.degraded       = stat_trig.degraded;

  // ==========================================================================
  // HIT PATH
  // ==========================================================================
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    cb_hit_port #(
        .Port      (p),
        .NumPorts  (NumPorts),
        .ChPerPort (ChPerPort),
        .NumCores  (NumCores),
        .NumTargets(NumTargets)
    ) u_hit_port (
        .clk  (clk),
        .rst_n(rst_n),
        .hit  (hit[p]),
        .timer(timer),
        .cfg  (cfg),
        .tbl  (tbl_target[p]),
        .stat (stat_port[p]),
        .smp  (smp[p])
    );
  end

  cb_time_binner #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores)
  ) u_binner (
      .clk         (clk),
      .rst_n       (rst_n),
      .window_start(window_start),
      .window_tag  (window_tag),
      .eos         (eos),
      .timer       (timer),
      .cfg         (cfg),
      .smp         (smp),
      .desc        (desc),
      .pool        (pool),
      .stat        (stat_bin)
  );

  // ==========================================================================
  // NETWORK
  // ==========================================================================
  cb_step_sequencer #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) u_sequencer (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .desc (desc),
      .pool (pool),
      .bus  (bus),
      .ro   (ro),
      .stat (stat_seq)
  );

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    cb_core_slice #(
        .Core      (c),
        .NumPorts  (NumPorts),
        .ChPerPort (ChPerPort),
        .NumCores  (NumCores),
        .CoreLanes (CoreLanes),
        .NumTargets(NumTargets)
    ) u_core (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (cfg),
        .tbl  (tbl_target[NumPorts+c]),
        .bus  (bus_core[c]),
        .ro   (ro_core[c]),
        .stat (stat_core[c])
    );
  end

  cb_readout #(
      .CoreLanes(CoreLanes)
  ) u_readout (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ro   (ro),
      .err  (stat),
      .dec  (dec)
  );

  // ==========================================================================
  // OUTPUT AND HOST
  // ==========================================================================
  cb_trigger_out u_trigger_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .timer  (timer),
      .dec    (dec),
      .axis   (axis),
      .stat   (stat_trig),
      .trigger(trigger)
  );

  cb_regs #(
      .NumPorts  (NumPorts),
      .ChPerPort (ChPerPort),
      .NumCores  (NumCores),
      .CoreLanes (CoreLanes),
      .NumTargets(NumTargets)
  ) u_regs (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb),
      .cfg  (cfg),
      .tbl  (tbl),
      .stat (stat),
      .irq  (irq)
  );

endmodule
