// Pin-level view of the engine for the testbench drivers and monitors.
interface cb_tb_pins_if (
    input logic clk
);
  import cb_pkg::*;

  localparam int MaxPorts = NumPortsFull;

  // DUT PINS
  logic                      rst_n;
  logic [MaxPorts-1:0]       hit_valid;
  logic [MaxPorts-1:0]       hit_ready;
  logic [MaxPorts-1:0][31:0] hit_data;
  logic                      window_start;
  logic [    TagW-1:0]       window_tag;
  logic                      eos;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [        15:0]       paddr;
  logic [        31:0]       pwdata;
  logic [         3:0]       pstrb;
  logic [         2:0]       pprot;
  logic [        31:0]       prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      trigger;
  logic [    RecW-1:0]       m_axis_tdata;
  logic                      m_axis_tvalid;
  logic                      m_axis_tlast;
  logic                      m_axis_tready;
  logic                      irq;

  // SAMPLED AT THE LAST RISING EDGE
  int                        cycle_now;  // cycle of the last edge after reset
  int                        next_cycle;  // cycle of the coming edge
  logic                      in_reset;
  logic [MaxPorts-1:0]       hit_taken;
  logic                      apb_done;
  logic [        31:0]       apb_rdata;
  logic                      apb_err;
endinterface
