// Indirect table commands with range and pooling fan-in checks.
module cb_table_access
  import cb_pkg::*;
#(
    parameter int NumPorts   = NumPortsFull,
    parameter int ChPerPort  = ChPerPortFull,
    parameter int NumCores   = NumCoresFull,
    parameter int CoreLanes  = CoreLanesFull,
    parameter int NumTargets = NumPortsFull + NumCoresFull
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  tbl_sel_e                     table_sel,    // TBL_INDEX table field
    input  logic          [ TblIdxW-1:0] index,        // TBL_INDEX index field
    input  logic          [TblDataW-1:0] wdata,        // TBL_DATA0..3
    output logic                         index_ok,
    input  logic                         start,        // accepted TBL_CMD
    input  logic                         start_write,
    output logic                         done,         // command ends this cycle
    output logic                         refused,      // with done, fan-in or input refusal
    output logic                         rdata_valid,  // with done, read data for TBL_DATA0..3
    output logic          [TblDataW-1:0] rdata,
    output logic                         busy,
           cb_tbl_if.host                tbl
);

  // ==========================================================================
  // GEOMETRY
  // ==========================================================================
  localparam int NumCh = NumPorts * ChPerPort;
  localparam int NumInputs = NumCh;
  localparam int L1Size = NumCores * CoreLanes;
  localparam int L2Size = (NumCores / 2) * CoreLanes;
  localparam int RoSize = CoreLanes;
  localparam int RoCore = NumCores / 2;
  localparam int MaxFanIn = 4;
  localparam int FanInW = 3;
  localparam int InAw = (NumInputs > 1) ? $clog2(NumInputs) : 1;
  localparam int ChAw = (NumCh > 1) ? $clog2(NumCh) : 1;
  localparam int RowW = SynAw;
  localparam int CoreW = TblIdxW - SynAw;
  localparam int NrnW = 8;
  localparam int LayerW = TblIdxW - NrnW;

  // ==========================================================================
  // RANGE CHECK
  // ==========================================================================
  logic [CoreW-1:0] weight_core;
  logic [RowW-1:0] weight_row;
  logic [LayerW-1:0] neuron_layer;
  logic [NrnW-1:0] neuron;
  logic [RowW:0] row_limit;
  logic [NrnW:0] neuron_limit;

  assign weight_core = index[TblIdxW-1:SynAw];
  assign weight_row = index[SynAw-1:0];
  assign neuron_layer = index[TblIdxW-1:NrnW];
  assign neuron = index[NrnW-1:0];

  // Synapse rows: W1 everywhere, then W2 and Wrec in layer 2 cores or W3 in the readout core
  always_comb begin
    if (32'(weight_core) < NumCores / 2) row_limit = (RowW + 1)'(NumInputs + L1Size + L2Size);
    else if (32'(weight_core) == RoCore) row_limit = (RowW + 1)'(NumInputs + L2Size);
    else row_limit = (RowW + 1)'(NumInputs);
  end

  always_comb begin
    case (neuron_layer)
      LayerW'(LayerL1): neuron_limit = (NrnW + 1)'(L1Size);
      LayerW'(LayerL2): neuron_limit = (NrnW + 1)'(L2Size);
      LayerW'(LayerRo): neuron_limit = (NrnW + 1)'(RoSize);
      default:          neuron_limit = '0;
    endcase
  end

  always_comb begin
    case (table_sel)
      TblChannel: index_ok = 32'(index) < NumCh;
      TblWeight:  index_ok = 32'(weight_core) < NumCores && (RowW + 1)'(weight_row) < row_limit;
      TblNeuron:  index_ok = (NrnW + 1)'(neuron) < neuron_limit;
      default:    index_ok = 1'b0;
    endcase
  end

  // ==========================================================================
  // POOLING MAP COPY
  // ==========================================================================
  // The registers keep their own copy of every channel's mapped bit and input, and a count of
  // mapped channels per input, so that a fifth channel is refused before the hit port sees it.
  logic [  ChAw-1:0] channel;
  logic              new_mapped;
  logic [   InW-1:0] new_input;
  logic              new_input_ok;
  logic [ NumCh-1:0] mapped_q;
  logic [   InW-1:0] copy_input;
  logic [FanInW-1:0] fan_in_q     [NumInputs];
  logic              update_q;

  assign channel = index[ChAw-1:0];
  assign new_mapped = wdata[ChMappedBit];
  assign new_input = wdata[ChInputLsb+:InW];
  assign new_input_ok = 32'(new_input) < NumInputs;

  cb_ram_ff #(
      .Depth(NumCh),
      .Width(InW)
  ) u_input_copy (
      .clk    (clk),
      .wr_en  (update_q),
      .wr_addr(channel),
      .wr_data(new_input),
      .rd_addr(channel),
      .rd_data(copy_input)
  );

  // ==========================================================================
  // COMMAND SEQUENCE
  // ==========================================================================
  typedef enum logic [1:0] {
    TblIdle,
    TblCheck,
    TblRequest
  } tbl_state_e;

  tbl_state_e              state_q;
  logic                    write_q;
  logic                    channel_write_q;
  logic                    old_mapped_q;
  logic       [   InW-1:0] old_input_q;
  logic       [FanInW-1:0] new_count_q;
  logic                    grows;
  logic                    shrinks;
  logic                    fan_in_refused;
  logic                    acked;

  assign grows = new_mapped & ~(old_mapped_q & old_input_q == new_input);
  assign shrinks = old_mapped_q & ~(new_mapped & old_input_q == new_input);
  assign fan_in_refused = new_mapped & (~new_input_ok | (grows & new_count_q >= FanInW'(MaxFanIn)));
  assign acked = state_q == TblRequest && |tbl.ack;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= TblIdle;
      write_q         <= 1'b0;
      channel_write_q <= 1'b0;
      old_mapped_q    <= 1'b0;
      old_input_q     <= '0;
      new_count_q     <= '0;
    end else begin
      case (state_q)
        TblIdle: begin
          if (start) begin
            write_q         <= start_write;
            channel_write_q <= start_write & (table_sel == TblChannel);
            old_mapped_q    <= mapped_q[channel];
            old_input_q     <= copy_input;
            new_count_q     <= new_input_ok ? fan_in_q[new_input[InAw-1:0]] : '0;
            state_q         <= (start_write && table_sel == TblChannel) ? TblCheck : TblRequest;
          end
        end
        TblCheck: begin
          state_q <= fan_in_refused ? TblIdle : TblRequest;
        end
        TblRequest: begin
          if (|tbl.ack) state_q <= TblIdle;
        end
        default: state_q <= TblIdle;
      endcase
    end
  end

  // Fan-in bookkeeping, one cycle after the hit port acknowledges the channel write. The
  // acknowledge is registered first, so the table bus input never drives the write enables of
  // the whole copy. The next command samples the copy two cycles after the acknowledge at the
  // earliest, and index and data cannot change before that either.
  always_ff @(posedge clk) begin
    if (!rst_n) update_q <= 1'b0;
    else update_q <= acked & channel_write_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mapped_q <= '0;
      for (int i = 0; i < NumInputs; i++) fan_in_q[i] <= '0;
    end else if (update_q) begin
      mapped_q[channel] <= new_mapped;
      if (shrinks) fan_in_q[old_input_q[InAw-1:0]] <= fan_in_q[old_input_q[InAw-1:0]] - 1'b1;
      if (grows) fan_in_q[new_input[InAw-1:0]] <= fan_in_q[new_input[InAw-1:0]] + 1'b1;
    end
  end

  // ==========================================================================
  // TABLE BUS
  // ==========================================================================
  always_comb begin
    rdata = '0;
    for (int t = 0; t < NumTargets; t++) begin
      if (tbl.ack[t]) rdata = rdata | tbl.rdata[t];
    end
  end

  assign tbl.req = state_q == TblRequest;
  assign tbl.we = write_q;
  assign tbl.sel = table_sel;
  assign tbl.index = index;
  assign tbl.wdata = wdata;

  assign done = acked | (state_q == TblCheck && fan_in_refused);
  assign refused = state_q == TblCheck;
  assign rdata_valid = acked & ~write_q;
  assign busy = state_q != TblIdle;

endmodule
