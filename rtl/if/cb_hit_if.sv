// Valid/ready hit stream of one front-end port.
interface cb_hit_if;
  import cb_pkg::*;

  logic      valid;
  logic      ready;
  hit_word_t data;

  modport src(output valid, output data, input ready);
  modport dst(input valid, input data, output ready);
  modport mon(input valid, input data, input ready);
endinterface
