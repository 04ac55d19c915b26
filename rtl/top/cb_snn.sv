// Cobourg-SNN event-driven spiking trigger engine, top level.
module cb_snn
  import cb_pkg::*;
#(
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    parameter int CoreLanes = CoreLanesFull,
    localparam int NumCh = NumPorts * ChPerPort,
    localparam int NumTargets = NumPorts + NumCores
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
        .tbl  (tbl),
        .stat (stat),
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
      .stat        (stat)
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
      .stat (stat)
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
        .tbl  (tbl),
        .bus  (bus),
        .ro   (ro),
        .stat (stat)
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
      .stat   (stat),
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
