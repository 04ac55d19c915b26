// Monitors bound into the sequencer, the core slices, the readout and the weight RAMs.
module cb_tb_seq_mon (
    input logic        clk,
    input logic        rst_n,
    input logic        mon_step_valid,
    input logic [15:0] mon_step_gsn,
    input logic [31:0] mon_step_start,
    input logic [15:0] mon_step_cycles,
    input logic        mon_step_shed,
    input logic [ 8:0] mon_n_in,
    input logic [ 7:0] mon_n_s1,
    input logic [ 6:0] mon_n_s2
);
  always @(posedge clk) begin
    if (rst_n && mon_step_valid) begin
      cb_tb_pkg::hooks.step(int'(mon_step_gsn), int'(mon_step_start), int'(mon_step_cycles),
                            mon_step_shed, int'(mon_n_in), int'(mon_n_s1), int'(mon_n_s2));
    end
  end
endmodule

module cb_tb_core_mon #(
    parameter int Core = 0,
    parameter int CoreLanes = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       mon_wb_valid,
    input logic [          1:0]       mon_wb_layer,
    input logic [CoreLanes-1:0][15:0] mon_wb_row,
    input logic                       mon_fire_valid,
    input logic [          1:0]       mon_fire_layer,
    input logic [CoreLanes-1:0]       mon_fire_spikes
);
  always @(posedge clk) begin
    if (rst_n && mon_wb_valid) begin
      automatic string row = "";
      for (int l = 0; l < CoreLanes; l++) begin
        row = {row, (l == 0) ? "" : " ", $sformatf("%04h", mon_wb_row[l])};
      end
      cb_tb_pkg::hooks.write_back(Core, int'(mon_wb_layer), row);
    end
    if (rst_n && mon_fire_valid) begin
      automatic logic [15:0] padded = 16'(mon_fire_spikes);
      automatic string digits = "";
      for (int d = (CoreLanes + 3) / 4 - 1; d >= 0; d--) begin
        digits = {digits, $sformatf("%1h", padded[4*d+:4])};
      end
      cb_tb_pkg::hooks.fire(Core, int'(mon_fire_layer), digits);
    end
  end
endmodule

module cb_tb_readout_mon #(
    parameter int CoreLanes = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       mon_ro_valid,
    input logic [CoreLanes-1:0][15:0] mon_ro_values
);
  always @(posedge clk) begin
    if (rst_n && mon_ro_valid) begin
      automatic string row = "";
      for (int l = 0; l < CoreLanes; l++) begin
        row = {row, (l == 0) ? "" : " ", $sformatf("%04h", mon_ro_values[l])};
      end
      cb_tb_pkg::hooks.readout(row);
    end
  end
endmodule

// ==========================================================================
// FLIP PROBES
// ==========================================================================
// In Verilator a class declared in a module has one copy for each parameter set, and its methods
// reach one fixed instance of that set. The handle is therefore declared in a package and only
// queues the flips, and each probe applies the flips of its handle from its process.
package cb_tb_flip_pkg;
  typedef struct {
    int addr;
    int bit_index;
  } flip_t;

  class flip_handle extends cb_tb_pkg::cb_mem_handle;
    local int rows;
    local int bits;
    flip_t asked[$];

    function new(int depth, int width);
      rows = depth;
      bits = width;
    endfunction

    virtual function int width();
      return bits;
    endfunction

    virtual function int depth();
      return rows;
    endfunction

    virtual function void flip(int addr, int bit_index);
      asked.push_back('{addr, bit_index});
    endfunction
  endclass
endpackage

// Registers every behavioral RAM array so a test can flip stored bits.
module cb_tb_ram_probe #(
    parameter int Depth = 512,
    parameter int Width = 64
) ();
  cb_tb_flip_pkg::flip_handle handle = new(Depth, Width);
  cb_tb_flip_pkg::flip_t      flip;

  initial cb_tb_pkg::mem_probes[$sformatf("%m")] = handle;

  // Tests ask for flips at a falling edge, so the queue is read one time unit after that edge and
  // never races them. The flips land before the read of the coming rising edge.
  always @(negedge cb_ram_1p.clk) begin
    #1;
    while (handle.asked.size() > 0) begin
      flip = handle.asked.pop_front();
      g_behav.mem[flip.addr][flip.bit_index] ^= 1'b1;
    end
  end
endmodule

// Registers every flip-flop RAM, so a test can flip a stored membrane bit.
module cb_tb_ff_probe #(
    parameter int Depth = 16,
    parameter int Width = 32
) (
    input logic clk
);
  cb_tb_flip_pkg::flip_handle handle = new(Depth, Width);
  cb_tb_flip_pkg::flip_t      flip;

  initial cb_tb_pkg::ff_probes[$sformatf("%m")] = handle;

  // Flips asked before a rising edge land one time unit after it, so they follow the store's own
  // write of that edge and never race it
  always @(posedge clk) begin
    if (handle.asked.size() > 0) begin
      #1;
      while (handle.asked.size() > 0) begin
        flip = handle.asked.pop_front();
        cb_ram_ff.mem[flip.addr][flip.bit_index] ^= 1'b1;
      end
    end
  end
endmodule
