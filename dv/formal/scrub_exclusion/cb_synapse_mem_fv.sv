// Formal harness for macro sharing and scrub write-back in the synapse memory of core 0.
module cb_synapse_mem_fv
  import cb_pkg::*;
#(
    parameter int Core = 0,
    parameter int NumPorts = 2,
    parameter int ChPerPort = 8,
    parameter int NumCores = 2,
    parameter int CoreLanes = 4
) (
    input logic clk,
    input logic rst_n,
    input logic scrub_en,

    // EVENT BUS
    input logic              ev_valid,
    input phase_e            ev_phase,
    input logic   [     7:0] ev_src,
    input logic   [ValW-1:0] ev_value,
    input logic              ev_carry,

    // TABLE HOST
    input logic                tbl_req,
    input logic                tbl_we,
    input logic [   SynAw-1:0] tbl_row,
    input logic [TblDataW-1:0] tbl_wdata
);

  localparam int NumInputs = NumPorts * ChPerPort;
  localparam int L1Neurons = NumCores * CoreLanes;
  localparam bit HostsL2 = Core < NumCores / 2;
  localparam bit HostsRo = Core == NumCores / 2;
  localparam int L2Neurons = NumCores / 2 * CoreLanes;
  localparam int Rows = HostsL2 ? NumInputs + L1Neurons + L2Neurons :
      HostsRo ? NumInputs + L2Neurons : NumInputs;
  localparam int AddrW = $clog2(Rows);

  // ==========================================================================
  // DEVICE UNDER TEST
  // ==========================================================================
  cb_wgt_if #(.CoreLanes(CoreLanes)) wgt ();

  logic                tbl_ack;
  logic [TblDataW-1:0] tbl_rdata;
  logic [         1:0] sec;  // per half row
  logic [         1:0] ded;
  logic                scrub_sec;
  logic                scrub_ded;
  logic                dp_access;
  logic                tbl_access;
  logic                tbl_write;
  logic                scrub_access;
  logic                scrub_write;
  logic                scrub_busy;
  logic [   SynAw-1:0] scrub_row;
  logic [   SynAw-1:0] chk_tbl_row;

  cb_synapse_mem #(
      .Core     (Core),
      .NumPorts (NumPorts),
      .ChPerPort(ChPerPort),
      .NumCores (NumCores),
      .CoreLanes(CoreLanes)
  ) u_syn (
      .clk      (clk),
      .rst_n    (rst_n),
      .scrub_en (scrub_en),
      .ev_valid (ev_valid),
      .ev_phase (ev_phase),
      .ev_src   (ev_src),
      .ev_value (ev_value),
      .ev_carry (ev_carry),
      .tbl_req  (tbl_req),
      .tbl_we   (tbl_we),
      .tbl_row  (tbl_row),
      .tbl_wdata(tbl_wdata),
      .tbl_ack  (tbl_ack),
      .tbl_rdata(tbl_rdata),
      .wgt      (wgt),
      .sec      (sec),
      .ded      (ded),
      .scrub_sec(scrub_sec),
      .scrub_ded(scrub_ded)
  );

  // Arbitration and scrubber state, read by name
  assign dp_access    = u_syn.dp_req;
  assign tbl_access   = u_syn.tbl_access;
  assign tbl_write    = u_syn.tbl_access & u_syn.tbl_we;
  assign scrub_access = u_syn.scrub_grant;
  assign scrub_write  = u_syn.scrub_grant & u_syn.scrub_wr_req;
  assign scrub_busy   = u_syn.scrub_busy;
  assign scrub_row    = SynAw'(u_syn.scrub_row);
  assign chk_tbl_row  = u_syn.tbl_row;

  // ==========================================================================
  // TABLE PROTOCOL
  // ==========================================================================
  // The request holds until its acknowledge and drops for at least the following cycle.
  logic                started = 1'b0;
  logic                past_rst_n;
  logic                past_req;
  logic                past_we;
  logic [   SynAw-1:0] past_row;
  logic [TblDataW-1:0] past_wdata;
  logic                past_ack;

  always_ff @(posedge clk) begin
    started    <= 1'b1;
    past_rst_n <= rst_n;
    past_req   <= tbl_req;
    past_we    <= tbl_we;
    past_row   <= tbl_row;
    past_wdata <= tbl_wdata;
    past_ack   <= tbl_ack;
  end

  always_comb begin
    assume (rst_n == started);
    if (!rst_n) assume (!tbl_req);
    if (started && past_rst_n) begin
      if (past_req && !past_ack) begin
        assume (tbl_req && tbl_we == past_we && tbl_row == past_row && tbl_wdata == past_wdata);
      end
      if (past_ack) assume (!tbl_req);
    end
  end

  // ==========================================================================
  // DATAPATH REFERENCE
  // ==========================================================================
  logic             dp_need;
  logic [SynAw-1:0] dp_row;
  logic             need_d1;
  logic             need_d2;
  logic             need_d3;

  always_comb begin
    dp_need = 1'b0;
    dp_row  = SynAw'(ev_src);
    if (ev_valid) begin
      unique case (ev_phase)
        PhaseL1: dp_need = 1'b1;
        PhaseL2: begin
          dp_need = HostsL2;
          dp_row  = SynAw'(NumInputs) + SynAw'(ev_src);
        end
        PhaseRo: begin
          if (HostsRo) begin
            dp_need = 1'b1;
            dp_row  = SynAw'(NumInputs) + SynAw'(ev_src);
          end else if (HostsL2 && ev_carry) begin
            dp_need = 1'b1;
            dp_row  = SynAw'(NumInputs + L1Neurons) + SynAw'(ev_src);
          end
        end
        default: dp_need = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_d1 <= 1'b0;
      need_d2 <= 1'b0;
      need_d3 <= 1'b0;
    end else begin
      need_d1 <= dp_need;
      need_d2 <= need_d1;
      need_d3 <= need_d2;
    end
  end

  // ==========================================================================
  // SCRUB REFERENCE
  // ==========================================================================
  // A scrub read opens a write-back window for its row. A table write to that row after the read
  // makes the scrubbed copy stale, and neither a write-back nor a DED may follow it.
  logic             scrub_read;
  logic             window_open;
  logic [SynAw-1:0] window_row;
  logic             stale;

  assign scrub_read = scrub_access & !scrub_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= 1'b0;
      window_row  <= '0;
      stale       <= 1'b0;
    end else if (scrub_read) begin
      window_open <= 1'b1;
      window_row  <= scrub_row;
      stale       <= 1'b0;
    end else if (tbl_write && window_open && chk_tbl_row == window_row) begin
      stale <= 1'b1;
    end
  end

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      a_scrub_exclusive : assert (!scrub_access || (!dp_access && !tbl_access));
      a_tbl_exclusive : assert (!tbl_access || !dp_access);
      a_datapath_first :
      assert (!dp_need || (dp_access && u_syn.ram_en && !u_syn.ram_we &&
                                 u_syn.ram_addr == AddrW'(dp_row)));
      a_read_to_weight : assert (wgt.valid == need_d2);
      a_half_flags_from_read : assert ((sec == '0 && ded == '0) || need_d3);
      a_half_flag_one_kind : assert ((sec & ded) == '0);
      a_writeback_while_busy :
      assert (!scrub_write || (scrub_busy && window_open && scrub_row == window_row));
      a_cancelled_no_writeback : assert (!scrub_write || !stale);
      a_cancelled_no_ded : assert (!scrub_ded || !stale);
    end
  end

endmodule
