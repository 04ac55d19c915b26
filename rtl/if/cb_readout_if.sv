// Readout row of the readout core and the finished-step context from the sequencer.
interface cb_readout_if #(
    parameter int CoreLanes = cb_pkg::CoreLanesFull
);
  import cb_pkg::*;

  // READOUT CORE, valid in the cycle after the readout compare (the step's decision cycle)
  logic                           ro_valid;
  logic [CoreLanes-1:0][MemW-1:0] ro_v;  // v = sat16(m + acc) before reset
  logic [CoreLanes-1:0]           ro_spike;

  // SEQUENCER, the step's context, valid with ro_valid. pq_idx holds from the step's start.
  logic [    WseqW-1:0]           win_seq;
  logic [    StepW-1:0]           step;
  logic                           last;
  logic                           eos;
  logic [      PqW-1:0]           pq_idx;
  logic [    TimeW-1:0]           t_end;
  logic                           shed_mode;
  logic [    HitsW-1:0]           shed_hits;
  logic [    HitsW-1:0]           masked_hits;

  modport core(output ro_valid, output ro_v, output ro_spike);
  modport seq(
      output win_seq,
      output step,
      output last,
      output eos,
      output pq_idx,
      output t_end,
      output shed_mode,
      output shed_hits,
      output masked_hits
  );
  modport readout(
      input ro_valid,
      input ro_v,
      input ro_spike,
      input win_seq,
      input step,
      input last,
      input eos,
      input pq_idx,
      input t_end,
      input shed_mode,
      input shed_hits,
      input masked_hits
  );
endinterface
