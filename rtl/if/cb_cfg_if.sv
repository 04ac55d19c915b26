// Configuration from the registers: committed parameter sets, live settings, window-start
// arbitration with the binner, and the post-reset init window.
interface cb_cfg_if #(
    parameter int NumCh = 256
);
  import cb_pkg::*;

  logic                      init_busy;  // first InitCycles cycles after reset
  logic                      paused;  // model and table writes allowed
  glob_cfg_t                 glob;
  win_params_t [PqDepth-1:0] pq;  // parameter queue entries

  // WINDOW START
  logic                      ws_pause;  // CTRL.PAUSE
  logic                      ws_commit_pending;
  logic                      ws_pq_full;  // no entry for a window start
  logic        [    PqW-1:0] ws_pq_idx;  // entry the next accepted window uses
  fe_params_t                ws_fe;  // shadow front-end values, taken when commit pending
  logic                      ws_accept;  // binner opened a window this cycle, one after the pin
  logic                      ws_refuse;  // binner refused a start decided this cycle

  // RECORD RETIREMENT, frees parameter entries and closes the paused condition
  logic                      rec_done;  // record written or dropped
  logic        [    PqW-1:0] rec_pq_idx;

  // CHANNEL STATUS
  logic        [  NumCh-1:0] stuck_clear;

  modport regs(
      output init_busy,
      output paused,
      output glob,
      output pq,
      output ws_pause,
      output ws_commit_pending,
      output ws_pq_full,
      output ws_pq_idx,
      output ws_fe,
      input ws_accept,
      input ws_refuse,
      input rec_done,
      input rec_pq_idx,
      output stuck_clear
  );
  modport binner(
      input init_busy,
      input glob,
      input ws_pause,
      input ws_commit_pending,
      input ws_pq_full,
      input ws_pq_idx,
      input ws_fe,
      output ws_accept,
      output ws_refuse
  );
  modport trig(input init_busy, input pq, output rec_done, output rec_pq_idx);
  modport unit(input init_busy, input paused, input glob, input pq, input stuck_clear);
endinterface
