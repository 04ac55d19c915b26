// Top-level testbench: engine, pin monitors, stimulus log and watchdog.
module tb_cb_snn;
  import cb_pkg::*;
  import cb_tb_pkg::*;

  parameter int NumPorts = NumPortsFull;
  parameter int ChPerPort = ChPerPortFull;
  parameter int NumCores = NumCoresFull;
  parameter int CoreLanes = CoreLanesFull;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  cb_tb_pins_if pins (.clk(clk));

  // ==========================================================================
  // ENGINE
  // ==========================================================================
  logic [NumPorts-1:0] dut_hit_ready;

  // A netlist has its sizes fixed and no parameters
`ifdef CB_GLS
  cb_snn u_dut (
`else
  cb_snn #(
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) u_dut (
`endif
      .clk          (clk),
      .rst_n        (pins.rst_n),
      .hit_valid    (pins.hit_valid[NumPorts-1:0]),
      .hit_ready    (dut_hit_ready),
      .hit_data     (pins.hit_data[NumPorts-1:0]),
      .window_start (pins.window_start),
      .window_tag   (pins.window_tag),
      .eos          (pins.eos),
      .psel         (pins.psel),
      .penable      (pins.penable),
      .pwrite       (pins.pwrite),
      .paddr        (pins.paddr),
      .pwdata       (pins.pwdata),
      .pstrb        (pins.pstrb),
      .pprot        (pins.pprot),
      .prdata       (pins.prdata),
      .pready       (pins.pready),
      .pslverr      (pins.pslverr),
      .trigger      (pins.trigger),
      .m_axis_tdata (pins.m_axis_tdata),
      .m_axis_tvalid(pins.m_axis_tvalid),
      .m_axis_tlast (pins.m_axis_tlast),
      .m_axis_tready(pins.m_axis_tready),
      .irq          (pins.irq)
  );

  always_comb begin
    pins.hit_ready = '0;
    pins.hit_ready[NumPorts-1:0] = dut_hit_ready;
  end

  // ==========================================================================
  // PIN MONITOR AND STIMULUS LOG
  // ==========================================================================
  int last_tready;
  logic axis_stalled;
  logic [RecW-1:0] axis_held;
  int watchdog_limit = 400000;
  int reset_cycle = 0;  // cycles of the current reset, from the first edge with rst_n low
  string watchdog_stim[$];
  string watchdog_path;

  always @(posedge clk) begin
    if (!pins.rst_n) begin
      // A trigger issued in the first reset cycle still pulses and belongs to the segment
      if (segment_live && pins.trigger) obs_trig.push_back(pins.next_cycle);
      if (segment_live) close_segment(pins.cycle_now);
      pins.next_cycle <= 0;
      pins.cycle_now  <= -1;
      pins.in_reset   <= 1'b1;
      pins.hit_taken  <= '0;
      pins.apb_done   <= 1'b0;
      stim_lines.delete();
      obs_rec.delete();
      obs_rec_cycle.delete();
      obs_trig.delete();
      hooks.clear();
      last_tready = -1;
      axis_stalled <= 1'b0;
      check(pins.hit_ready == '0, $sformatf("hit_ready high in reset cycle %0d", reset_cycle));
      check(!pins.m_axis_tvalid, $sformatf("m_axis_tvalid high in reset cycle %0d", reset_cycle));
      check(!pins.pready, $sformatf("pready high in reset cycle %0d", reset_cycle));
      check(!pins.pslverr, $sformatf("pslverr high in reset cycle %0d", reset_cycle));
      if (reset_cycle > 0)
        check(pins.trigger === 1'b0, $sformatf("trigger not low in reset cycle %0d", reset_cycle));
      reset_cycle <= reset_cycle + 1;
    end else begin
      automatic int cycle = pins.next_cycle;
      segment_live = 1;
      pins.cycle_now  <= cycle;
      pins.next_cycle <= cycle + 1;
      pins.in_reset   <= 1'b0;
      reset_cycle <= 0;

      // APB completion, PSTRB on writes only
      if (pins.psel && pins.penable && pins.pready) begin
        if (pins.pwrite)
          stim($sformatf("APB %0d W %04h %08h %0d %h", cycle, pins.paddr, pins.pwdata,
                         pins.pslverr, pins.pstrb));
        else
          stim($sformatf("APB %0d R %04h %08h %0d", cycle, pins.paddr, pins.prdata, pins.pslverr));
      end
      pins.apb_done  <= pins.psel && pins.penable && pins.pready;
      pins.apb_rdata <= pins.prdata;
      pins.apb_err   <= pins.pslverr;

      // Timing system
      if (pins.window_start) stim($sformatf("WS %0d %0d", cycle, pins.window_tag));
      if (pins.eos) stim($sformatf("EOS %0d", cycle));

      // Hits
      for (int p = 0; p < NumPorts; p++) begin
        if (pins.hit_valid[p] && pins.hit_ready[p]) begin
          stim($sformatf("HIT %0d %0d %08h", cycle, p, pins.hit_data[p]));
        end
        if (cycle < InitCycles)
          check(!pins.hit_ready[p], $sformatf("hit_ready[%0d] high in init cycle %0d", p, cycle));
      end
      pins.hit_taken <= pins.hit_valid & pins.hit_ready;

      // Records
      if (int'(pins.m_axis_tready) != last_tready) begin
        stim($sformatf("TREADY %0d %0d", cycle, pins.m_axis_tready));
        last_tready = int'(pins.m_axis_tready);
      end
      if (axis_stalled) begin
        check(pins.m_axis_tvalid, $sformatf("TVALID dropped before TREADY in cycle %0d", cycle));
        check(pins.m_axis_tdata == axis_held, $sformatf(
              "TDATA changed while stalled in cycle %0d", cycle));
      end
      axis_stalled <= pins.m_axis_tvalid && !pins.m_axis_tready;
      axis_held <= pins.m_axis_tdata;
      if (pins.m_axis_tvalid && pins.m_axis_tready) begin
        obs_rec.push_back($sformatf("%016h", pins.m_axis_tdata));
        obs_rec_cycle.push_back(cycle);
        check(pins.m_axis_tlast, $sformatf("TLAST low on the record of cycle %0d", cycle));
      end

      if (pins.trigger) obs_trig.push_back(cycle);

      if (cycle >= watchdog_limit) begin
        $display("ERROR: watchdog, test still running at cycle %0d", cycle);
        $display("RESULT FAIL watchdog");
        all_stim(watchdog_stim);
        if (!$value$plusargs("stim=%s", watchdog_path)) watchdog_path = "stim.log";
        void'(write_lines(watchdog_path, watchdog_stim));
        $finish;
      end
    end
  end

  // ==========================================================================
  // TEST
  // ==========================================================================
`ifndef CB_GLS
  cb_tb_binds u_binds ();
`endif

  initial begin
    cb_tb_tests_pkg::cb_tb_env env;
    num_ports   = NumPorts;
    ch_per_port = ChPerPort;
    num_cores   = NumCores;
    core_lanes  = CoreLanes;
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    env = new(pins);
    env.main();
  end

endmodule
