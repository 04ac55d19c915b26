// Sample crossbar: each port's samples to the lane that owns the input, seal tokens to all lanes.
module cb_xbar
  import cb_pkg::*;
#(
    parameter  int NumPorts  = NumPortsFull,
    parameter  int ChPerPort = ChPerPortFull,
    localparam int NumLanes  = NumPorts
) (
    input logic clk,
    input logic rst_n,

    // PORT SIDE
    input  logic    [NumPorts-1:0] in_valid,
    output logic    [NumPorts-1:0] in_ready,
    input  sample_t [NumPorts-1:0] in_data,

    // LANE SIDE, one stream per lane and source port
    output logic    [NumLanes-1:0][NumPorts-1:0] out_valid,
    input  logic    [NumLanes-1:0][NumPorts-1:0] out_ready,
    output sample_t [NumPorts-1:0]               out_data
);

  localparam int LocalW = $clog2(ChPerPort);
  localparam int LaneW = (NumLanes > 1) ? $clog2(NumLanes) : 1;
  localparam int Depth = 2;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    // INPUT BUFFER
    // Two entries keep full throughput with a registered ready towards the port.
    sample_t entry_q[Depth];
    logic [1:0] count_q;
    logic wr_sel_q;
    logic rd_sel_q;
    logic push;
    logic pop;
    sample_t head;
    logic [LaneW-1:0] lane;
    logic [NumLanes-1:0] target;

    assign in_ready[p] = (count_q != 2'd2);
    assign push = in_valid[p] & in_ready[p];
    assign head = entry_q[rd_sel_q];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q  <= '0;
        wr_sel_q <= 1'b0;
        rd_sel_q <= 1'b0;
      end else begin
        if (push) wr_sel_q <= ~wr_sel_q;
        if (pop) rd_sel_q <= ~rd_sel_q;
        count_q <= count_q + {1'b0, push} - {1'b0, pop};
      end
    end

    always_ff @(posedge clk) begin
      if (push) entry_q[wr_sel_q] <= in_data[p];
    end

    // ROUTING
    // A seal token leaves only when every lane takes it in the same cycle.
    logic [NumLanes-1:0] lane_ready;
    logic go;

    assign lane = LaneW'(head.input_idx >> LocalW);

    for (genvar k = 0; k < NumLanes; k++) begin : g_lane
      assign target[k] = (head.kind == SmpSeal) | (lane == LaneW'(k));
      assign lane_ready[k] = out_ready[k][p];
      assign out_valid[k][p] = go & target[k];
    end

    assign go = (count_q != 2'd0) & (&(lane_ready | ~target));
    assign pop = go;

    assign out_data[p] = head;
  end

endmodule
