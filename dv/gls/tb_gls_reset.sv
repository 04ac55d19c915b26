// Reset of the synthesized netlist from an all-X start, checked at the control outputs.
module tb_gls_reset;
  parameter int NumPorts = 4;
  localparam int ResetCycles = 8;
  localparam int RunCycles = 200;  // past the 128-cycle init window
  localparam logic [31:0] IdValue = 32'hCB5E_0100;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic [NumPorts-1:0]      hit_valid = '0;
  logic [NumPorts-1:0]      hit_ready;
  logic [NumPorts*32-1:0]   hit_data = '0;
  logic                     window_start = 1'b0;
  logic [4:0]               window_tag = '0;
  logic                     eos = 1'b0;
  logic                     psel = 1'b0;
  logic                     penable = 1'b0;
  logic                     pwrite = 1'b0;
  logic [15:0]              paddr = '0;
  logic [31:0]              pwdata = '0;
  logic [3:0]               pstrb = '0;
  logic [2:0]               pprot = '0;
  logic [31:0]              prdata;
  logic                     pready;
  logic                     pslverr;
  logic                     trigger;
  logic [63:0]              m_axis_tdata;
  logic                     m_axis_tvalid;
  logic                     m_axis_tlast;
  logic                     m_axis_tready = 1'b1;
  logic                     irq;
  int                       errors = 0;

  always #5 clk = ~clk;

  cb_snn u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .hit_valid    (hit_valid),
      .hit_ready    (hit_ready),
      .hit_data     (hit_data),
      .window_start (window_start),
      .window_tag   (window_tag),
      .eos          (eos),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .trigger      (trigger),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tready(m_axis_tready),
      .irq          (irq)
  );

  // CONTROL OUTPUTS
  task automatic check_known(string when);
    logic [NumPorts+5:0] control;
    control = {hit_ready, trigger, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq};
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 10)
        $display("ERROR: control output unknown %s: hit_ready %b trigger %b tvalid %b tlast %b pready %b pslverr %b irq %b",
                 when, hit_ready, trigger, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq);
    end
  endtask

  initial begin
    logic [31:0] id;
    int waited;

    // Reset held for several edges, then every cycle is checked
    repeat (ResetCycles) @(posedge clk);
    #1 check_known($sformatf("in the last reset cycle at %0t", $time));
    @(negedge clk) rst_n = 1'b1;
    repeat (RunCycles) begin
      @(posedge clk);
      #1 check_known($sformatf("after reset at %0t", $time));
    end

    // ID read over APB
    @(negedge clk);
    psel = 1'b1;
    paddr = 16'h000;
    @(negedge clk);
    penable = 1'b1;
    waited = 0;
    while (pready !== 1'b1 && waited < 64) begin
      @(negedge clk);
      waited++;
    end
    id = prdata;
    psel = 1'b0;
    penable = 1'b0;
    if (pready !== 1'b1) begin
      errors++;
      $display("ERROR: no PREADY on the ID read");
    end else if (id !== IdValue) begin
      errors++;
      $display("ERROR: ID read 0x%08h, expected 0x%08h", id, IdValue);
    end

    if (errors == 0) $display("RESULT PASS reset_from_x");
    else $display("RESULT FAIL reset_from_x (%0d errors)", errors);
    $finish;
  end
endmodule
