// Per-core weight store with SECDED, shared by the datapath, the table port and the scrubber.
module cb_synapse_mem
  import cb_pkg::*;
  import cb_secded_pkg::*;
#(
    parameter int Core = 0,
    parameter int NumPorts = NumPortsFull,
    parameter int ChPerPort = ChPerPortFull,
    parameter int NumCores = NumCoresFull,
    parameter int CoreLanes = CoreLanesFull
) (
    input logic clk,
    input logic rst_n,
    input logic scrub_en,

    // EVENTS
    input logic              ev_valid,
    input phase_e            ev_phase,
    input logic   [     7:0] ev_src,
    input logic   [ValW-1:0] ev_value,
    input logic              ev_carry,

    // TABLE PORT
    input  logic                tbl_req,
    input  logic                tbl_we,
    input  logic [   SynAw-1:0] tbl_row,
    input  logic [TblDataW-1:0] tbl_wdata,
    output logic                tbl_ack,
    output logic [TblDataW-1:0] tbl_rdata,

    cb_wgt_if.mem wgt,

    // ERRORS
    output logic [1:0] sec,  // per half row
    output logic [1:0] ded,
    output logic scrub_sec,
    output logic scrub_ded
);

  localparam int NumInputs = NumPorts * ChPerPort;
  localparam int L1Neurons = NumCores * CoreLanes;
  localparam int L2Neurons = NumCores / 2 * CoreLanes;
  localparam int RoCore = NumCores / 2;
  localparam bit HostsL2 = Core < RoCore;
  localparam bit HostsRo = Core == RoCore;
  localparam int Rows = HostsL2 ? NumInputs + L1Neurons + L2Neurons :
      HostsRo ? NumInputs + L2Neurons : NumInputs;
  localparam int Depth = 2 ** $clog2(Rows);
  localparam int AddrW = $clog2(Depth);
  localparam int HalfLanes = DataW / WgtW;

  localparam logic [SynAw-1:0] W2Base = SynAw'(NumInputs);
  localparam logic [SynAw-1:0] WrecBase = SynAw'(NumInputs + L1Neurons);
  localparam logic [SynAw-1:0] W3Base = SynAw'(NumInputs);

  // ==========================================================================
  // DATAPATH REQUEST
  // ==========================================================================
  logic             dp_req;
  logic             dp_spike;
  logic             dp_carry;
  // The top row bit is unused in a core with a 256-row macro.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SynAw-1:0] dp_row;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    dp_req   = 1'b0;
    dp_spike = 1'b1;
    dp_carry = 1'b0;
    dp_row   = {1'b0, ev_src};
    if (ev_valid) begin
      unique case (ev_phase)
        PhaseL1: begin
          dp_req   = 1'b1;
          dp_spike = 1'b0;
        end
        PhaseL2: begin
          dp_req = HostsL2;
          dp_row = W2Base + {1'b0, ev_src};
        end
        PhaseRo: begin
          if (HostsRo) begin
            dp_req = 1'b1;
            dp_row = W3Base + {1'b0, ev_src};
          end else if (HostsL2 && ev_carry) begin
            dp_req   = 1'b1;
            dp_carry = 1'b1;
            dp_row   = WrecBase + {1'b0, ev_src};
          end
        end
        default: dp_req = 1'b0;
      endcase
    end
  end

  // ==========================================================================
  // ARBITRATION
  // ==========================================================================
  // Priority is datapath, then table, then scrubber. Table rows past the macro depth are
  // acknowledged without an access.
  logic                tbl_busy_q;
  logic                tbl_go;
  logic                tbl_in_range;
  logic                tbl_access;
  logic                scrub_rd_req;
  logic                scrub_wr_req;
  logic [   AddrW-1:0] scrub_row;
  logic [RowDataW-1:0] scrub_wdata;
  logic                scrub_grant;
  logic                scrub_busy;

  assign tbl_in_range = {1'b0, tbl_row} < (SynAw + 1)'(Depth);
  assign tbl_go = tbl_req & ~tbl_busy_q & ~dp_req;
  assign tbl_access = tbl_go & tbl_in_range;
  assign scrub_grant = (scrub_rd_req | scrub_wr_req) & ~dp_req & ~tbl_go;

  logic                ram_en;
  logic                ram_we;
  logic [   AddrW-1:0] ram_addr;
  logic [RowDataW-1:0] wr_data;
  logic [ 2*DataW-1:0] rd_data;
  logic [2*CheckW-1:0] wr_check;
  logic [2*CheckW-1:0] rd_check;

  // The write data select leaves out the datapath request: a datapath access never writes, so
  // the select equals tbl_go in every write, and the event inputs stay off the path into the
  // data and check macros.
  logic wr_sel_tbl;

  assign wr_sel_tbl = tbl_req & ~tbl_busy_q;
  assign ram_en     = dp_req | tbl_access | scrub_grant;
  assign ram_we     = ~dp_req & (tbl_go ? tbl_we : scrub_wr_req);
  assign ram_addr   = dp_req ? dp_row[AddrW-1:0] : tbl_go ? tbl_row[AddrW-1:0] : scrub_row;
  assign wr_data    = wr_sel_tbl ? tbl_wdata : scrub_wdata;

  // ==========================================================================
  // MACROS
  // ==========================================================================
  // Each source is encoded ahead of the write select. The select follows the table index
  // decode, and an encoder behind it missed setup at the check macro after layout.
  logic [2*CheckW-1:0] tbl_check;
  logic [2*CheckW-1:0] scrub_check;

  for (genvar h = 0; h < 2; h++) begin : g_enc
    cb_secded_enc u_enc_tbl (
        .data (tbl_wdata[h*DataW+:DataW]),
        .check(tbl_check[h*CheckW+:CheckW])
    );
    cb_secded_enc u_enc_scrub (
        .data (scrub_wdata[h*DataW+:DataW]),
        .check(scrub_check[h*CheckW+:CheckW])
    );
  end

  assign wr_check = wr_sel_tbl ? tbl_check : scrub_check;

  cb_ram_1p #(
      .Depth(Depth),
      .Width(DataW)
  ) u_ram_data0 (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(wr_data[DataW-1:0]),
      .rdata(rd_data[DataW-1:0])
  );

  cb_ram_1p #(
      .Depth(Depth),
      .Width(DataW)
  ) u_ram_data1 (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(wr_data[2*DataW-1:DataW]),
      .rdata(rd_data[2*DataW-1:DataW])
  );

  cb_ram_1p #(
      .Depth(Depth),
      .Width(2 * CheckW)
  ) u_ram_check (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(wr_check),
      .rdata(rd_check)
  );

  // ==========================================================================
  // READ PIPELINE
  // ==========================================================================
  typedef enum logic [1:0] {
    ReadNone,
    ReadDatapath,
    ReadTable,
    ReadScrub
  } read_src_e;

  read_src_e p1_src_q;
  read_src_e p2_src_q;
  logic p1_spike_q;
  logic p1_carry_q;
  logic [ValW-1:0] p1_value_q;
  logic p2_spike_q;
  logic p2_carry_q;
  logic [ValW-1:0] p2_value_q;
  logic [2*DataW-1:0] rd_data_q;
  logic [2*CheckW-1:0] rd_check_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_src_q <= ReadNone;
      p2_src_q <= ReadNone;
    end else begin
      if (dp_req) p1_src_q <= ReadDatapath;
      else if (tbl_access && !tbl_we) p1_src_q <= ReadTable;
      else if (scrub_grant && scrub_rd_req) p1_src_q <= ReadScrub;
      else p1_src_q <= ReadNone;
      p2_src_q <= p1_src_q;
    end
  end

  always_ff @(posedge clk) begin
    p1_spike_q <= dp_spike;
    p1_carry_q <= dp_carry;
    p1_value_q <= ev_value;
    p2_spike_q <= p1_spike_q;
    p2_carry_q <= p1_carry_q;
    p2_value_q <= p1_value_q;
  end

  // The macro output is registered before any logic because of its access time.
  always_ff @(posedge clk) begin
    if (p1_src_q != ReadNone) begin
      rd_data_q  <= rd_data;
      rd_check_q <= rd_check;
    end
  end

  // ==========================================================================
  // CORRECTION
  // ==========================================================================
  logic [2*DataW-1:0] fixed_data;
  logic [1:0] half_single;
  logic [1:0] half_double;

  for (genvar h = 0; h < 2; h++) begin : g_dec
    cb_secded_dec u_dec (
        .data     (rd_data_q[h*DataW+:DataW]),
        .check    (rd_check_q[h*CheckW+:CheckW]),
        .corrected(fixed_data[h*DataW+:DataW]),
        .single   (half_single[h]),
        .double   (half_double[h])
    );
  end

  assign wgt.valid = p2_src_q == ReadDatapath;
  assign wgt.spike = p2_spike_q;
  assign wgt.carry = p2_carry_q;
  assign wgt.value = p2_value_q;

  // The multiply starts on the raw weights and the neuron core adds the correction term, so
  // the syndrome decode runs beside the multiplier instead of in front of it.
  always_comb begin
    for (int l = 0; l < CoreLanes; l++) begin
      wgt.weight[l] = rd_data_q[l*WgtW+:WgtW];
      wgt.flip[l]   = fixed_data[l*WgtW+:WgtW] ^ rd_data_q[l*WgtW+:WgtW];
      wgt.drop[l]   = half_double[l/HalfLanes];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sec <= '0;
      ded <= '0;
    end else begin
      sec <= {2{wgt.valid}} & half_single;
      ded <= {2{wgt.valid}} & half_double;
    end
  end

  // ==========================================================================
  // TABLE PORT
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl_busy_q <= 1'b0;
      tbl_ack    <= 1'b0;
    end else begin
      if (tbl_go) tbl_busy_q <= 1'b1;
      else if (tbl_ack) tbl_busy_q <= 1'b0;
      tbl_ack <= (tbl_go & (tbl_we | ~tbl_in_range)) | (p2_src_q == ReadTable);
    end
  end

  // Read data of a half row with a double error is returned as stored.
  always_ff @(posedge clk) begin
    if (tbl_go) tbl_rdata <= '0;
    else if (p2_src_q == ReadTable) tbl_rdata <= fixed_data;
  end

  // ==========================================================================
  // SCRUBBER
  // ==========================================================================
  cb_scrubber #(
      .Rows (Rows),
      .AddrW(AddrW)
  ) u_scrub (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (scrub_en),
      .rd_req        (scrub_rd_req),
      .wr_req        (scrub_wr_req),
      .row           (scrub_row),
      .wdata         (scrub_wdata),
      .grant         (scrub_grant),
      .decoded_data  (fixed_data),
      .decoded_single(|half_single),
      .decoded_double(|half_double),
      .load_valid    (tbl_access & tbl_we),
      .load_row      (tbl_row[AddrW-1:0]),
      .busy          (scrub_busy),
      .scrub_sec     (scrub_sec),
      .scrub_ded     (scrub_ded)
  );

endmodule
