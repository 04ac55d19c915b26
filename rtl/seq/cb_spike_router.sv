// Spike router: turns a registered spike row into one event per cycle, lowest index first.
module cb_spike_router #(
    parameter int NumCores = cb_pkg::NumCoresFull,
    parameter int CoreLanes = cb_pkg::CoreLanesFull,
    localparam int Width = NumCores * CoreLanes,
    localparam int IdxW = $clog2(Width),
    localparam int CapW = 8,
    localparam int CountW = $clog2(Width + 1)
) (
    input logic clk,
    input logic rst_n,

    // ROUTING
    input logic                               active,
    input logic                               first,   // first cycle of the phase, take spikes
    input logic [NumCores-1:0][CoreLanes-1:0] spikes,
    input logic                               cap_en,
    input logic [    CapW-1:0]                cap,

    // EVENTS
    output logic            emit,
    output logic [IdxW-1:0] index,
    output logic            done,   // nothing left to issue this phase

    // SPIKES LEFT BEHIND THE CAP, three cycles behind the pending row
    output logic [CountW-1:0] left_count
);

  localparam int NibbleW = 4;
  localparam int NibblesPerCore = CoreLanes / NibbleW;
  localparam int NumNibbles = NumCores * NibblesPerCore;
  localparam int CoreCountW = $clog2(CoreLanes + 1);

  if (CoreLanes % NibbleW != 0) begin : g_lanes_check
    $error("CoreLanes must be a multiple of four");
  end

  logic [Width-1:0] pending_q;
  logic [Width-1:0] source;
  logic [Width-1:0] below;  // some lower bit of source is set
  logic [Width-1:0] lowest;
  logic [ CapW-1:0] issued_q;
  logic [ CapW-1:0] issued;
  logic             capped;

  // ==========================================================================
  // FIND FIRST SET
  // ==========================================================================
  assign source = first ? spikes : pending_q;

  // Log-depth prefix OR, so the search stays within one cycle at 128 bits
  always_comb begin
    below = source << 1;
    for (int s = 1; s < Width; s = s * 2) begin
      below = below | (below << s);
    end
  end

  assign lowest = source & ~below;

  always_comb begin
    index = '0;
    for (int b = 0; b < IdxW; b++) begin
      logic [Width-1:0] select;
      for (int i = 0; i < Width; i++) begin
        select[i] = ((i >> b) & 1) == 1;
      end
      index[b] = |(lowest & select);
    end
  end

  // ==========================================================================
  // CAP AND PENDING ROW
  // ==========================================================================
  assign issued = first ? '0 : issued_q;
  assign capped = cap_en && (issued == cap);
  assign done   = active && ((source == '0) || capped);
  assign emit   = active && !done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      issued_q  <= '0;
    end else if (active) begin
      pending_q <= emit ? (source & ~lowest) : source;
      issued_q  <= issued + CapW'(emit);
    end
  end

  // ==========================================================================
  // LEFT COUNT
  // ==========================================================================
  // The pending row freezes once the phase is done, so a pipelined count is ready well
  // before the phase's compare.
  logic [NumNibbles-1:0][           2:0] nibble_q;
  logic [  NumCores-1:0][CoreCountW-1:0] core_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nibble_q   <= '0;
      core_q     <= '0;
      left_count <= '0;
    end else begin
      for (int n = 0; n < NumNibbles; n++) begin
        nibble_q[n] <= 3'(pending_q[n*NibbleW]) + 3'(pending_q[n*NibbleW+1])
            + 3'(pending_q[n*NibbleW+2]) + 3'(pending_q[n*NibbleW+3]);
      end

      for (int c = 0; c < NumCores; c++) begin
        logic [CoreCountW-1:0] sum;
        sum = '0;
        for (int n = 0; n < NibblesPerCore; n++) begin
          sum = sum + CoreCountW'(nibble_q[c*NibblesPerCore+n]);
        end
        core_q[c] <= sum;
      end

      begin
        logic [CountW-1:0] total;
        total = '0;
        for (int c = 0; c < NumCores; c++) begin
          total = total + CountW'(core_q[c]);
        end
        left_count <= total;
      end
    end
  end

endmodule
