// Broadcast event bus from the sequencer to the synapse memories and neuron cores, and the
// spike rows returned by the cores.
interface cb_evbus_if #(
    parameter int NumCores  = cb_pkg::NumCoresFull,
    parameter int CoreLanes = cb_pkg::CoreLanesFull
);
  import cb_pkg::*;

  // EVENTS
  logic                                 ev_valid;
  phase_e                               ev_phase;
  logic   [         7:0]                ev_src;  // input, layer 1 or layer 2 neuron index
  logic   [    ValW-1:0]                ev_value;  // layer 1 input value
  logic                                 ev_carry;  // readout event also feeds the recurrent carry

  // FIRE COMPARE
  logic                                 fire_valid;
  phase_e                               fire_phase;
  logic                                 fire_last;  // last step of the window
  logic   [     PqW-1:0]                fire_pq;  // parameter set of the step, held for the step

  // SPIKES, registered at the end of the compare cycle and held until the next compare
  logic   [NumCores-1:0][CoreLanes-1:0] spk_bits;

  modport seq(
      output ev_valid,
      output ev_phase,
      output ev_src,
      output ev_value,
      output ev_carry,
      output fire_valid,
      output fire_phase,
      output fire_last,
      output fire_pq,
      input spk_bits
  );
  modport core(
      input ev_valid,
      input ev_phase,
      input ev_src,
      input ev_value,
      input ev_carry,
      input fire_valid,
      input fire_phase,
      input fire_last,
      input fire_pq,
      output spk_bits
  );
  modport mon(
      input ev_valid,
      input ev_phase,
      input ev_src,
      input ev_value,
      input ev_carry,
      input fire_valid,
      input fire_phase,
      input fire_last,
      input fire_pq,
      input spk_bits
  );
endinterface
