// Released step descriptors from the binner to the sequencer, and pool space returned.
interface cb_desc_if;
  import cb_pkg::*;

  logic                               valid;  // head descriptor is released
  logic                               ready;  // sequencer pops it
  desc_t                              head;
  logic  [         5:0]               backlog;  // released descriptors behind the head

  logic                               free_valid;  // a finished step returns its pool entries
  logic  [MaxLanes-1:0][PoolCntW-1:0] free_count;

  modport binner(
      output valid,
      output head,
      output backlog,
      input ready,
      input free_valid,
      input free_count
  );
  modport seq(
      input valid,
      input head,
      input backlog,
      output ready,
      output free_valid,
      output free_count
  );
endinterface
