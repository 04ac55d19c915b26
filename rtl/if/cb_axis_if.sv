// AXI4-Stream decision record stream.
interface cb_axis_if;
  import cb_pkg::*;

  logic [RecW-1:0] tdata;
  logic            tvalid;
  logic            tready;
  logic            tlast;

  modport mgr(output tdata, output tvalid, output tlast, input tready);
  modport sub(input tdata, input tvalid, input tlast, output tready);
endinterface
