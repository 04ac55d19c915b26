// Counter increments and status from every unit to the registers. Each unit drives only its
// own slots.
interface cb_stat_if #(
    parameter int NumPorts  = cb_pkg::NumPortsFull,
    parameter int ChPerPort = cb_pkg::ChPerPortFull,
    parameter int NumCores  = cb_pkg::NumCoresFull
);
  import cb_pkg::*;

  // INGEST, one pulse per hit
  logic [NumPorts-1:0]                hit_accepted;
  logic [NumPorts-1:0]                rej_parity;
  logic [NumPorts-1:0]                rej_range;
  logic [NumPorts-1:0]                rej_timestamp;
  logic [NumPorts-1:0]                rej_duplicate;

  // CONDITIONER
  logic [NumPorts-1:0]                rej_threshold;
  logic [NumPorts-1:0]                masked;
  logic [NumPorts-1:0]                stuck_event;  // a channel became stuck-masked
  logic [NumPorts-1:0][ChPerPort-1:0] mask_state;
  logic [NumPorts-1:0][ChPerPort-1:0] stuck_state;

  // BINNER
  logic                               win_opened;
  logic                               win_refused;
  logic                               release_miss;
  logic                               pool_stall;  // a lane holds its flush for a full pool
  logic                               window_open;
  logic [         5:0]                backlog;

  // SEQUENCER, valid with step_done
  logic                               step_done;
  logic [        15:0]                step_cycles;
  logic                               shed_step;
  logic [   HitsW-1:0]                binned_hits;
  logic [   HitsW-1:0]                shed_hits;
  logic [         7:0]                spikes_dropped;
  logic                               seq_busy;

  // CORES AND SYNAPSE MEMORIES, one pulse per event. A datapath read flags each half row.
  logic [NumCores-1:0][         1:0]  sec;  // half row corrected in a datapath read
  logic [NumCores-1:0][         1:0]  ded;  // half row uncorrectable in a datapath read
  logic [NumCores-1:0]                parity;  // membrane parity error
  logic [NumCores-1:0]                scrub_sec;  // corrected and written back by the scrubber
  logic [NumCores-1:0]                scrub_ded;

  // TRIGGER AND RECORD
  logic                               rec_written;
  logic                               rec_dropped;
  logic                               trig_issued;
  logic                               trig_late;
  logic                               trig_dropped;
  logic                               degraded;  // a record with the degraded flag was written

  modport regs(
      input hit_accepted,
      input rej_parity,
      input rej_range,
      input rej_timestamp,
      input rej_duplicate,
      input rej_threshold,
      input masked,
      input stuck_event,
      input mask_state,
      input stuck_state,
      input win_opened,
      input win_refused,
      input release_miss,
      input pool_stall,
      input window_open,
      input backlog,
      input step_done,
      input step_cycles,
      input shed_step,
      input binned_hits,
      input shed_hits,
      input spikes_dropped,
      input seq_busy,
      input sec,
      input ded,
      input parity,
      input scrub_sec,
      input scrub_ded,
      input rec_written,
      input rec_dropped,
      input trig_issued,
      input trig_late,
      input trig_dropped,
      input degraded
  );
  modport hit(
      output hit_accepted,
      output rej_parity,
      output rej_range,
      output rej_timestamp,
      output rej_duplicate,
      output rej_threshold,
      output masked,
      output stuck_event,
      output mask_state,
      output stuck_state
  );
  modport binner(
      output win_opened,
      output win_refused,
      output release_miss,
      output pool_stall,
      output window_open,
      output backlog
  );
  modport seq(
      output step_done,
      output step_cycles,
      output shed_step,
      output binned_hits,
      output shed_hits,
      output spikes_dropped,
      output seq_busy
  );
  modport core(output sec, output ded, output parity, output scrub_sec, output scrub_ded);
  modport trig(
      output rec_written,
      output rec_dropped,
      output trig_issued,
      output trig_late,
      output trig_dropped,
      output degraded
  );
  modport err(input ded, input parity);
endinterface
