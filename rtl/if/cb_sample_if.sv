// Conditioner samples and seal tokens of one port, towards the pooling lanes.
interface cb_sample_if;
  import cb_pkg::*;

  logic    valid;
  logic    ready;
  sample_t data;

  modport src(output valid, output data, input ready);
  modport dst(input valid, input data, output ready);
  modport mon(input valid, input data, input ready);
endinterface
