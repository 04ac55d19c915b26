// Window timer broadcast from the binner to every hit port.
interface cb_timer_if;
  import cb_pkg::*;

  localparam int NumTags = 1 << TagW;

  logic [  TimeW-1:0]            now;  // free-running cycle count since reset
  logic                          rt_valid;  // at least one step has started since reset
  logic [   GsnW-1:0]            rt_gsn;  // step in progress in real time, or the last one started
  logic [   GsnW-1:0]            seal_ptr;  // first step not yet sealed by the timer

  // Window table, indexed by tag. last_step is LENGTH - 1 while the window is open and
  // its final last step once it has closed.
  logic [NumTags-1:0]            win_valid;
  logic [NumTags-1:0][ GsnW-1:0] win_base_gsn;
  logic [NumTags-1:0][StepW-1:0] win_last_step;

  modport timer(
      output now,
      output rt_valid,
      output rt_gsn,
      output seal_ptr,
      output win_valid,
      output win_base_gsn,
      output win_last_step
  );
  modport port(
      input now,
      input rt_valid,
      input rt_gsn,
      input seal_ptr,
      input win_valid,
      input win_base_gsn,
      input win_last_step
  );
endinterface
