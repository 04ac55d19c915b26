// Read port of one lane's event pool. Data leaves a flop two cycles after rd_en.
interface cb_pool_rd_if;
  import cb_pkg::*;

  logic                     rd_en;
  logic        [PoolAw-1:0] rd_addr;
  pool_entry_t              rd_data;

  modport pool(input rd_en, input rd_addr, output rd_data);
  modport seq(output rd_en, output rd_addr, input rd_data);
endinterface
