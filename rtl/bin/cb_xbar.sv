// Sample crossbar: each queue head to the lane that owns its input, seal tokens to all lanes.
module cb_xbar
  import cb_pkg::*;
#(
    parameter  int NumPorts  = NumPortsFull,
    parameter  int ChPerPort = ChPerPortFull,
    localparam int NumLanes  = NumPorts
) (
    // QUEUE HEADS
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

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    sample_t head;
    logic [LaneW-1:0] lane;
    logic [NumLanes-1:0] target;

    assign head = in_data[p];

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

    assign go = in_valid[p] & (&(lane_ready | ~target));
    assign in_ready[p] = go;

    assign out_data[p] = head;
  end

endmodule
