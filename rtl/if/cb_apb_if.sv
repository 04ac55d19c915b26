// APB4 subordinate port.
interface cb_apb_if;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  modport mgr(
      output psel,
      output penable,
      output pwrite,
      output paddr,
      output pwdata,
      output pstrb,
      output pprot,
      input prdata,
      input pready,
      input pslverr
  );
  modport sub(
      input psel,
      input penable,
      input pwrite,
      input paddr,
      input pwdata,
      input pstrb,
      input pprot,
      output prdata,
      output pready,
      output pslverr
  );
endinterface
