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

// Registers every behavioral RAM array so a test can flip stored bits.
module cb_tb_ram_probe #(
    parameter int Depth = 512,
    parameter int Width = 64
) ();
  // The simulator builds one class per parameter set, so a reference from the class into the
  // RAM reaches only one instance of that set. The class queues the flips instead, and the
  // process of each instance applies its own in the same time step.
  class ram_handle extends cb_tb_pkg::cb_mem_handle;
    int   flip_addr[$];
    int   flip_bit [$];
    event flip_asked;

    virtual function int width();
      return Width;
    endfunction

    virtual function int depth();
      return Depth;
    endfunction

    virtual function void flip(int addr, int bit_index);
      flip_addr.push_back(addr);
      flip_bit.push_back(bit_index);
      ->flip_asked;
    endfunction
  endclass

  ram_handle handle;

  function automatic string path();
    return $sformatf("%m");
  endfunction

  initial begin
    int addr;
    int bit_index;
    handle = new();
    cb_tb_pkg::mem_probes[path()] = handle;
    forever begin
      @(handle.flip_asked);
      while (handle.flip_addr.size() > 0) begin
        addr = handle.flip_addr.pop_front();
        bit_index = handle.flip_bit.pop_front();
        g_behav.mem[addr][bit_index] = ~g_behav.mem[addr][bit_index];
      end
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
  // In Verilator every instance of one parameter set shares a single copy of a class declared in
  // the module, so a method that touched the module's variables would reach one fixed instance.
  // The handle keeps the request, and each instance applies its own.
  class ff_handle extends cb_tb_pkg::cb_mem_handle;
    int addr;
    int bit_index;
    int asked;

    virtual function int width();
      return Width;
    endfunction

    virtual function int depth();
      return Depth;
    endfunction

    // Takes effect at the next rising edge
    virtual function void flip(int addr, int bit_index);
      this.addr = addr;
      this.bit_index = bit_index;
      asked++;
    endfunction
  endclass

  ff_handle handle = new();
  int flips_done;

  // The flip lands one time unit after the edge, so it always follows the RAM's own write of
  // that edge and never races it
  always @(posedge clk) begin
    if (handle.asked != flips_done) begin
      flips_done = handle.asked;
      #1
      cb_ram_ff.mem[handle.addr][handle.bit_index] =
          ~cb_ram_ff.mem[handle.addr][handle.bit_index];
    end
  end

  function automatic string path();
    return $sformatf("%m");
  endfunction

  initial cb_tb_pkg::ff_probes[path()] = handle;
endmodule
