Verification plan
=================

The engine is checked against one transaction-level reference model written from
``doc/interface.rst``. The model and the tests never read the RTL. When the model and the design
disagree, the specification decides which one is fixed.

Reference model
---------------

``dv/model/cb_model.py`` is a bit-exact, per-step NumPy model of the whole engine. It reads what
the DUT actually accepted (``stim.log``) and writes the vectors the scoreboard compares
(``expect.log``):

``python3 dv/model/cb_model.py STIM EXPECT [--small]``

``--small`` selects two ports of eight channels and two cores of four lanes. The model replays,
in cycle order, the register writes (shadows, commit, tables and weights), the window starts and
``eos``, and every accepted hit through the ingest checks, the seals and the conditioner. It then
pools and sorts each step, computes release, start and shed mode, runs the three phases in exact
arithmetic, applies the readout rule and schedules triggers, records and the record FIFO against
the logged TREADY history. The arithmetic, the decision rules and the trigger formula live in
``cb_arith.py`` so that unit tests and the quantization check share them.

A few points of the model need care when reading its results:

- The model decides PSLVERR for every logged write, from its address, its PSTRB (logged with
  every write), the whole-word range of the numeric shadows, and for COMMIT and TBL_CMD the
  state of the setup cycle. A refused write has no effect. A write that the design refuses and
  the model accepts, or the reverse, is printed and makes the model exit with status 3, which
  fails the test. A log without PSTRB is still read. There only a refused COMMIT is compared,
  and any other refusal that the model would not make is printed as a warning.
- A TREADY value is taken as 1 before the first TREADY line.
- STEP, MEM, SPK and RO lines carry the GSN counted from reset without the 16-bit wrap. The
  testbench's hook collector counts the hooks' GSN on past each wrap in the same way.
- With CTRL.SCRUB_EN set, the model does not predict SEC_CORRECTED, SCRUB_CORRECTED and
  SCRUB_DED and leaves their CNT lines out, because it does not follow the scrubber's walk. The
  tests that run the scrubber check its events against the specification instead (see Scrubber
  checks). Single flipped bits do not change any value, so everything else is still
  compared.
- A membrane bit flipped by the testbench is logged as an MFLIP line with the cycle in which the
  stored bit changes, the core, the row and the bit of the whole row (``17 * lane + k``, with the
  parity in ``k = 16``). Row 0 holds layer 1 in every core, and row 1 holds layer 2 in the layer 2
  cores and the classes in the readout core. Each row is read by its layer's compare ``f`` in
  every step and written back with fresh parity in ``f + 7``. A flip before ``f`` is read by that
  compare, and one in ``f`` to ``f + 6`` is overwritten by the write-back. The model prints such
  a flip as overwritten, and it counts and poisons nothing. A flip from ``f + 7`` on waits for
  the next compare of the row, also when that is the second compare of the same step in a core
  with two layers.
- A compare uses a flipped word as read, so the model applies the flipped membrane bits to the
  lane's value before the compare, and the spikes, write-backs and records follow from it. Each
  core and compare with at least one word of odd parity counts one PARITY_ERRORS in ``f``,
  poisons the window of the step and sets PARITY in ``f + 3``. Two flips in one word that leave
  its parity even change the value and report nothing, and two flips of the same bit cancel. The
  model exits with status 6 for a flip during init and for a bit beyond the lanes of the row.
  It does the same for a weight bit flipped from the first access cycle of a TBL_CMD that writes
  its row to the cycle before the command completes, because the specification leaves these
  outcomes free. No test flips a bit in those cycles.
- Release is exact only with RELEASE_DELAY at or above its minimum, which follows ``HL_eff``
  over the windows since reset. From the first window below its minimum, the model checks the
  run in part, as for a pool stall. It skips the step, membrane, spike and readout lines, masks
  the timing-dependent record fields and triggers, compares BINNED plus SHED instead of each,
  and expects RELEASE_MISS within a range (``CNTRANGE`` line). The lower end is 1 only where the
  specification forces a miss. Exact checks resume at the first window after a drained STEPS
  read and after the last window below its minimum.
- The minimum covers 10 hits waiting in a port's ingest FIFO at a seal. Each waiting hit delays
  the seal by one cycle, so the model takes every cycle of RELEASE_DELAY above the minimum to
  cover one more. It bounds that wait from the logged acceptances and takes the conditioner to be
  as slow as the specification allows. A hit is taken no earlier than three cycles after its
  acceptance and one cycle after the hit before. A seal starts three cycles after the later of
  its own cycle and the last hit taken, but not before the start of the previous seal plus three
  cycles and that step's samples, and the next hit is taken three cycles after the seal starts.
  The model counts the step's own hits not yet taken in the later of the seal cycle and the timer
  seal ``Tseal``, those still in the ingest checks included, up to the FIFO's 16. This is up to
  three more than the hits that delay the seal. A hit seal before ``Tseal`` is thus judged by the
  hits still waiting at ``Tseal``, because the release rule is measured from there, which is
  looser than the specification's wording for such a seal. A step whose bound exceeds what its
  window covers is checked like a step of a window below its minimum, from its nominal release
  on, and the model prints the port, count and GSN of each such seal. A port that sends at most
  ``P - 5`` hits per step at one per cycle from the first cycle of the step has no hit waiting at
  its seals. A queue hold can stop the conditioner, so the bound is not applied to steps in a
  pool stall or full-queue region.
- The model does not predict a pool stall. It holds a step's n events in its lane's pool from 2n
  cycles after the step's last port seal (the earliest write the lane's flush and first sort pass
  allow) until the step ends at the sequencer, and a step in the descriptor queue from its last
  port seal until it starts. When a lane could then hold more than 1024 events, or the
  descriptor queue 32 steps, the run is checked in part up to the first window that starts on a
  drained engine, as described below. Without such a window the model prints the lane or queue
  and cycle and exits with status 4, which fails the test.
- STEP_OVERRUN is evaluated after the whole log has been read, because the budget of a step is
  the value in its decision cycle and the model runs a step when it starts.
- A port holds stuck clears for at most four seal updates that its conditioner has not applied.
  The specification does not give the cycle of an update, so the model bounds it. An update is
  made no earlier than its seal, and no earlier than the end of the flush before it, because the
  stream carries the samples and the seal token of one step after the other, one item per cycle
  (``n + 1`` cycles for a step of ``n`` samples). It is made before its seal token reaches the
  binner, by ``Tseal + 18 + ChPerPort``. A clear that needs a fifth slot is merged into the
  latest one, which moves to the clear's own update, when the four held updates are certainly
  not made before the cycle after the write. The model prints each merge and writes it as a
  LIMIT line. When the bounds leave the limit undecided, it exits with status 5, which fails the
  test. A merge changes an update that the model has already made, so the model then runs the
  log again with the merge in place.
- A port holds changes of MASK_CFG and RELEASE_STEPS (writes that change the register) for at
  most four seal updates, through the same slots and bounds as the stuck clears, and each update
  reads the settings held for it. A change that needs a fifth slot, while the four held updates
  are certainly not made by the cycle after the write, moves the newest entry to its own update,
  and the updates in between keep the settings held before that entry. The model prints such a
  merge but writes no LIMIT line, because the testbench counts LIMIT lines as merged stuck
  clears. The specification does not say whether a write of the value already held is a change.
  The model takes it as none, which differs from a design that queues every write only when such
  a write needs a fifth slot.
- The stimulus log gives the pin cycle of ``window_start`` and ``eos``. The model acts on both
  one cycle later, in the start cycle ``T0`` or ``E + 1``, after the hits and before the APB
  writes of that cycle, and drops a pin whose acting cycle falls after the last logged cycle of
  its segment.
- A reset ends a segment of the log (a RESET line), and every segment is modelled from reset on
  its own. With ``r`` the first cycle with ``rst_n`` low, the model writes the records
  transferred up to ``r - 1``, the triggers issued up to ``r``, the register reads completed by
  ``r - 1``, counter reads included, and the STEP, MEM, SPK and RO lines of the steps that ended
  by ``r - 6``. The reset takes effect from ``r + 1``. The last result of a step that the
  specification places is the readout write-back in ``E + 5`` (compare in ``E - 2``, write-back
  seven cycles later), after the record push and the trigger arrival in ``E + 3``, so a step that
  ended by ``r - 6`` is complete in ``r - 1``. The later steps are skipped. The segment has no
  CNT lines, because the reset clears the counters, so a test that wants them reads them before
  the reset. When a pool could fill before the reset, the segment is compared only up to that
  cycle, triggers included. The CUT line gives the last compared cycle and the last cycle whose
  trigger is compared.
- The ``trigger`` pin is not gated by ``rst_n``, so a trigger issued in ``r`` still pulses. The
  pin monitor logs a pulse in ``r`` with the segment before the reset, and one in ``r + 1`` or
  later is lost. A record cannot be transferred in ``r``, because TVALID is low.
- Counters are compared after the engine has drained, and the test must end late enough for
  every record and trigger it expects.

Register reads
~~~~~~~~~~~~~~

Every register read that a test makes is logged with its cycle and data, and the model predicts
it (RD and RDCNT lines), so that pass 2 compares each read as well as the final counters. The log
gives the cycle in which a read completes. The model predicts the read from the state of its
first access cycle ``c``, one cycle earlier, and handles it ahead of the other lines of its
completion cycle. A status change of cycle ``t`` is seen when ``t < c``. An interrupt status
bit is seen when its set cycle is ``c`` or earlier. A counter shows its event three cycles late,
so ACCEPTED counts a hit accepted in cycle ``t`` when ``t <= c - 3``. WIN_OPENED, WIN_REFUSED,
RECORDS, RECORDS_DROPPED, TRIGGERS, TRIG_LATE, TRIG_DROPPED, STEP_OVERRUN and STEP_MAX show it
two cycles late. Shadows, live registers, the table staging words, ID, COMMIT and TBL_CMD
are exact. The model decides COMMIT against the shadows and the allocated parameter entries of
its setup cycle, withdraws a pending commit on a shadow write and refuses a start with nothing
pending and an empty queue. It decides TBL_CMD against the pause and the tables of its setup
cycle. A COMMIT or TBL_CMD whose PSLVERR differs from the model's fails the run. Inside a pool
stall or a late release the model's record cycles, and so its entry free cycles, are not exact,
and no test commits near a free cycle there. PSLVERR is expected exactly on unmapped and
unaligned addresses, whose read data is not compared.

The specification gives the cycle of a counter update only for some counters, so a counter read
is compared against a range. The upper end counts the events that the model places by
``c - 3`` (``c - 2`` for the counters shown two cycles late), and the lower end those that the
specification guarantees to be counted by then.
The cycles are:

.. list-table::
   :header-rows: 1
   :widths: 36 28 36

   * - Counter
     - Placed by the model in
     - Counted by
   * - ACCEPTED, WIN_OPENED, WIN_REFUSED, STEP_OVERRUN, STEP_MAX, RECORDS, RECORDS_DROPPED,
       TRIGGERS, TRIG_LATE, TRIG_DROPPED, PARITY_ERRORS
     - the event's own cycle (the compare ``f`` for PARITY_ERRORS, the decision cycle ``E - 1``
       for STEP_OVERRUN and STEP_MAX, the issue cycle for TRIG_LATE)
     - the same cycle, exactly
   * - REJ_THRESHOLD, MASKED, STUCK_EVENTS
     - the hit's acceptance, the seal for STUCK_EVENTS
     - the release of the hit's step (its seal token and seal update come before it)
   * - STEPS, BINNED, SHED, SHED_STEPS, SPIKES_DROPPED
     - the start ``S`` of the step
     - ``E + 3`` of the step
   * - SEC_CORRECTED, DED
     - the datapath read in bus cycle ``t``, shown from the set cycle ``t + 5`` of its interrupt
       status bit
     - the same cycle, exactly
   * - RELEASE_MISS
     - the scheduled release
     - the actual release

The specification places the step counters no closer than the step's run, so a read from
``S + 3`` on may already show a step that has not reached its decision cycle.

The ingest rejections (REJ_PARITY, REJ_RANGE, REJ_TIMESTAMP, REJ_DUPLICATE) are exact: a read
whose first access cycle is ``c`` counts the rejections of the hits accepted up to ``c - 5``.

STATUS is exact for PAUSED, WINDOW_OPEN, INIT_BUSY, COMMIT_PENDING and PQ_USED, also for a read
whose first access cycle is the start cycle ``T0``, which sees the state before the start.
SEQ_BUSY is expected high from ``S + 3`` to ``E - 2`` of a step and low three cycles or more away
from any step.
IRQ_STATUS is predicted per bit from the set cycles of the specification's interrupt table and the
logged W1C writes. A W1C completing in cycle ``w`` clears the events set by ``w``, and an event set
in ``w + 1`` survives it. Where the model knows the reference cycle the bit is exact. The
STUCK_STATUS change lies somewhere from the seal to the release of the step, and a late release
between ``R + 1`` and the model's latest completion of the step. Over such a range the bit is not
compared. Inside a pool stall or late-release region the
timing-dependent bits (REC_DROP, TRIG_LATE, TRIG_DROP, RELEASE_MISS, OVERRUN, DEGRADED, RECORD) are
not compared. MASK_STATUS and STUCK_STATUS follow the seal updates of each port, where an update may
become visible from its seal to the release of its step. A channel bit that differs between the
states possible in ``c`` is not compared.

The values below are not predicted, and each is checked from the specification instead:

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Value
     - Reason
     - Checked by
   * - STATUS.BACKLOG
     - the specification names the field without its exact cycle rule
     - ``drain`` of every test (0 at rest), and the shed flag of every STEP line
   * - SEQ_BUSY within three cycles of the start or end of a step
     - the specification names the flag without its edges, and the design reads 0 in ``S + 1``
       of a step that starts as the previous one ends
     - ``drain`` of every test (low at rest), and the exact S and D of every STEP line
   * - SEC_CORRECTED, SCRUB_CORRECTED, SCRUB_DED and the DED and SEC bits of IRQ_STATUS while
       CTRL.SCRUB_EN has been set
     - the model does not follow the scrubber's walk
     - load_meets_scrub (no datapath correction and no double error, at most one scrub
       correction per flipped bit), scrub_walk_bound (the walk bound with the synapse memory
       idle), scrub_multi_core_events and irq_set_cycles (the exact set cycles and counter
       steps of the walk with the memory idle)
   * - PSLVERR read data
     - not defined
     - reg_pslverr (PSLVERR itself is compared)
   * - TBL_DATA bits outside the fields of the row last read by TBL_CMD (DATA1 to 3 after a
       channel or neuron read, and the words above the four lanes of a small-size weight row),
       and the fields that reset leaves alone when the row has not been written since reset
       (a whole weight or neuron row, the pedestal, threshold and input of a channel)
     - the model keeps no staging words, and reset clears only the mapped and enable bits of a
       channel. The specification makes the bits outside a channel or neuron row read 0
     - tbl_read_clears_staging (bits outside a channel or neuron row, and the fields kept
       through a reset), load_paused_vs_running, reg_pslverr (the fields read back)
   * - timing-dependent counters, STATUS fields, interrupt bits and channel state inside a pool
       stall region
     - the stall's length is bounded, not fixed
     - pool_stall_overload

Pool stall
~~~~~~~~~~

A stall holds a lane's flush for a time that depends on how the lane writes and frees its pool,
which the specification bounds but does not fix. The model therefore keeps predicting the steps
without a stall and marks the part of the run the stall can reach:

- The onset is the first cycle at which a lane could hold more than 1024 events when each step's
  events are counted from ``T_end`` to ``E``, or the descriptor queue 32 steps when each step is
  counted from ``T_end`` to its start. Neither can be full before it, so every step that started
  earlier is exact. A full descriptor queue is treated like a stall from here on.
- The region ends at the first window that starts after the onset and after a logged read of
  STEPS that counts every GSN opened so far, with no window open. The sequencer is idle from that
  read on, so the next window's release and start do not depend on the stall. The model exits with
  status 4 when a pool could fill again after that window, when a step of the region ends after
  the read in its own schedule, or when TREADY is low in the region.
- The outcomes of ingest and the conditioner stay exact through the region, because they depend
  only on the accepted hits and their cycles. Only the cycles in which the conditioner's updates
  become visible in the registers are not known there.

For the steps of the region the model writes no STEP, MEM, SPK or RO lines (``SKIP first last``).
Their records are compared except for the class, decision step, shed hits and the decided, early,
trigger, late and degraded flags. Triggers from the onset up to a bound are left out
(``TRIGSKIP``), where the bound is the latest of the drained read plus three cycles, the due
cycles of the region's windows and the last earlier trigger, plus one cycle per region window.
The counters that depend on step timing (BINNED, SHED, RELEASE_MISS, SHED_STEPS, SPIKES_DROPPED,
STEP_OVERRUN, STEP_MAX, TRIGGERS, TRIG_LATE, TRIG_DROPPED, POOL_STALL) are replaced by the sum
BINNED + SHED, which the stall cannot change.

Flow
----

Every top-level test runs twice around the model (``dv/run_top.py``):

1. Pass 1 runs the DUT on a directed case from ``dv/tests/cases/`` or on the behavioral
   digitizers with a fixed seed and writes ``stim.log``.
2. The model turns ``stim.log`` into ``expect.log``.
3. Pass 2 reruns the same test, and the scoreboard compares every STEP, MEM, SPK and RO line from
   the bound monitor, every record in order, every trigger by exact cycle, every register read
   the test made and the counters read over APB at the end. Hit conservation is checked at the end
   of every test, and a cycle watchdog ends a hung test as a failure. A test that resets the engine
   in mid-run is compared segment by segment, with the records, triggers, hooks and reads that each
   segment observed.

The digitizers send the hits of a step at random cycles from the first cycle of the step up to
the test's jitter after its end, in time order on each port. A hit of step 0 is never sent in the
start cycle ``T0``, because its window takes hits only from ``T0 + 1``. Hits meant to be rejected
for their timestamp, and the random tests' own arrival patterns, are placed by the tests that
send them.

Load files in ``dv/tests/cases/`` hold one APB write per line (``W <addr hex> <data hex>``).
Lines starting with ``#`` are comments, and a generated file names its generator in its first
line.

Model tests
-----------

``python3 -m pytest -p no:cacheprovider dv/model/test_model.py``

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - test_convergent_rounding_ties, test_layer1_contribution, test_decay_rounding
     - half-to-even ties of the layer 1 product and the decay, positive and negative
   * - test_saturation_never_wraps, test_subtract_reset_saturated, test_zero_reset
     - saturation at both ends, subtract reset of a saturated membrane at thresholds 1 and
       32767, zero reset, zero store in the last step
   * - test_argmax_ties_lowest, test_first_to_threshold, test_threshold_then_argmax,
       test_binary_logit_saturates, test_trigger_criterion
     - every decision rule with ties, undecided windows and the trigger criterion
   * - test_trigger_issue_formula
     - ``I = max(due, A, I_prev + 1)``, late flag, TRIG_LATENCY = 0
   * - test_seal_and_late_rules
     - every ingest reject and its order, the window visible from ``T0 + 1``, step start, timer
       seal, seal by a later hit, last step, unknown tag, duplicate
   * - test_pileup_threshold_and_pooling
     - pedestal and threshold, pile-up saturation, two channels pooled into one input, the
       PILEUP lines of the two channels with several survivors
   * - test_layer1_membrane_value
     - one stored membrane through the whole engine
   * - test_stuck_channel_masked, test_auto_mask_onset
     - stuck run, auto-mask onset and the step at which the mask applies
   * - test_mask_on_zero_disables_auto_mask, test_stuck_steps_zero_disables_stuck_detection
     - no auto mask with MASK_ON = 0, no stuck mask with STUCK_STEPS = 0
   * - test_pause_write_and_window_start_same_cycle, test_commit_and_window_start_same_cycle,
       test_eos_rules, test_eos_at_step_boundary
     - requests that meet in one cycle, ``eos`` in a step, at a step boundary and with
       ``window_start``
   * - test_shed_accounting
     - shed mode onset, kept events by value and input index, shed hits, degraded record
   * - test_step_start_and_cycles, test_record_fifo_full_with_pop_same_cycle,
       test_parameter_queue_refusal
     - release and start cycles, ``D``, trigger cycle, FIFO drop with a pop in the same cycle,
       refusal at four parameter entries
   * - test_step_period_range, test_release_delay_default, test_release_delay_minimum
     - STEP_PERIOD 72 to 1023, the RELEASE_DELAY minimum at both sizes, one cycle below it and
       at it, the 384-cycle default
   * - test_step_budget_read_in_decision_cycle
     - STEP_BUDGET lowered and raised during a step, and written in its decision cycle
   * - test_pool_overflow_fails_model, test_pool_within_capacity
     - 64 events per step in one lane, with a release delay that can fill the pool and with the
       default one
   * - test_pool_stall_resynchronised, test_pool_stall_needs_drained_read
     - a filled pool followed by a drained STEPS read and a window checked in full, and the same
       run with a STEPS read one short of the GSN count, which stays outside the model's range
   * - test_register_reads
     - STATUS during init and with a window open, IRQ_STATUS set by a refusal and cleared by
       W1C, exact counter ranges, PSLVERR on an unmapped read
   * - test_rejection_two_cycles_after_its_hit
     - REJ_TIMESTAMP and REJ_PARITY reads of a hit accepted in ``t``: 0 from a first access in
       ``t + 4``, 1 from ``t + 5``, inside a window and between windows with and without a next
       window
   * - test_irq_refused_start_set_and_clear, test_irq_overrun_after_end,
       test_irq_record_and_drop_after_push, test_irq_weight_errors_after_bus_cycle,
       test_irq_late_trigger_after_issue, test_irq_parity_after_layer1_compare
     - the set cycles of WIN_REFUSED, OVERRUN, RECORD, REC_DROP, DED, SEC, TRIG_LATE and PARITY,
       with the cycle before each, and a W1C one cycle before a set cycle and in it
   * - test_membrane_flip_in_layer1_core, test_membrane_flip_in_two_layer_core,
       test_membrane_flip_of_second_row, test_membrane_flip_lost_after_read_flip
     - a membrane flip in core 7 at ``S - 1``, ``S``, ``f - 1``, ``f``, ``f + 3``, ``f + 6``,
       ``f + 7`` and ``E`` of a step, read by that step, lost or read by the next step, with the
       records, PARITY_ERRORS and the PARITY set cycle. Row 0 of cores 0 and 4 at full size and
       of core 0 at small size follows the layer 1 compare alone. Row 1 of core 0 (layer 2) and
       of the readout core (classes) at both sizes is read by its own compare also from the
       layer 1 compare on, lost from its compare to six cycles after it, and sets PARITY exactly
       three cycles after its compare. A lost flip after a read one of the same bit
   * - test_membrane_flips_of_one_word, test_membrane_parity_errors_per_compare,
       test_membrane_flip_used_as_read
     - a membrane bit and the parity bit of one word leave it even, so the word is used as read
       and its neuron spikes with no error. Two lanes of one core count one error, two cores in
       one compare and the two rows of core 0 count two, and one bit flipped twice counts none.
       A flipped layer 1 word makes its neuron spike and a flipped class wins the argmax of a
       poisoned record
   * - test_layer1_spike_vector_128_bits
     - a full-size layer 1 spike vector with neurons 0, 64 and 127 set
   * - test_double_and_single_bit_errors
     - a double-bit half row contributes zero and poisons the record, a single bit is corrected
   * - test_first_to_threshold_early_trigger, test_spike_count_readout
     - early decision, trigger on time and late, spike counts across steps
   * - test_random_traffic_conserves_hits
     - hit conservation under random traffic with stragglers, bad tags and parity errors

Top-level tests
---------------

The top-level tests in ``dv/run_top.py`` are grouped as below. Each compares against the model.

``make test`` runs them at full size and the tests of the ``SMALL_TESTS`` list of
``dv/run_top.py`` at the small size (two ports of eight channels, two cores of four lanes), with
coverage on as described under coverage below. The tests gsn_wrap, hold_small_drop and
mask_age_saturation run at the small size only. ``dv/run_top.py --small`` runs the small set
alone, and ``dv/run_top.py --both --list`` prints every test with its seed and size. With ``--seed N``,
which can be repeated, each selected test runs once per given seed instead of its listed seeds.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Tests
     - Checks
   * - reg_reset_values, reg_access, reg_pslverr
     - reset values, access types, every PSLVERR case, an access in the first cycle after reset
   * - regmap_walk
     - a walk of the whole register map through the APB pins, driven by a table of every register's
       address, access type, fields, reset value and, for the numeric shadows, range. Every access
       must take the wait states of the specification (a TBL_CMD 2 to 4 by table and command,
       including 3 for a neuron read or write), and PPROT is random. The walk checks ID in cycle 0,
       STATUS during init and in its last cycle, accesses set up in the last reset cycle, a TBL_CMD
       set up in the last init cycle (refused) and in the first cycle after it, the reset value of
       every register, PSLVERR on every unmapped word below 0x400, on each mapped address with one
       of bits 10 to 15 set and on unaligned reads. Every shadow and read-write register is walked
       with walking ones and zeros and bits outside its field. A numeric shadow also takes its
       range edges, every bit above its field, its negated reset value and all ones, and must
       refuse every value outside its range on the whole word. Each accepted shadow write must
       withdraw a pending COMMIT. Writes with each partial PSTRB, unaligned writes and writes to
       read-only registers must be refused with no effect, reads with any PSTRB and PPROT must not,
       and accesses run back to back and with gaps of up to three cycles. COMMIT is checked with
       the set's own cost and each cap at and one below the period, and against an allocated entry
       in both directions, and refused shadow writes must keep a commit pending. The table commands
       are checked at the index edges of every table, with walking bits over the channel, weight
       and neuron rows, the limit of four channels on one input, an input past the last (small size
       only, because the full size has 256 inputs) and while running or with a window open.
       One-step windows then set auto masks, stuck masks, REC_DROP and RELEASE_MISS (nine windows
       at RELEASE_DELAY 0 with TREADY low), and the test checks MASK_STATUS, refused writes to
       read-only words with content, IRQ_STATUS cleared only by a one, ``irq`` for each IRQ_ENABLE
       bit, and STUCK_STATUS clears that take effect only at the next seal update. The wait states
       of a channel write to a missing input are not checked, because the specification gives none.
       Every failure is printed. Full and small size
   * - regmap_commit_strobe
     - COMMIT with each partial PSTRB. After init a shadow write withdraws the commit that reset
       leaves pending, and a COMMIT of all ones with each of the 15 partial strobes must end in
       PSLVERR and leave STATUS unchanged. A COMMIT with every strobe must then be accepted.
       Full and small size
   * - commit_caps_mixed_periods
     - COMMIT against the parameter sets in flight: a window on a long set (``P = 600``, cost
       368), then COMMITs exactly at the other set's boundary (refused with PSLVERR, no effect,
       PQ_USED unchanged) and one below it (accepted), in both directions, with the blocking
       entry as the newest entry, behind one and behind two newer entries, and after it is
       freed. A shadow write withdraws a pending commit, and a LENGTH write in a start's own
       cycle is not taken. With four entries allocated, only the fourth blocks (cost 200 refused
       and 199 accepted against its period, period 150 refused and 151 accepted against its
       cost). A window of ``P = 120`` and cost 89 with dense steps runs shed steps of exactly 89
       cycles back to back while the next window, refused at ``P = 89`` and accepted at 90,
       sheds its first steps. SHED_STEPS and the degraded bits are compared with the model. At
       the small size no step reaches 72 cycles, so neither window sheds there. Every window is
       compared with the model
   * - load_paused_vs_running, ws_during_weight_load
     - table commands only while paused, a start in the middle of a weight load is refused
   * - rule_* (membrane and spike-count)
     - the four decision rules in both readout modes, ties
   * - logit_saturation
     - class values and the binary logit at the limits of 16 bits. The readout integrates in IF
       membrane mode, and its W3 rows give layer 2 neurons 0 and 1 weight +127 on class 1 and -128
       on class 0, neurons 2 and 3 the reverse, and neuron 0 also +127 on class 2, so two spikes
       move a class by 16256 or -16384 per step. In three-step windows, window P fires neurons 0
       and 1 in every step and must show class 1 at 32767 and class 0 at -32768 in its last step
       and the logit 0x7FFF, which triggers at TRIG_LOGIT_THR 0x7FFF. Window N fires neurons 2 and
       3 and must show the logit 0x8000, with no trigger at TRIG_LOGIT_THR -32767 and a trigger
       at -32768. Window C, under argmax, fires all four neurons in its last step, so class 1
       passes 32767 within the step and must end at the exact 32384 and win over class 2 at 24384.
       Every record must show its value, flags and decision step, and the class values of the
       last steps are checked from the readout report. Full and small size
   * - reset_subtract, reset_zero, if_mode, per_neuron_params, scalar_params, recurrence_*
     - neuron update options and recurrence
   * - eos_early, eos_backlogged, back_to_back_stragglers, one_step_*
     - window closing, stragglers inside HIT_LATENCY, tags, parameter queue sharing and refusal.
       back_to_back_stragglers runs showers in three windows of 8 steps, six of 1 step and three
       of 3 steps, back to back, with hits up to 79 cycles after their step end, and must end
       with REJ_TIMESTAMP and REJ_DUPLICATE at 0
   * - back_to_back_straggler_pairs
     - stragglers beside the next window's step 0. Seven windows of 3, 3, 1, 1, 1, 1 and 2 steps
       run back to back at ``P = 96`` and HIT_LATENCY 96, so the six pairs are 3 to 3, 3 to 1,
       four of 1 to 1 and 1 to 2, with LENGTH and COMMIT written in the window before each
       change. Every port has two hits early in every step. At each boundary half of the ports
       (alternating from pair to pair) send three hits of A's last step from ``T0(B) + 1``,
       ``T0(B) + 30`` or ``T0(B) + 88``, one per cycle, and then three hits of B's step 0 with
       the same channels and amplitudes. In the pairs of one-step windows these differ from the
       stragglers only in the tag. The other ports send three hits of B's step 0 in the cycles
       of the stragglers. Every hit must be accepted in its planned cycle, every straggler after
       ``T0(B)`` and before the seal of A's last step, and each pair must have stragglers in the
       same cycles as step 0 hits of B. Every step must run unshed with exactly the input events
       of its own hits, ACCEPTED and BINNED must equal the planned hits, REJ_TIMESTAMP,
       REJ_DUPLICATE, REJ_THRESHOLD, MASKED, SHED and WIN_REFUSED must be 0, and there must be
       seven windows and seven records. Every result is also compared with the model. Full and
       small size
   * - review_param_queue_lag
     - one-step windows behind a lagging sequencer. A dense step in a four-step window puts the
       sequencer behind, and 12 one-step windows then start back to back on one shared set. None
       of them may be refused, and at some start at least three windows must be in flight. Then
       24 one-step windows follow with L1_THR written and COMMIT before every start, the first of
       them with a dense step. The test rebuilds the allocated entries from the observed starts
       and record pushes, and every start with a commit pending must be refused exactly when four
       entries are allocated. At least one start must be refused and a later one opened.
       WIN_REFUSED and WIN_OPENED must match the starts seen, and there must be one record per
       opened window in window order. Every result is also compared with the model. Full size
       only
   * - reject_reasons, pool_cross_group, pool_one_lane
     - ingest, conditioner and pooling maps that cross groups or load one lane
   * - audit_stamp_edges
     - timestamps at the edges of a window, at LENGTH 4 and ``P = 96``. Window A is closed by an
       ``eos`` in step 1, and B and C follow back to back. A stamp past a closed window's last
       step names the GSN of the next window's step in progress, so only the last-step rule can
       reject it. A's stamp 2 in B's step 0 and stamp 3 in B's step 1, and B's stamp 4 in C's
       step 0 and stamp 5 in C's step 1, must be rejected, while stragglers of A's step 1 in B's
       step 0 and of B's step 3 in C's step 0 are binned. A hit of step 1 in ``T0 + P - 1`` must be
       rejected and one in ``T0 + P`` binned. Hits of steps 1 and 2 of B in ``Tseal(g) - 1``
       must be binned and one of step 2 in ``Tseal(g)`` rejected, and a straggler of A's step 1
       before its seal must be rejected on a port that has moved on to B and binned on one that
       has not.
       REJ_TIMESTAMP is read five cycles after each hit where reads can be placed, so every read
       pins the outcome of the hits accepted by its first access cycle minus five. Every hit must
       be accepted in its planned cycle, every step must run exactly the input events of its
       binned hits, and the counters of every outcome must match the plan. Every result is also
       compared with the model. Full and small size
   * - audit_sixteen_live
     - the most live windows the timing allows. 17 one-step windows start back to back at
       ``P = 72``, HIT_LATENCY 1023 and RELEASE_DELAY 1311, so windows 0 to 15 are all live from
       the start of window 15 until the seal of window 0. Port 0 then sends one hit for each of
       them in 16 consecutive cycles, oldest first, and each must be binned in its own window's
       step. Port 1 sends a hit of window 1 in ``Tseal - 1`` (binned) and in ``Tseal`` (rejected).
       REJ_TIMESTAMP is read after the hits as in audit_stamp_edges, WIN_OPENED must be 17,
       WIN_REFUSED 0, and there must be 17 records. Every result is also compared with the
       model. Full and small size
   * - audit_check_order
     - the order of the ingest checks, the duplicate rule and a reset, at MASK_ON 3 and STUCK_STEPS
       3. Window R, the first after power-up, leaves a hit in port 0's duplicate memory, a stuck run
       of two on one channel, a channel that is stuck-masked and auto-masked and an auto-masked
       channel of port 1 that was occupied in every step, as STUCK_STATUS and MASK_STATUS must show.
       After a three-cycle reset the first window has sequence number 0 and R's tag again, and R's
       hit must be binned in it. Both masked channels must be binned, the channel with the run must
       be binned in steps 0 and 1 and never become stuck, and the occupied channel must still be
       binned in step 1. Hits with a parity and a range error, or a parity error and an unknown tag,
       must count REJ_PARITY, and a range error with an unknown tag or a future stamp REJ_RANGE. A
       repeated word must be a duplicate, also after a copy with a parity error in between, and not
       after a different amplitude on the same channel, nor on another channel. Hits on other
       channels in between do not hide a duplicate. A hit rejected for its stamp leaves no entry, a
       repeat after the seal or behind the port's open step counts REJ_TIMESTAMP, and the same word
       in the next window is binned. Each rejection is read in its counter five cycles after its
       hit, STUCK_STATUS and MASK_STATUS must be 0 at the end, and the counters, the input events of
       every step and the acceptance cycles must match the plan in both segments. Every result is
       also compared with the model. Full and small size
   * - pileup
     - pile-up sums and their saturation. Two 12-step shower windows carry pile-up groups in
       steps 3 to 5 on every port, ten per port and step (six at the small size). A group
       repeats one channel 2 to 16 times, never with the same amplitude twice in a row. At
       pedestal 8 and threshold 6 the sums run from 15 to 3944 (740 at the small size), with 255
       and 256 at both sizes, and one group holds a hit below the threshold. The groups of step 3 start in its first cycle,
       those of step 5 end in the last cycles before its seal, and those of step 4 do both. The
       other hits of each port take free cycles in between, so nothing queues behind the groups.
       The model writes a PILEUP line for every channel and step with more than one survivor
       (GSN, channel, survivors, unsaturated sum and the acceptance cycles of the first and last
       survivor). There must be exactly one line per group, with the survivors and sum that the
       specification gives for its amplitudes, the first survivor within 16 cycles after the
       step start or the last within 16 cycles before the seal as planned, and on every port
       and in each of the three steps at least two sums up to 255 and two above. The model must
       check the whole run (no SKIP or CNTRANGE line), REJ_TIMESTAMP, REJ_DUPLICATE and MASKED
       must stay at 0, and BINNED and REJ_THRESHOLD must not. The sample values reach the layer
       1 membranes, which are compared with the model. Full and small size
   * - arrival_jitter_early, arrival_jitter_late
     - identical steps, records and triggers for different arrival times within the allowance.
       The runner compares their STEP, MEM, SPK, RO, REC and TRIG lines with each other. Their
       showers leave the sequencer idle, so no step of theirs runs in shed mode. Each run must
       end with REJ_TIMESTAMP at 0, because a rejected hit would make the two differ for a
       reason other than its arrival
   * - arrival_jitter_shed_twins
     - shed decisions that do not depend on arrival. The traffic of shed_cut_equal_nibble runs
       twice over three 16-step windows at HIT_LATENCY 300 and its RELEASE_DELAY minimum (588),
       once with every hit within 8 cycles after its step end and, after a reset, once within
       150 cycles. Both runs start their windows in the same cycle after reset, and the backlog
       stays around eight steps, so shed decisions fall at the boundary. The test requires
       shed steps and no REJ_TIMESTAMP, and the step lines (start, length, shed flag, event
       counts), membranes, spikes, readout values, records, trigger cycles and every counter of
       the second run must equal those of the first. Both runs are also compared with the model.
       Full size only, because no step reaches 72 cycles at the small size
   * - step_budget_nominal, dense_step_no_shed, burst_shed_boundary
     - the 96-cycle nominal and 512-cycle dense targets, shedding across a window boundary.
       burst_shed_boundary keeps every step dense for two windows, and the model checks its step
       starts and shed flags
   * - shed_entry_boundary
     - the count of released steps that puts a step into shed mode. A one-step window A at
       RELEASE_DELAY ``384 + 8 * P`` is followed back to back by ten steps at 384, so eight of
       them share the release of A and are released in its start cycle, and A must run in shed
       mode. With one cycle less only seven are, and A must not. A carries 48 inputs (16 at the
       small size) against SHED_INPUTS eight below that, and the eight lowest inputs carry two
       hits each, so the shed A must keep exactly the cap, show degraded and 16 shed hits in its
       record and leave 16 in SHED and 1 in SHED_STEPS. For every step the test derives ``R`` from
       the starts it drove and checks ``S = max(R, E(g - 1))``, ``D = 18 + n_in + n_s1 + n_s2``
       and the shed flag against the number of later steps with ``R <= S``. Full and small size
   * - shed_hits_saturate
     - the shed-hit field of the record. At ``P = 200`` a one-step window A at RELEASE_DELAY 4095
       is followed back to back by 20 steps at 384, and the first 18 of them share the release of
       A, so A and the first steps of B run in shed mode. Every port hits its first 46 channels
       four times per step, and L1_THR is 32767, so a shed step keeps 40 inputs and sheds 576 of
       its 736 hits. Every step must keep exactly 40 input events in shed mode and all 184
       otherwise. The schedule is checked as in shed_entry_boundary. B must shed more than 4095
       hits and show 4095 in its record, A must show its own shed hits, both must be degraded,
       and SHED and SHED_STEPS must match the shed steps reported by the sequencer. Full size
       only, because the small size cannot shed 4096 hits in one window within the hit rate of
       its two ports
   * - shed_spikes_without_input
     - spikes that go on without input. Full-scale weights, decay 0xFF and subtract reset
       saturate every membrane in three dense steps of an 80-step window, and the hidden layers
       then keep firing with no input events, so an unshed step takes about 210 cycles at
       ``P = 96``. With ``lag = S - R`` of each step, every shed step must take at most
       ``18 + caps`` (82) cycles, the lag must fall after every shed step, some shed step must
       have no input event and the full 16 layer 1 spike events, and the last step must start at
       its release. SHED_STEPS must equal the shed steps seen, SPIKES_DROPPED must be above zero,
       RELEASE_MISS and POOL_STALL 0, and every run of ``hit_ready`` low must stay within
       ``T_ready``. Full size only
   * - review_sustained_burst
     - 40 dense steps on every channel. With masking off, two 20-step windows hit every channel in
       every step, each port sending one hit per cycle from the second cycle of the step, and two
       quiet windows follow. With ``lag = S - R`` of each step, no step may start before its
       release, and every step must end before ``T_end(g + 8) + RELEASE_DELAY + D_max``. Every
       shed step must take at most ``18 + caps`` (82) cycles and less than ``P``, the lag must
       fall after every shed step, both dense windows must have shed steps, and the last step
       must start at its release. SHED_STEPS must equal the shed steps seen, SHED and
       SPIKES_DROPPED must be above zero, RELEASE_MISS, POOL_STALL, REJ_TIMESTAMP and MASKED 0,
       and ``hit_ready`` must never be low after init. There must be one record per window, and
       every result is also compared with the model. Full size only
   * - stuck_eight_masked, mask_release_burst, saturated_subtract
     - eight stuck channels masked within 64 steps in 12-step windows. mask_release_burst masks
       four hot channels, lets them go quiet and then runs a pile-up burst over channels 30 to
       60 with them inside it, and the burst masks further channels while it runs. No mask is
       released in it, because the burst keeps the hot channels' counts above MASK_OFF (the
       model's mask updates show only masks set). saturated_subtract fires layers 1 and 2 at
       threshold 32767, which needs a saturated membrane, and stores the decayed 32766 of a
       saturated membrane at threshold 1
   * - audit_conditioner_edges
     - the conditioner's pedestal, threshold and table bits. Port 0 has one channel row per case,
       with pedestal and threshold 8 and 6, 20 and 0, 255 and 0, 0 and 254, 0 and 255, and 0 and
       0, one channel mapped but disabled and one enabled but unmapped. One hit per step must end
       REJ_THRESHOLD for ``eff`` equal to the threshold, an amplitude below the pedestal, ``eff``
       0 at threshold 0 and amplitude 255 at threshold 255, and must be binned for ``eff`` one
       above the threshold (values 7, 1, 255 and 1). Hits above and below the threshold on the
       disabled and the unmapped channel must end MASKED. At MASK_ON 3 a disabled, an unmapped and
       an enabled channel of port 1 with a hit above the threshold in steps 0 to 2 must be
       auto-masked for step 3, and a channel with hits below the threshold in those steps must
       not. MASK_STATUS is read after the window, and the counters and the input events of every
       step must match the plan. Every result is also compared with the model. Full and small
       size
   * - audit_stuck_runs
     - the stuck run rule at STUCK_STEPS 3 with auto masks off, over two six-step windows back to
       back. On port 0 channel 0 repeats the amplitude of its first hit of each step but not of
       its second, and channel 1 the reverse. Channel 2 has no hit in step 2, channel 3 repeats a
       first hit below its threshold, channel 4 is disabled, channel 5 repeats from step 4 of A
       into step 0 of B, and channel 6 changes every step. Channels 0, 3 and 4 must be
       stuck-masked for step 3, channel 2 for step 6 and channel 5 for step 7, and channels 1 and
       6 never. STUCK_EVENTS must be 5, STUCK_STATUS must show exactly those five channels, and
       MASKED, REJ_THRESHOLD, BINNED and the input events of every step must match the plan.
       Every result is also compared with the model. Full and small size
   * - audit_mask_release
     - auto masks at the edges of MASK_ON, MASK_OFF, RELEASE_STEPS and the 64-step history, at
       MASK_ON 3, MASK_OFF 2 and RELEASE_STEPS 5 in one 72-step window. A probe hit below the
       threshold sets no occupancy and ends MASKED or REJ_THRESHOLD, so it shows the mask state of
       its step. A channel occupied in steps 0 to 2 must be masked for step 3 and released for
       step 65, when step 0 leaves the history and its count falls to MASK_OFF. A channel
       occupied in steps 0, 1 and 63 must be masked for steps 64 to 68 and released for step 69,
       five steps after the update that masked it. The counters, the input events of every step
       and MASK_STATUS after the window must match the plan, and every result is also compared
       with the model. Full and small size
   * - mask_change_at_hit_seal
     - a mask released and one set by the seal update of step 64, which the first hit of step
       65 makes. With MASK_ON 4, MASK_OFF 3, RELEASE_STEPS 8 and stuck detection off, channel 5
       is hot in steps 0 to 3 and channel 6 in steps 61 to 64 at HIT_LATENCY 200, so port 0's
       hits seal every step from 59 on. Two hits of channel 5 below its threshold in step 64 must
       end MASKED, and every other channel of port 0 has a hit in step 64, so its flush is long.
       From the first cycle of step 65 port 0 sends 24 hits back to back on channels 5, 6 and
       7, the first on channel 5, so the burst meets that flush. It does not fill the ingest
       FIFO, and ``hit_ready`` stays high at both sizes with seed 193. Every hit of
       channel 5 must be binned and every hit of channel 6 masked. MASK_STATUS is read in steps
       64 and 66, ACCEPTED, MASKED and BINNED must equal the counts of the stimulus,
       REJ_THRESHOLD and REJ_TIMESTAMP must be 0, and every run of ``hit_ready`` low must stay
       within ``T_ready``. Full and small size
   * - mask_change_fifo_full
     - the mask change of mask_change_at_hit_seal behind a full ingest FIFO. With the same
       settings and channels at HIT_LATENCY 300, port 0 sends steps 61 to 64 back to back up to
       the first cycle of step 65 and 40 hits of step 65 right behind them, one per cycle, so
       every step is sealed by the next one's first hit. Steps 61 to 63 carry a hit on every
       channel but 5 and 7, and the seal of step 64 waits for the flush of step 63 while the
       burst fills the FIFO. Step 64 has two hits of channel 5 below its threshold and one of
       channel 6, and the burst takes channels 5, 6, 7 and 5 in turn with values small enough that
       no pile-up sum saturates. At least one run of ``hit_ready`` low on port 0 must start
       after the first hit of the burst and end before its last hit, and every run must stay
       within ``T_ready``. MASKED must count the two hits of step 64 and every burst hit of channel
       6, BINNED every other hit, and REJ_THRESHOLD, REJ_TIMESTAMP and REJ_DUPLICATE must be 0.
       Steps 64 and 65 must have one and two input events, and the record must show the masked
       hits. MASK_STATUS is read in step 61 and after ``R(64)``. Every result is also compared
       with the model. Full and small size, where the longest run is 62 and 6 cycles with seed
       129
   * - weight_flip_ded
     - single and double flipped bits mid-window, poisoned record. Its passes before the probe
       fix had the flips in another core (see Flip probes)
   * - trig_latency_align, trig_late, trig_latency_zero
     - trigger cycles, late triggers, the 12-cycle first-to-threshold target
   * - trigger_late_edges
     - the issue cycle and the late flag at their edges, with quiet one-step windows on an idle
       sequencer, whose trigger arrives in ``A = T_end + 405``. TRIG_LATENCY 405, 404 and 406 give
       ``I = due = A`` (not late), ``I = A = due + 1`` (late) and ``I = due = A + 1`` (not late).
       Four pairs then start their second window in the end cycle of the first, which has
       TRIG_LATENCY 1023. A second window at 927 is due in the first one's issue cycle and must
       issue one cycle later and be late, one at 928 must issue at its due cycle, one at 0 must
       issue one cycle after the first and not be late, and one at 300, due long before the first
       issues, must follow it and be late. Every trigger must pulse in the cycle that the
       specification gives, every record must show the trigger and its late flag, TRIG_LATE and
       TRIGGERS must match, and with only TRIG_LATE enabled ``irq`` must rise exactly two cycles
       after each late issue and stay low otherwise. Full and small size
   * - trigger_queue_depth
     - the trigger queue at its depth. Forty quiet one-step windows run back to back at ``P = 72``,
       HIT_LATENCY 0, the RELEASE_DELAY minimum and TRIG_LATENCY 1023, so every trigger arrives
       in ``T_end + RELEASE_DELAY + 21`` and is due in ``T_end + 1023``. The test counts the
       triggers pending at each arrival from the planned cycles and requires 14 at the small size
       (RELEASE_DELAY 64) and 10 at full size (288), where no more can be pending. Every trigger
       must pulse at its due cycle, every record must show a trigger that is not late, and
       TRIG_DROPPED, TRIG_LATE and the TRIG_DROP and TRIG_LATE bits of IRQ_STATUS must stay 0.
       Full and small size
   * - axi_backpressure, record_fifo_full
     - TREADY stalls, FIFO drops
   * - record_full_push_and_pop
     - a record push that meets a full FIFO while its head leaves. Nine quiet one-step windows run
       back to back with TREADY low, and TREADY rises in the push cycle of the ninth record. That
       push must be dropped although the head is taken in the same cycle, the eight records must
       leave one per cycle from the rise, RECORDS_DROPPED must grow by one and ``irq``, with only
       REC_DROP enabled, must rise exactly two cycles after the push. With TREADY rising one cycle
       earlier all nine must leave in consecutive cycles and nothing is dropped. A record pushed
       into an empty FIFO with TREADY high must be taken in the next cycle. Full and small size
   * - masked_hits_saturate
     - the masked-hit field of the record. Every channel is disabled, and each port sends 88 hits
       per step at one per cycle with no duplicate and no stuck channel. Windows of 4094, 4095,
       4096 and 5000 hits, each as long as it needs, must show 4094, 4095, 4095 and 4095 masked
       hits and no shed hits, and MASKED must count every hit. Full and small size
   * - reset_mid_traffic, tag_survives_reset
     - reset under traffic and the first access after it. reset_mid_traffic runs windows of four
       steps with a trigger latency of 600 cycles, hot and stuck channels and settings away from
       their reset values. The reset falls in window 4, after the records and triggers of windows
       0 and 1 (compared with the model) and while the record of window 2 waits on TREADY and its
       trigger is pending. Every counter and IRQ_STATUS are read between the release of the
       last step of window 2 and the reset, against the model's ranges. During init the test
       reads every counter, IRQ_STATUS, every MASK_STATUS and STUCK_STATUS word and every live
       register and shadow against the model's reset state. A hit in cycle 0 carries the tag of
       the window open at the reset and is rejected, and the first window after the reset takes
       that tag again
   * - reset_after_write_back
     - a reset at the edge of the comparison margin. Two shower windows of four steps run at
       TRIG_LATENCY 0, so the trigger of window 1 issues in ``E + 3`` of its last step, and the
       reset is placed in ``E + 6`` from that trigger. The readout write-back in ``E + 5`` is
       then the last cycle before the reset. Every counter and IRQ_STATUS are read before the
       last step starts. All eight steps, both records and both triggers must match the model,
       the sequencer's own report and the model must both end the last step in ``E``, and one
       window after the reset is compared in full. Full and small size
   * - random_showers, trained_showers
     - the team's showers and noise on fixed seeds, with a template and with the trained model
   * - lane_intake_four_ports, three_live_windows
     - 192 channels pooled into 48 inputs of one lane at the nominal rate, three live windows
       with HIT_LATENCY above the step period
   * - paused_waits_for_record, param_entry_shared_then_freed, param_set_split_by_start
     - PAUSED waits for every record, a shared entry outlives a gap, a start between shadow
       writes keeps the complete old set
   * - record_push_meets_pop
     - a record push that meets a transfer at a full record FIFO. Nine quiet one-step windows run
       back to back at ``P = 96`` with TREADY low, so the ninth record is pushed in ``p = E + 3``
       into a FIFO of eight. With TREADY raised in ``p`` the head must be transferred in ``p`` and
       the push dropped. With TREADY high in ``p - 1`` alone the push must find room. A W1C of
       every IRQ_STATUS bit completing in ``p + 1`` must leave REC_DROP alone set after the drop
       and RECORD alone after the push, and ``irq`` with REC_DROP enabled must rise exactly in
       ``p + 2`` or stay low. Every window must trigger in its own push cycle while TREADY is
       low, the records must arrive in window order with the trigger bit, and RECORDS,
       RECORDS_DROPPED and TRIGGERS must rise by 8, 1 and 9 or by 9, 0 and 9. Every step must
       start at its release and take 18 cycles. Full and small size
   * - paused_after_last_record
     - the first paused cycle after the last record. The batches of record_push_meets_pop run
       with PAUSE set after the last start, once with the last record dropped and once pushed. A
       neuron write (TBL_CMD) set up in ``p`` must be refused with no wait state and one set up
       in ``p + 1`` accepted with three, while eight records still wait on TREADY. STATUS read
       with its first access in ``p`` must show PAUSED clear and in ``p + 1`` set. The neuron
       row read back after each batch must hold the last accepted write. Full and small size
   * - occupancy_short_windows, membrane_parity_poison
     - masking across 16-step windows, a flipped membrane bit poisoning its window. The passes of
       membrane_parity_poison before the probe fix had the flip in another core
   * - shed_cut_equal_nibble
     - the shed cut among values 48 to 63 of two 16-step windows, after three dense steps. The
       40-input cut keeps 23 inputs at 192 and 16 at 56 to 63 and then splits the pair of 55s on
       inputs 14 and 15. These two feed neurons 7 and 20 alone, with weight 80 (1100 in Q6.10,
       above the threshold of 1024), and layer 1 uses zero reset, so each neuron fires in a step
       exactly when its input is kept. Every shed step after the dense ones must keep 40 inputs
       and fire neuron 7 but not neuron 20, because the tie goes to the lower input index, and
       every unshed step must fire both. Both kinds of step must occur. Every result is also
       compared with the model. Full size only
   * - shed_cut_equal_values
     - the shed cut inside a tie. Three dense steps put the sequencer into shed mode, and 39
       inputs of every later step rank above the 40-input cut, so the last kept event comes
       from a tie at value 70, which fires its layer 1 neuron alone under zero reset. On even
       GSNs input 44 of lane 0 ties with inputs 84 and 86 of lane 1, on odd GSNs with input 46
       of lane 0, and input 84 then sits one below. Every shed step must keep 40 inputs and fire
       neuron 22 but none of neurons 23, 42 and 43, and both kinds of tie must be cut at least
       once. Masking and stuck detection are off. Full size only
   * - start_meets_apb_and_eos, param_queue_full_refusal, load_meets_scrub
     - requests that meet in one cycle (APB write, COMMIT, PAUSE and eos against a start, eos at
       a step boundary, a weight load against the scrubber) and every refusal reason but a start
       with no commit pending and an empty parameter queue. The passes of load_meets_scrub
       before the probe fix had the flips in another core
   * - start_refused_without_set
     - the refusal of a start with no commit pending and an empty parameter queue. After reset
       the shadow writes withdraw the commit that reset leaves pending, so STATUS must show
       neither COMMIT_PENDING nor an entry, and the first start must be refused with no window
       open, PQ_USED 0 and WIN_REFUSED in IRQ_STATUS. After a COMMIT the next start must run,
       and WIN_REFUSED and WIN_OPENED must read 1 each with one record. Full and small size
   * - start_pairs_and_eos
     - starts in consecutive cycles and ``eos`` around a start, at LENGTH 3 and ``P = 96``. A pin in
       the start cycle of the window before must be refused. A pin with the tag of a window that
       LENGTH has closed before its seal, or whose start cycle meets a PAUSE clear, must be refused,
       and a pin one cycle later must open a window. An ``eos`` sampled with the pin or in the start
       cycle, or acting in the last cycle of step 0, must end the window after step 0, and one
       sampled in that last cycle after step 1. An ``eos`` with a refused pin closes the open
       window, and one sampled in the last cycle of a window is ignored. WIN_OPENED and WIN_REFUSED
       are read after each group, and every record must show its window, its last step as decision
       step and its eos flag. Full and small size
   * - start_meets_writes
     - APB writes that complete from one cycle before a pin to two after it. Every parameter entry
       has a LENGTH of its own, so each record's last step names the entry its window ran on. A
       COMMIT completing by the pin cycle must be taken by that start, and a later one must stay
       pending for the next start. A shadow write with a commit pending must leave none pending and
       read back, and the start runs on the newest entry when the write completes by the pin cycle
       and on the committed set otherwise. A PAUSE clear completing by the pin cycle lets the start
       through and a later one does not. PAUSE set in the pin cycle refuses the start, and set in
       the start cycle it does not. Full and small size
   * - start_meets_queue_free
     - a start against a full parameter queue. RELEASE_DELAY 800 keeps entry A of a quiet one-step
       window allocated while three windows take entries B, C and D. With the shadows changed and no
       COMMIT, PQ_USED must read 4 and a start must share D. With a COMMIT pending, the start
       decided in the cycle that pushes A's record must be refused and the one decided a cycle
       later, when A is freed, must take the COMMIT, after which PQ_USED reads 4 and
       COMMIT_PENDING 0. A's step must start in ``T_end + 800``, take 18 cycles and push its record in the planned
       cycle. Full and small size
   * - start_at_init_end
     - starts decided in the last init cycle (127) and the first after it (128), with the shadows
       committed during init. The tables keep their reset values, so every hit of these windows ends
       MASKED, and each of the first two segments ends in a reset. Pins in consecutive cycles must
       give a refused start in 127 and a window from 128. A start refused in 127 must leave the
       commit pending, a shadow write completing in the next pin cycle must then make that start
       refused with the parameter queue empty, and one completing in the start cycle must not change
       the set of the window. A start in 128 is then followed by two shower windows with the tables
       loaded. WIN_OPENED, WIN_REFUSED and the records are checked in every segment. Full and small
       size
   * - review_start_edges
     - the edge cycles of a start and of ``eos``, at LENGTH 3 and ``P = 96``. The same hit word in
       ``T0`` and ``T0 + 1`` on the first and the last port, with the new window's tag, must raise
       ACCEPTED by 4, REJ_TIMESTAMP by 2, REJ_DUPLICATE by 0 and BINNED by 2, once with an unused
       tag and once with the tag of a closed window. Start and ``eos`` pins in ``T_end - 1`` of a
       window must give the new window its eos flag after step 0. An ``eos`` acting in the last
       cycle of a window sets its flag and the next window, started in ``T_end``, runs its whole
       length, while one acting in ``T_end`` with no start is dropped. STATUS read with its first
       access in ``T0`` or ``T_end`` must show WINDOW_OPEN clear, and in ``T0 + 1`` or ``T_end - 1``
       set. The records must show each window's last step and eos flag, and WIN_OPENED, WIN_REFUSED
       and STEPS must match the windows. Full and small size
   * - review_entry_free_edges
     - the cycle in which a parameter entry is freed. Set X has ``P = 96`` and one step, set Y
       ``P = 200`` and two. The probe set is Y with SHED_INPUTS 58, whose cost of 100 exceeds the period
       of X, so its COMMIT is refused while an entry of X is allocated. Each round runs a quiet
       window on a new X entry, whose record is pushed in ``p = T0 + 96 + RELEASE_DELAY + 21``, and
       a window on Y from ``T1``, before ``p`` or 50 cycles after it. With ``T1`` before ``p``, a
       COMMIT with its setup cycle in ``p`` must be refused and one in ``p + 1`` accepted, and
       PQ_USED must read 1 in ``T1``, 2 in ``T1 + 1`` and ``p`` and 1 in ``p + 1``. With ``T1``
       after ``p``, X stays allocated as the newest entry, PQ_USED must read 1 in ``p + 1``, ``T1``
       and ``T1 + 1``, and a COMMIT with its setup cycle in ``T1 + 1`` after a shadow write in
       ``T1`` must be accepted. Each X step must start in ``T_end + RELEASE_DELAY``, take 18 cycles
       and transfer its record in ``p + 1``. Full and small size
   * - stuck_clear_meets_seal, mask_on_zero_hot, trigger_chain_short_windows
     - a stuck clear meeting a seal, MASK_ON = 0 under hot channels, undecided first-to-threshold
       windows and triggers in consecutive cycles
   * - stuck_clear_meets_new_stuck
     - a stuck clear applied by the update in which the run reaches STUCK_STEPS. With
       STUCK_STEPS 3 and ``P = 200``, every probe channel has a hit of one amplitude in each step
       of a six-step window, so its run reaches 3 in the update of step 2. Window X clears one
       channel in the timer seal of step 1 and one in the cycle before the seal of step 2, and
       window Z clears its channel with the hit that seals step 1. The clear wins in each case.
       STUCK_EVENTS, IRQ_STATUS and STUCK_STATUS read after the release of step 2 must show no
       event, no STUCK and no stuck channel, and ``irq`` must stay low until the restarted runs
       reach 3 in the update of step 5. There it must rise no earlier than four cycles after the
       seal and no later than four after the release. In window Y one channel is not cleared and
       one is cleared in the seal cycle of step 2, so both are stuck at step 2, with two events
       and ``irq`` within the same bounds, and the update of step 3 releases the second. The
       records must show 0, 4 and 0 masked hits. Full and small size
   * - mask_write_meets_seal
     - MASK_CFG and RELEASE_STEPS written at a seal. Eight windows of seven steps at ``P = 96``
       each hit one channel of port 0. MASK_ON is moved between 3 and 100 in the timer seal of
       step 2 or in the cycle before it, and in the cycle of the hit that seals step 2 or in the
       cycle before it. A write in the seal cycle must apply from the update of step 3, so the
       windows must show 3, 0, 2, 3, 3 and 0 masked hits in their records and in MASKED. With
       MASK_OFF 10, RELEASE_STEPS goes from 100 to 1 in the cycle before the timer seal of step 3
       or in it, for a channel masked at step 2 that has no hit in step 3 and one in each of
       steps 4 to 6. The windows must show 1 and 2 masked hits. MASK_STATUS of the channel is
       read after each window. Full and small size
   * - start_meets_tag_seal
     - a start with the tag of a live window in that window's seal cycle. Pins in ``Tseal - 2``
       and ``Tseal - 1`` carry the tag of the window whose last step is sealed in ``Tseal``, so
       the start decided in ``Tseal - 1`` must be refused, with WIN_REFUSED clear in an
       IRQ_STATUS read in ``Tseal`` and set in one three cycles later, and the one decided in
       ``Tseal`` must open a window. A hit of the old
       window's last step in ``Tseal - 1`` must be binned, one stamped 0 in ``Tseal`` must be
       rejected against the old window and one in ``Tseal + 1`` must be binned for the new one.
       The first case is a two-step window at the reset front end. In the second, a one-step
       window at HIT_LATENCY 96 follows one at 1023, both at RELEASE_DELAY 1311, so its seal is
       that of the window before, 831 cycles after its own. WIN_OPENED must read 5, WIN_REFUSED
       2, BINNED 4 and REJ_TIMESTAMP 2. Full and small size
   * - reset_meets_last_pins
     - pins and outputs lost at a reset. A two-step window at TRIG_LATENCY 600 pushes its
       record while TREADY is low, and a one-cycle reset falls 550 cycles after the window's
       end, before its trigger is due. ``window_start`` and ``eos`` are sampled in the cycle
       before the reset. Reads during init must show WIN_REFUSED, WIN_OPENED and IRQ_STATUS at
       0 and no window open, and TVALID must stay low. The first window after init takes the tag
       of the lost start and must be accepted as window 0, and its record and trigger must be
       the only ones after the reset. The loss of the ``eos`` cannot be seen at the pins, because
       no window can be open in the first cycles after a reset. Full and small size
   * - reset_meets_trigger_and_write
     - the trigger pin and an APB write in the first cycle of a reset. Two windows of two steps run
       at TRIG_LATENCY 600, and the issue cycle ``I`` of each trigger is taken from its record,
       which must show a trigger that is not late. A one-cycle reset in ``I`` must leave the
       pulse in ``I``, and a three-cycle reset from ``I - 1`` must lose it. Each reset meets a
       write set up in the cycle before it (IRQ_ENABLE, then the TRIG_LATENCY shadow). After init
       the register must read its reset value, STATUS must read 0x11 and ``irq`` must be low.
       The model compares both segments and one window after the resets. Full and small size
   * - stuck_clear_queue_limit
     - the four-update limit of the stuck clears. With ``P = 72`` and HIT_LATENCY 1023, port 0
       has a hit on every channel in step 0 and none until cycle 1072 of the window. Hits of
       steps 11 to 15 then arrive two cycles apart, so the first seals steps 0 to 10 at once and
       each later one seals one step, and one STUCK_STATUS clear is written between every two
       seals. The flush of step 0 and the ten tokens behind it hold the update of step 11 for at
       least ``ChPerPort + 11`` cycles, so the clear for step 15 finds the updates of steps 11 to
       14 held and joins the clear of step 14. Channel 1, cleared for step 14, stays stuck-masked
       for its hit of step 15 and is stuck again from the update of step 17 instead of 16. The
       test fails unless the model reports the merge (a LIMIT line), and the model's
       expectation without the limit differs in steps 15 to 17. Full and small size
   * - settings_queue_limit
     - the four-update limit of the masking settings. With ``P = 72``, HIT_LATENCY 1023 and
       RELEASE_DELAY 1500, port 0 hits every channel in step 0 and then nothing until cycle 1071 of
       the window. Hits of steps 10 to 15 then arrive two cycles apart, so the first seals steps 0
       to 9 at once and each later one seals one step, and MASK_CFG or RELEASE_STEPS is changed
       between every two seals. Every sealing hit must be accepted in its planned cycle, and exactly
       two changes must find four updates certainly held, counted by the testbench from the logged
       hits and writes. MASK_STATUS and STUCK_STATUS are read in steps 16 to 24, and STUCK_EVENTS
       and MASKED must be above zero. Full and small size
   * - gsn_wrap
     - 66,038 steps of 72 cycles in one window of 246 steps and 257 windows of 256, so the 16-bit
       GSN wraps at step 10 of window 256 and the window sequence number wraps with the same
       window. Every step has one random hit (three at full size) off the hot channels, and
       eight hot channels fire for 40 steps in every 160. With MASK_ON 24, MASK_OFF 4 and
       RELEASE_STEPS 100, a hot channel is masked about 23 steps into its burst and released by
       RELEASE_STEPS, and five channels masked before the wrap are released after it. Window 255
       has RELEASE_DELAY ``22 * P`` and window 256 the minimum, so the last step of window 255
       and the first 19 of window 256 are released together and the sequencer sheds across the
       wrap (GSN 65,525 to 65,543 with seed 142). The test checks shed steps on both sides of
       the wrap and that the four dense steps around GSN 65,535 ran in shed mode. A stamp one
       step ahead and one after its seal are rejected on each side of the wrap, and MASK_STATUS
       is read at nine steps from 8 before to 40 after it. The testbench counts the hooks' GSN
       on past the wrap, so every step is compared against the model. The test runs at the
       small size only and takes about 2.5 minutes with ``-j 2`` (two passes of about 50 s and
       about 50 s of model).
   * - mask_age_saturation
     - the saturation of the mask age at 65535 seal updates. One channel stays masked from step
       0 to step 65647 under RELEASE_STEPS 65535, in 257 windows of 256 steps at ``P = 72``.
       MASK_STATUS after the updates of steps 65536 and 65647 must show it masked and after
       65648 released, a hit in step 65660 must pass unmasked, and MASKED must count exactly the
       4,099 hits sent while it was masked. Small size only
   * - pool_stall_overload
     - every channel of every port hit in 48 consecutive steps at ``P = 186`` and
       ``RELEASE_DELAY = 4092`` (22 steps), then two quiet windows. The pools fill and stall.
       The test checks POOL_STALL above zero, ``hit_ready`` of every port low for at most
       ``T_hold`` at a time, hit conservation, one record per window in order, and
       two windows after the drain that the model checks in full again. With one parameter set
       at this period the sample queues cannot fill, so no run of ``hit_ready`` low is expected,
       and the hold causes no release miss. The ``T_hold`` check therefore cannot fail here. A
       burst at a step boundary would drop ``hit_ready`` only for the FIFO's ``T_ready``, far
       below ``T_hold``, so the stimulus is left as it is. hold_one_set_backlog fills the queues
       with one parameter set.
   * - lane_hold_late_port, lane_hold_longest_latency, lane_hold_short_period
     - a port that seals its steps early behind a port sealed by the timer. Port 0 hits every
       channel from the first cycle of its steps, one hit per cycle, and ports 2 and 3 stay idle.
       At the small size port 0 hits every channel four times per step, so a step holds more hits
       than the 16-entry FIFO. Port 0 sends nothing in the ``k - 1`` steps before step 5, so the
       first hit of step 5 seals a full step and the empty ones at once and the rest of its burst
       fills the FIFO. ``k`` is the largest gap up to 4 that lets port 0 seal the full step before
       its timer seal, 2 in lane_hold_short_period and 4 in the other two. At full size the
       delayed burst makes the hits of steps 6 and 7 arrive back to back, and port 0 drops
       ``hit_ready`` for 6 cycles in each. The shed caps are lowered so that a COMMIT at
       ``P = 72`` is accepted. lane_hold_late_port runs HIT_LATENCY 300, RELEASE_DELAY 600 and
       ``P = 96`` with port 1 hitting every channel in step 0 only, and lane_hold_longest_latency
       does the same with HIT_LATENCY 1023, RELEASE_DELAY 1311 and ``P = 72``.
       lane_hold_short_period runs the default HIT_LATENCY and RELEASE_DELAY at ``P = 72``, and
       port 1 hits every channel of every step in the last ``ChPerPort + 4`` cycles before its
       timer seal. At the small size a full step's flush fits in the FIFO, so a burst behind
       one empty step would fill it for only two cycles. lane_hold_short_period therefore sends
       port 0's hits back to back there. Steps 0 to 2 get nine rounds, about one hit per cycle
       of their period, and step 3 gets 18 rounds, which run on through the empty step 4 up to
       the burst. From the sixth round the amplitude wraps in its 8-bit field, which the model
       follows. Records, triggers and counters are compared with the model, POOL_STALL must stay
       0, every run of ``hit_ready`` low must stay within ``T_ready`` of its own ``k``, and port
       0 must hold ``hit_ready`` low for longer than one seal. Full and small size
   * - port_skew_quiet, port_skew_random
     - ports of different real latencies. port_skew_quiet runs HIT_LATENCY 1023, ``P = 72`` and
       RELEASE_DELAY 1311 over five 16-step windows, and the last port has no hit from GSN 6 to 53
       while the others carry showers and noise. port_skew_random (seeds 146, 147, 161, 2008) draws
       HIT_LATENCY from 300 to 1023 and P from 72 to 120, and each port delivers its hits with its
       own delay, from prompt to 100 to 164 cycles before the timer seal. In every window port 0
       hits every channel of step 1 (four times at the small size), sends nothing in the next
       ``k - 1`` steps and hits every channel again from the second cycle of step ``1 + k``, so
       that burst waits behind the flush of the full step. ``k`` runs from 2 to 5 over the windows
       of port_skew_quiet. port_skew_random takes the largest ``k`` up to 5 that its HIT_LATENCY
       and window length allow, which is 5 with seeds 146, 147 and 161. Seed 2008 draws LENGTH 4,
       so its ``k`` is 2 at full size. At the small size a burst behind one empty step fills the
       FIFO for only two cycles, so there LENGTH 4 is raised to 5 and ``k`` is at least 3. Both
       check every result against the model, POOL_STALL and WIN_REFUSED at 0, every run of
       ``hit_ready`` low within ``T_ready``, and a run on port 0 longer than one seal. At full
       size port 0's full steps put the sequencer into shed mode, which the model predicts.
       SHED is 162 in port_skew_quiet and 404, 1201 and 393 with seeds 146, 147 and 161, against
       0, 0, 816 and 44 without the full steps.
       The testbench takes ``k`` as the largest GSN gap among the port's last 24 passing hits, an
       upper bound, because the FIFO head is not visible at the pins. Full and small size
   * - pool_read_back_to_back, pool_read_wrap
     - the registered pool read. Windows alternate between the minimum RELEASE_DELAY and six
       periods more, so the first six steps of each short window start in the cycle the step
       before ends. pool_read_back_to_back runs steps with one event per lane, one event in one
       lane, no event, equal values in every lane and a few events per lane, at least three of
       each back to back. pool_read_wrap sends over 3072 events through every lane with a dense
       step every 12, so every pool read wraps past its last entry. Step starts and ends,
       membranes, records and trigger cycles are compared with the model. Full and small size
   * - skew_latency_drop, skew_latency_drop_below
     - a window at HIT_LATENCY 1023 with port 0 early in every step, then a window at
       HIT_LATENCY 96. With RELEASE_DELAY at the ``HL_eff`` minimum (1308) every result is
       compared exactly and RELEASE_MISS must be 0. Below it (384) the test checks conservation
       and RELEASE_MISS within the model's range, and RELEASE_MISS must reach the misses that the
       lane passes force (see below). Full and small size
   * - skew_latency_rise_miss
     - a window at HIT_LATENCY 96 and RELEASE_DELAY 384 with port 0 early in every step, then 40
       steps at HIT_LATENCY 1023 that keep RELEASE_DELAY 384. The quiet ports are sealed only at
       ``T_end + 1023``, after every release of the second window, so RELEASE_MISS must be
       exactly 40 and no step of that window may start by its timer seal. Conservation and the
       model's range are checked as for skew_latency_drop_below. Full and small size
   * - skew_quiet_port_longest_latency
     - port 0 hits all its channels in steps 0 to 14 of 20 at HIT_LATENCY 1023 while the other
       ports are quiet, so its sample queue holds about 14 steps. It then skips four steps and
       hits every channel of step 19 from its second cycle (four times at the small size), so
       the burst waits behind the flush of step 14 and four seal tokens. Every run of
       ``hit_ready`` low must stay within ``T_ready`` (``k = 5``), and port 0 must hold
       ``hit_ready`` low for longer than one seal. Full and small size
   * - batch_seal_dense_steps, batch_seal_latency_zero
     - one timer seal covering several steps across a window boundary. HIT_LATENCY 1023 then
       807 seals four steps at once, each with late hits on every channel of one port mapped
       into lane 0. HIT_LATENCY 1023 then 0 seals 15 steps at once. Both windows run at their
       ``HL_eff`` minimum and are compared exactly. From the seal cycle port 1 sends every
       channel of a later step of B (four times at the small size), B7 in
       batch_seal_dense_steps and B14 in batch_seal_latency_zero, so the burst waits behind the
       flush and tokens of the timer seal. B14 is sealed 57 cycles after that seal, so its hits
       that wait longer are rejected as late. Port 1 must hold ``hit_ready`` low for longer than
       one seal, and every run must stay within ``T_ready`` of its own ``k``. Full and small
       size
   * - credit_dense_72, credit_dense_72_below, credit_dense_73, credit_dense_73_below,
       credit_lanes_288, credit_lanes_288_below, credit_long_batch_72, credit_chain_72,
       credit_chain_72_below, credit_chain_72_margin, credit_lanes_288_margin
     - the release credit of ``HL_eff`` under dense steps. Windows at HIT_LATENCY 1023 alternate
       with batches of steps that the timer seals together with the last step of the window before,
       every window at its ``HL_eff`` minimum plus an offset, until at least 64 dense steps have
       run. Every port sends ``P - 8`` hits per step, one per cycle, ports 1 and up from the start
       of the step and port 0 up to its timer seal and none in a batch. The dense, chain and long
       batch tests map channel ``i`` of every port to input ``i`` of one lane at ``P = 72`` (73 in
       credit_dense_73*), and the lanes tests give every port its own lane at ``P = 288``. A batch
       is one window of ``floor(1023 / P)`` steps, at most three at full size except in
       credit_long_batch_72, and in the chain tests two one-step windows behind windows of 40 steps.
       The offset is 0, -1 for ``_below``, and -10 and then -11 after a drain for ``_margin``.
       Except in credit_long_batch_72, every dense step must start from the later of its release and
       the end of the step before, later only when its queue bound reaches the release and then by
       the cycle after that bound, and RELEASE_MISS must lie between the late steps and those that
       may miss. Down to 10 cycles below the minimum no step may miss. At the minimum RELEASE_MISS
       and POOL_STALL must be 0 and the model must check the whole run, and credit_long_batch_72
       requires instead that the descriptor queue cannot fill and that no step is late without a
       pool stall. Every unshed dense step must carry every input event, STEPS must count every
       dense step after a drain, REJ_TIMESTAMP and WIN_REFUSED must be 0, and every run of
       ``hit_ready`` low must stay within ``T_ready`` of its own ``k`` at or above the minimum and
       within ``T_hold`` below it. Two shower windows are then checked in full. Full and small size,
       credit_long_batch_72 full size only
   * - seal_rate_early_port
     - the intake of a port that seals its steps early. At ``P = 72``, HIT_LATENCY 96 and the
       RELEASE_DELAY minimum, port 0 alone hits every channel and then piles up, one hit per cycle
       from the start of each step, over two 64-step windows. With ``P - 5`` hits per step its
       ``hit_ready`` must never fall, and with one hit more it must fall at least once. No other
       port may drop ``hit_ready``, every run must stay within ``ChPerPort + 8`` cycles and
       ``T_ready`` of its own ``k``, and REJ_TIMESTAMP must be 0. Full and small size
   * - dense_port_fifo_at_seal
     - a release delayed by hits that wait in the ingest FIFO at a seal. At ``P = 96``, HIT_LATENCY
       96 and the RELEASE_DELAY minimum, port 0 alone sends two windows of eight groups of four
       steps, with 96, 96, 96 and 40 hits at one per cycle. In the first window each step's hits end
       one cycle before its timer seal, and RELEASE_MISS must lie between the steps that start late
       and the steps above ``P - 5`` hits. In the second each group is sent from the start of its
       first step with five cycles between steps, and no step may start late or miss. Every step
       must start no earlier than its release and the end of the step before, and no later than
       ``T_end + 96 + 4 * ChPerPort + 38`` (a full FIFO at its seal) unless one of those two is
       later. Every run of ``hit_ready`` low must stay within ``ChPerPort + 8`` cycles and
       ``T_ready`` of its own ``k``. Full and small size
   * - pool_stall_queue_full
     - 16 dense steps at ``P = 187`` and RELEASE_DELAY 4095, then 32 dense steps at ``P = 72``,
       so the pools stall and the sample queues fill. ``hit_ready`` must fall for longer than
       ``T_ready`` and stay within ``T_hold``. Two shower windows after a drain are checked in
       full. Full size only, because the small pools never fill
   * - hold_sparse_backlog
     - the held step behind steps that hold no room in its lane. Window A at ``P = 187`` and
       RELEASE_DELAY 4095 opens with 15 steps of a single hit, which full-scale weights make run
       unshed for about 211 cycles each, and closes with 8 dense steps. 80 dense steps at
       ``P = 72`` follow, so the pools stall behind the dense steps and the sample queues fill.
       Every run of ``hit_ready`` low must stay within ``T_hold``, hit conservation holds,
       and two shower windows after a drain are checked in full. Full size only
   * - hold_one_set_backlog
     - the longest queue hold that one parameter set allows. 160 steps at ``P = 72``,
       HIT_LATENCY 96 and RELEASE_DELAY 1584 (``22 * P``) hit every channel of every port in
       cycles 1 to 64 of each step, and full-scale weights make an unshed step take ``D_max``.
       Long stretches of shed steps follow each unshed step. When the backlog falls back to
       seven steps, the next unshed step ends close to ``D_max`` after ``R(u + 8)`` with the pools
       full, and the sample queues fill behind it. Every run of ``hit_ready`` low must stay
       within ``T_hold`` and the longest must exceed ``T_ready`` (72). RELEASE_MISS must
       stay 0 while POOL_STALL is above zero, every unshed step must end less than ``D_max``
       after ``R(u + 8)``, and two shower windows after a drain are checked in full. Full size
       only
   * - hold_small_drop
     - the hold behind a full descriptor queue. 24 dense steps at ``P = 187`` and RELEASE_DELAY
       4095 are followed by 64 dense steps at ``P = 72`` and RELEASE_DELAY 160, which wait for the
       last long-delay release, so the descriptor and done queues fill. In the fast window every
       channel gets one hit above its threshold and two below it in the first 24 cycles of each
       step. ``hit_ready`` must fall for longer than ``T_ready`` (16) and stay within ``T_hold``.
       RELEASE_MISS must reach the 30 misses that the full queue forces (see below), STEPS
       must count every step after a drain, every window must deliver its record with no record
       or trigger dropped, and the model checks the region of the full queue in part. Two shower
       windows after the drain are checked in full. Small size only
   * - hold_drop_late_end
     - the latest end of ``G - 37`` that a drop allows. Window A at ``P = 187`` and RELEASE_DELAY
       4095 has 19 dense steps, and full-scale weights make every neuron fire, so the sequencer
       starts step 10 unshed 18 cycles before the release of step 18, the last of A. 40 dense
       steps at ``P = 72`` follow. Port 0 is quiet from step 13 to step 31 and its channels share
       the inputs of port 1, so its queue holds those seal tokens and fills only while its
       conditioner flushes step 47 (``G``), whose samples of ``G - 15`` wait for the end of step
       10. Every run of ``hit_ready`` low must stay within ``T_hold``, step 10 must run
       unshed, port 0's longest run must end within the tail after the end of ``G - 37`` with
       ``G`` taken from the run's first cycle, and two shower windows after a drain are checked
       in full. The tail checked is the specification's ``4 * ChPerPort + 18`` cycles. Full size only
   * - reset_queue_one_cycle
     - a one-cycle reset at step 20 of a HIT_LATENCY 1023 window while port 0's queue holds
       about 14 steps, then traffic on ports 0 and 1 compared with the model. Port 0 hits 48 of
       its channels (6 at the small size) in every step but skips steps 2 to 4 and hits every
       channel of step 5 from its second cycle. Port 0 must then hold ``hit_ready`` low for
       longer than one seal, and every run must stay within ``T_ready`` for ``k = 4``. Every
       counter and IRQ_STATUS are read just before the reset, against the model's ranges. Full
       and small size
   * - read_edges
     - the cycles a register read sees. ACCEPTED is read four times in a row with hits in every
       cycle from ``c - 4`` of the first read to ``c`` of the last, on one port or on one to four
       ports. STATUS is read from two cycles before to two after a start and a close (by
       LENGTH and by eos), and IRQ_STATUS around a refused start. Every read has its first
       access cycle fixed, every hit its acceptance cycle, and a read in the start cycle must
       not show WINDOW_OPEN.
   * - irq_set_cycles
     - the set cycle of each interrupt status source in turn, with only its bit enabled in
       IRQ_ENABLE. The reference cycle comes from the starts the test drives, the step formulas
       (``S = T_end + RELEASE_DELAY`` on an idle sequencer, ``D = 18 + n_in`` for inputs that fire
       no neuron) or the trigger pin, and in pass 2 each such step must also match the model's
       STEP line. ``irq`` must be low from the enable to the cycle before the set cycle and high
       from it, an IRQ_STATUS read with its first access in the set cycle must show the bit and
       one three cycles earlier must not, and ``irq`` must fall in the cycle after a W1C.
       WIN_REFUSED adds a W1C one cycle before a set cycle (the event wins), a W1C in the set
       cycle (both events cleared) and IRQ_ENABLE writes while the bit is set. STUCK has no
       reference in the step tables, so three windows read STUCK_STATUS every three cycles, the
       grid shifted by one cycle each time, to find ``u``. A fourth reads IRQ_STATUS around
       ``u + 4``, and every window must raise ``irq`` in ``u + 4``. RELEASE_MISS runs
       RELEASE_DELAY 100 and takes ``R' = S`` from the trigger, with IRQ_STATUS read every three
       cycles across it. The model leaves that step out, so its S and D are compared with the
       sequencer's own step report instead. DEGRADED takes ``E + 3`` of a window with a shed step
       from its trigger. The datapath DED and SEC, PARITY and DEGRADED run at full size only,
       because they need the full-size flip probes or a backlog. The passes of the first three
       before the probe fix had the flips in another core. The scrubber runs at both sizes, in one
       walk with the synapse memory idle, no window open and SCRUB_EN clear since reset. A double
       error in row ``r`` must set DED exactly in ``c + 7 + 3 * r`` and a single one SEC in
       ``c + 8 + 3 * r``, with the checks above, and SCRUB_DED and SCRUB_CORRECTED must read 1 after
       their set cycles. At full size the walk finds the rows that the weight error cases left
       flipped (two bits in row 20 of core 0, one in row 90 of core 2), and at small size the test
       flips row 3 of core 0 and row 18 of core 1. TRIG_DROP is not provoked, because it cannot act
       within the limits. Full and small size
   * - step_budget_decision_cycle
     - four one-step windows with ``D = 22``. STEP_BUDGET is lowered from 96 to 20 and raised
       from 20 to 96, once in the decision cycle ``S + 21`` (the step keeps the old value) and
       once in ``S + 20`` (the new value applies). OVERRUN must rise exactly in ``E + 1`` in the
       two windows whose decision cycle sees 20, ``irq`` must stay low in the other two, and
       STEP_OVERRUN must count the two. Full and small size
   * - irq_clear_meets_set
     - a W1C against a set in the next cycle for OVERRUN, RECORD and TRIG_LATE. Two quiet
       one-step windows run with STEP_BUDGET 0 and TRIG_LATENCY 5, so OVERRUN sets in ``E + 1``
       and RECORD and TRIG_LATE in ``E + 5``. W1Cs completing one cycle before these set cycles
       must leave the bits set, and W1Cs completing in them must clear them. IRQ_STATUS is read
       in ``E + 8``, and ``irq`` with the three bits enabled must stay high from ``E + 1`` in the
       first window and be high exactly in ``E + 1`` and ``E + 5`` in the second. Full and small
       size
   * - counter_visible_cycles
     - the first cycle from which each counter with a specified event cycle shows its event.
       The scenario runs twice, and every counter is read once per run with its first access
       one cycle before that cycle and then exactly in it. It must show the old count in the
       first run and the new one in the second. One-step windows on an idle sequencer give
       ``S = T_end + RELEASE_DELAY`` and ``D = 18 + n_in``, STEP_BUDGET is 20 and TRIG_LATENCY
       5, so every trigger is late and issues at ``E + 3``. Window A carries one hit of each
       kind (ACCEPTED from ``t + 3``, REJ_PARITY, REJ_RANGE, REJ_TIMESTAMP and REJ_DUPLICATE
       from ``t + 5``), its own start (WIN_OPENED from ``T0 + 2``) and a refused start
       (WIN_REFUSED from ``T0 + 2``). Window B overruns (STEP_OVERRUN from ``E + 1``, RECORDS
       from ``E + 5``), window C has the largest D so far (STEP_MAX from ``E + 1``, TRIGGERS
       from ``E + 5``), and window D reads a flipped membrane word in its layer 1 compare
       ``f = S + 6`` (PARITY_ERRORS from ``f + 3``, TRIG_LATE from ``E + 5``). Nine more windows
       with TREADY low drop the ninth record (RECORDS_DROPPED from ``E + 5``). Every hit must be
       taken in its planned cycle, every trigger must pulse in ``E + 3``, and every step must
       match both the sequencer's report and the model. SCRUB_CORRECTED and SCRUB_DED are pinned
       by scrub_walk_bound, and the datapath SEC_CORRECTED and DED by weight_halves_all_layers.
       Full and small size
   * - membrane_flip_windows
     - one stored membrane bit flipped around step 1 of a two-step window F, whose three input
       events fire no neuron, with window N behind it, in 13 cases. With ``f`` the compare of
       the flipped row's layer, a flip in ``S - 1``, in ``S`` or in ``f - 1`` must poison F, one
       in ``f`` or in ``f + 6`` must poison neither window, and one in ``f + 7`` or in ``E`` must
       poison N. At full size the flip is in core 7, which hosts layer 1 alone, and at small
       size in core 0, which also hosts layer 2 (compares ``f1`` and ``f2``). Only the compare of
       the row's layer reads it, so a row 0 flip in the layer 2 compare cycle must be lost, and
       five cases flip row 1 of core 0, which holds layer 2 at both sizes. PARITY must be set in
       exactly ``f + 3`` of the compare that reads the flip: IRQ_STATUS reads 0 in ``set - 6``
       where that read can be placed and 1 in the set cycle, PARITY_ERRORS reads the old count in
       ``set - 3`` and one more in ``set + 3``, and ``irq`` is low up to ``set - 1`` and high from
       ``set``. Two APB reads cannot be one cycle apart, so the counter's first cycle is held
       only to ``(set - 3, set + 3]``. Each case's step times must match the model's STEP lines, and every
       result is compared with the model. The ``f + 7`` flip shares its clock edge with the
       write-back, so the probe applies every flip one time unit after the edge, behind the
       RAM's own write. Every case flips bit 0 of row 0 while the membranes hold 0, so a flip
       can change only the parity outcome. Its passes before the probe fix had the flip in
       another core. Full and small size
   * - membrane_flip_traffic
     - membrane flips of any store, row and bit of a core, drawn from the seed (175 and 176),
       several per window, at STEP_PERIOD 200. First four three-step windows give every layer 1
       neuron one quiet hit per step, so layer 1 holds nonzero membranes and no neuron fires
       (``D = 18 + n_in`` must match the model, and the model's layer 1 membranes of each
       flipped core must all be nonzero after step 0). Up to four flips per window land in step
       1 where every layer of their core loses them: ``f`` to ``f + 6`` in a core with layer 1
       alone, ``f2`` to ``f1 + 6`` in a core that also hosts layer 2. The readout core has no
       such cycle and is left out. PARITY_ERRORS, IRQ_STATUS and ``irq`` must stay unchanged,
       no record may be poisoned, and the membranes, spikes and records must match the model.
       Then eight pairs of one-step quiet windows F and N run with L1_THR, L2_THR and RO_THR at
       32767 and the readout counting spikes, so a zero membrane with one flipped bit stays
       below every threshold and the last-step write-back stores 0. The cases cycle through a
       flip read by F (from ``S - 8`` to the core's first compare), one read by N (7 to 21
       cycles after the core's last compare in F), both and neither, each with one or two lost
       flips in F. The eight read flips are spread evenly over the cores. F and N must be
       poisoned as read, PARITY_ERRORS must grow by the number of reads, and ``irq`` must rise
       from three cycles after the first compare of the reading step in the flipped core to
       three cycles after its last. The small-size failures with both seeds, where a flip of
       row 1 of core 0 was seen three cycles after the readout compare, came from the probe,
       which applied the flips in another core, and the full-size passes before the fix had
       their flips in other cores as well. Full and small size
   * - scrub_walk_bound
     - the scrubber's walk bound with the synapse memory idle. With the engine paused and no
       traffic, one bit is flipped in the last row of one core and two bits of one half row in
       the last row of another. CTRL.SCRUB_EN is then set by a write that completes in ``c``,
       and no table access follows until the case ends. At full size the cases are SEC in core 0
       and DED in core 4, then SEC in core 7 and DED in core 2. At small size the row map gives
       28 rows in core 0 and 20 in core 1, and the cases are SEC in core 0 and DED in core 1,
       then the reverse. Each case runs twice after a reset, so the walk starts at row 0, and
       the flipped rows are reloaded through TBL_CMD after it. Each case runs four walks, each
       after a reset, and reads IRQ_STATUS or the counters in the set cycle of each event and
       in the cycle before it, with SEC in ``c + 8 + 3k`` and DED in ``c + 7 + 3k`` for row
       ``k``, because no row before them is written back. Every read must show exactly the
       events whose set cycle is at or before its first access cycle, a counter must read its
       base or one more, ``irq`` must rise exactly in the earlier set cycle, and both counters
       must have moved by exactly one once the walk is stopped. A further case flips one bit in
       every row of core 0, so every row is written back and the last row is read exactly at
       the bound ``c + 4 * N - 2``. It checks SEC at ``c + 8``, SCRUB_CORRECTED at ``N - 1`` and
       then exactly ``N`` at ``c + 4 * N + 4``, no change on the second pass, and SCRUB_DED
       unchanged. The earlier failures at both sizes came from the RAM probe, which applied
       each flip in another core. Full and small size
   * - scrub_multi_core_events
     - scrubber events of several cores in one row, at their exact set cycles. After a reset,
       with the engine paused and the synapse memory idle, row 40 (row 2 at the small size) is
       reloaded in the cores of the case and flipped again: one bit for SEC, a second single bit
       in the other half for a row corrected in both halves, or two bits in one half for DED.
       Every core reads the row in ``c + 2 + 3 * r``, so SEC sets in ``c + 8 + 3 * r`` and DED in
       ``c + 7 + 3 * r`` in all cores at once. Each kind runs two walks with only its bit enabled.
       Its counter is read once, in the set cycle (it must show one per core) or in the cycle
       before (it must read 0), IRQ_STATUS is read three cycles later, both counters must equal
       the number of cores after SCRUB_EN is cleared, and ``irq`` must rise exactly in the set
       cycle. The double errors are then flipped back, and a walk over every row must find
       nothing, because the single errors were written back and the double ones left alone. At
       full size the cases are SEC in core 1 with DED in core 4, SEC in cores 1, 2, 5 and 7 (both
       halves in core 5), DED in cores 0, 3 and 6, and SEC in the even cores (both halves in core
       2) with DED in the odd ones. At small size the two cores take one event of each kind in
       either order, two SEC (both halves in core 1) and two DED. Full and small size
   * - membrane_flip_between_compares
     - one flipped membrane bit per case in a window F of two steps, whose eight input events
       fire layer 1 neurons 0 to 7 and layer 2 neurons 0 to 3, so the layer 2 compare comes 13
       cycles after the layer 1 compare. A quiet window N follows, whose first step reads what
       F leaves. The 13 cases place the flip against a compare: the layer 2 row of core 0 in the
       layer 1 compare, in the cycle before and after the layer 1 write-back, in the cycle before
       its own compare and in it, the layer 1 row of core 0 between its compare and write-back,
       after it (read by step 1) and in the last step before the layer 2 compare (read by N),
       the layer 2 row of core 2 at full size (core 0 at the small size), and the class and
       layer 1 rows of the readout core around the layer 1 and readout compares. The test
       predicts each outcome from the rules of the specification. The first compare of the row
       after the flip reads it, one from the compare to six cycles later loses it, and every
       core and compare with a word of odd parity is one error set three cycles after the
       compare. IRQ_STATUS must be clear three cycles before each set cycle and set in it, a
       W1C just ahead of a later set cycle separates two errors, ``irq`` must follow, and
       PARITY_ERRORS, the poisoned flags of F and N and the sequencer's step times and event
       counts must match. The values that the flipped words give are compared with the model.
       Full and small size
   * - membrane_two_flips_one_step
     - two flipped bits read in one step, with the windows and checks of
       membrane_flip_between_compares: two lanes of one row (one error), two bits of one word
       (even parity, no error), both rows of one core (two errors), two cores in one compare,
       two cores in two compares, a membrane bit and the parity bit of one word (no error), one
       read and one lost flip in one core, and one bit flipped twice (no error). Full and small
       size
   * - weight_halves_counted
     - datapath weight errors in both halves of a row, counted per half row of every core. Row 37
       of every core (row 5 at the small size) is loaded with weight 127 in one lane of each half
       that holds lanes, so one input event reads it in all cores in its bus cycle ``t = S + 3``
       and fires those lanes. Each case flips stored bits of the row, check bits included, and runs
       a window of two steps with one such event in each. At full size the cases are one flipped
       bit in each half of cores 0, 2, 4, 5 and 7 (SEC_CORRECTED +10 per read, where a count per
       core would give 5), two in each half of cores 1, 3, 4 and 6 (DED +8), one in one half and
       two in the other in every core (+8 each), and a mix of one and both halves in five cores (+4
       each). At the small size the two cores take one bit in each half, two in each half, one of
       each in either order, and two bits in half 1 of core 0 beside one bit in each half of the
       other core. A small-size row keeps both codewords with its lanes in half 0, so the double
       error in half 1 must count and poison while every lane fires. After each step SEC_CORRECTED
       and DED must have moved by exactly one per half row with one and with two flipped bits.
       IRQ_STATUS must show neither bit in ``t + 2`` and exactly the expected ones in the set cycle
       ``t + 5``, and ``irq`` must rise there and fall after a W1C. Every lane in a half with two
       flipped bits must stay silent and every other driven lane must fire, each window with a
       double error must be poisoned and the others not, and the step times, spikes, membranes and
       records (decision included) are compared with the model. Full and small size
   * - weight_halves_all_layers
     - datapath weight errors in the rows of layer 2, readout and recurrent events, counted per half
       row of every core. Every layer decays to 0 and layer 2 recurrence is on, so in a window of
       two steps only the carry links step 0 to step 1. Three chains each start from one input that
       fires one layer 1 neuron with weight 127. Chain 0 fires one layer 2 lane in each half of
       every layer 2 core, chain 1 fires two other lanes per core (lanes 1 and 2 at the small size),
       whose W3 rows drive one class lane per half in spike-count mode, and chain 2 fires one lane
       of core 0, whose Wrec row drives the chain 0 lanes in step 1 from the carry alone. Every
       other W3 and Wrec row of these sources is zero. Each window has one input event per chain in
       step 0 and none in step 1. Four cases per row kind flip one bit in each half, two in each
       half, one of each, and a mix, spread over the layer 2 cores for W2 and Wrec and over the W3
       rows of the chain 1 sources, so that a count per core would differ from a count per half. At
       the small size layer 2 has one core, so its W2 and Wrec cases differ only in the two halves.
       One window runs the three chains together, with two damaged W1 rows, a damaged W2 row, a
       damaged W3 row and the chain 2 readout event that reads a damaged W3 row in the readout core
       and a damaged Wrec row in core 0 in one cycle. The testbench works out from its chains which
       rows are read in which bus cycle ``t`` (input, layer 2 and readout slots of the step table).
       SEC_CORRECTED and DED must move by exactly one per flipped half row read, IRQ_STATUS must
       show neither bit three cycles before the first set cycle ``t + 5`` and exactly the bits set
       by then in it, ``irq`` must rise there and fall after a W1C, and every window with a double
       error must be poisoned and the others not. Every lane in a half row with two flipped bits
       must stay silent, and the layer 1, layer 2 and class spikes of both steps, the step times and
       the event counts must match both the testbench's expectation and the model. Then a W1, a W2,
       a W3 and a Wrec row are damaged in both halves (with a third half row in another core for W2
       and Wrec at full size), once with one flipped bit per half and once with two. Each of these
       windows runs twice, and SEC_CORRECTED or DED must show the old count to a read whose first
       access is one cycle before the set cycle and the new count to one in the set cycle. Full and
       small size
   * - ecc_both_halves_case
     - one W1 row read with errors in both halves, in one fixed setup. While paused from reset,
       every synapse row of every core is written with zero weights, except W1 row 222 of core 3,
       which holds the positive weights ``9 + 7 * l`` in all 16 lanes. Channel ``c`` maps to input
       ``c`` with pedestal and threshold 0, the neuron table gives threshold 1 to layer 1 neurons 48
       to 63 and 32767 to every other neuron, and the shadows are STEP_PERIOD 72, WIN_LENGTH 1,
       HIT_LATENCY 0, RELEASE_DELAY 288, L1_CFG 0x8C0, TRIG_CLASS_MASK 0 and shed caps 32, 16 and
       4 (cost 70). Each window carries one hit on channel 222 (port 3, timestamp 0, amplitude
       255), so every core reads row 222 in ``t = S + 3`` and both counters show the read from
       ``t + 5``. The row is given two flipped weight bits in each half (SEC_CORRECTED +0, DED +2,
       no lane of core 3 fires, D = 19), one sign bit in each half (+2 and +0, all 16 lanes fire,
       D = 35), and one sign bit in half 0 beside two bits in half 1 (+1 each, lanes 0 to 7 fire,
       D = 27). An uncorrected sign bit would silence its lane. Each damaged row runs four windows
       with one interrupt bit enabled, so SEC_CORRECTED and DED are each read once one cycle before
       ``t + 5`` and once in it. IRQ_STATUS must be clear in ``t + 1`` and show exactly the
       expected bits in ``t + 8``, ``irq`` must rise in ``t + 5`` for an enabled bit that is set and
       stay low otherwise, and both counters must have moved by exactly the expected step after
       the step. A last window reads the restored row, which must fire all 16 lanes and count
       nothing. Step times, spikes, membranes and records (poisoned exactly for a double half) are
       compared with the model. Full size only, because the small size has no core 3 and no
       channel 222
   * - random_traffic, random_traffic_reset
     - showers with noise, malformed hits, port and AXI backpressure, refused starts and a reset
       in mid-traffic, drawn from the seed (see below)
   * - random_config
     - a parameter set drawn per window, with COMMIT refusals and the traffic to match, host
       reads and writes under traffic, refused starts, the ``irq`` pin and table rounds while
       paused, drawn from the seed (see Random configuration). Full and small size
   * - eos_meets_backlog
     - an ``eos`` that acts while released steps wait. Window A has four steps at ``P = 100``
       and RELEASE_DELAY 2000, and window B follows it back to back at the RELEASE_DELAY
       minimum, so the first steps of B are released in the cycle of the last step of A. The
       ``eos`` of B acts 30 cycles after that release, in step 20. Window C starts in the cycle
       B closes, and its ``eos`` acts in the first cycle of its step 1. Window D starts in the
       cycle C closes. Layer 2 recurrence is on with subtract reset, and the readout counts
       spikes. Each ``eos`` must meet at least two released steps that have not started, taken
       from the nominal releases and the sequencer's step starts (16 or more were seen at both
       sizes with seed 251). The last step of A and the first step of B must run in shed mode.
       The records must carry the eos flag for B and C only and the last step of every window as
       decision step. Every membrane row of each window's last step must be written back as zero,
       no class may count more spikes than its window has had steps, and at least one window
       must start its first step in the end cycle of the step before. Every step must take
       ``18 + n_in + n_s1 + n_s2`` cycles and start no earlier than the end of the step before.
       Everything is also compared with the model. Full and small size
   * - reset_port_first_cycle
     - the ports in the first cycles after a reset. After power-up every port presents a hit from
       cycle 0 for the window that starts in cycle 128 on the shadows that reset leaves
       committed, and an ``eos`` closes that window after step 1. A shower run follows, and a
       one-cycle reset falls in its window 4 while the record of window 2 waits on TREADY and its
       trigger is pending. A hit is presented on every port through that reset, for a window that
       again starts in cycle 128. After each reset every port must take its hit exactly in cycle
       129, which also checks ``hit_ready`` in cycle 128, where the pin monitor does not look. The
       hits end MASKED, because the channel table resets to disabled. ``m_axis_tvalid`` and
       ``trigger`` must stay low from the end of each reset until the release of the new window's
       last step. One shower window after a pause is then compared in full. Full and small size
   * - scrub_stop_boundary
     - the row that the scrubber reads after SCRUB_EN is cleared. After a reset the walk reads row
       6 of every core in ``t``, and in one core row 7 holds two flipped bits and row 8 one. A
       write clearing SCRUB_EN completes in ``t``, ``t + 1``, ``t + 2`` or ``t + 3`` with the
       memory idle. From ``t + 2`` on row 7 must be read in ``t + 3``, with DED set exactly in
       ``t + 8``, and row 8 must not be read. Earlier, neither may be read. SCRUB_EN is set again
       by a write completing in ``c = t + 40``, and the walk must go on with the row after the
       last one read, so SEC must set in ``c + 8`` after row 7 was read, and otherwise DED in
       ``c + 7`` and SEC in ``c + 11``. IRQ_STATUS is read every three cycles from three cycles
       before the first of these set cycles. Two further
       cases run the engine, and a one-step window of four quiet input events reads the synapse
       memory in ``t + 3`` to ``t + 6`` (its step must start in ``t`` and take 22 cycles). With
       the clear in ``t + 2`` the waiting read of row 7 must still be made, after ``t + 8``, and
       with the clear in ``t + 1`` it must not. SCRUB_CORRECTED and SCRUB_DED must end at 1 in
       every case. Full and small size
   * - scrub_write_back_held
     - a scrub write-back held by the datapath and by a table load. After a reset the walk reads
       row 10 of the last core, which holds one flipped bit, in ``t``, the start of a quiet step
       whose four input events read the synapse memory in ``t + 3`` to ``t + 6``. The write-back
       must wait for ``t + 7``, so SEC sets in ``t + 10``, and row 11, with two flipped bits, must
       be read in ``t + 8`` and set DED in ``t + 13``. With both bits enabled and a W1C in
       ``t + 11``, ``irq`` must be low up to ``t + 9``, high in ``t + 10`` and ``t + 11``, low in
       ``t + 12`` and high from ``t + 13``. The step must start in ``t`` and take 22 cycles.
       Two more walks run paused, with a weight write set up in ``t`` whose access cycles are
       ``t + 1`` to ``t + 3``. Into row 15 it must leave the write-back of row 10 in place (SEC in
       ``t + 6`` or ``t + 7``, SCRUB_CORRECTED 1). Into row 10 it must cancel the write-back and
       the event (SEC clear, SCRUB_CORRECTED 0), and the row must read back as loaded. Neither row
       may report an error when the walk comes round again. Full and small size
   * - scrub_mixed_row_kept
     - a scrubbed row with one flipped bit in half 0 and two in half 1, with the engine paused
       and the memory idle. The row (row 10 of the last core, read in ``t``) must set DED in
       ``t + 5`` and not be written back, so row 11, with one flipped bit, is read in ``t + 3``
       and sets SEC in ``t + 9``. A W1C of DED in ``t + 7`` must leave ``irq`` low in ``t + 8``
       only, and IRQ_STATUS read in ``t + 12`` must show SEC alone. The row must set DED again
       when the walk comes round, in ``t + 3 * N + 6``. SCRUB_CORRECTED must read 1 and
       SCRUB_DED 2. Full and small size
   * - tbl_read_double_half
     - table reads of a weight row with flipped bits. With the engine paused a row is written
       and up to three stored bits are flipped before it is read back: two data bits in half 0
       or in half 1, a data and a check bit, two check bits, two in one half with one in the
       other, and one in each half. A half with two flipped bits must read as stored and a half
       with one must read corrected, in all 128 bits. Full and small size
   * - small_row_upper_half
     - the half row beyond the lanes of a core. A row of core 0 and of the last core is written
       with 16 different bytes and must read back whole, with one flipped bit of half 1
       corrected and two read as stored. Three one-step windows then read input rows with two
       flipped bits in half 1 of core 0, one in half 1 of the last core, and none. Only the
       first record may be poisoned, DED and SEC_CORRECTED must read 1 and IRQ_STATUS must show
       both. After a reset an idle scrubber walk must count the single error of half 1 in
       SCRUB_CORRECTED and the double one in SCRUB_DED in their set cycles, and a walk after a
       second reset must find only the double error, because the single one was written back.
       The model keeps all 128 bits of a weight row at both sizes. Full and small size
   * - tbl_cmd_whole_word
     - TBL_CMD decoded on its whole word. For a weight, a channel and a neuron row, a row is
       written, other values are staged, and the commands 0x101, 0x102, 0x201, 0x10001,
       0x80000001, 0x80000002, 3, 5, 6, 9, 0 and 0xFFFFFFFF must each end in PSLVERR with no
       wait state. The staging registers must keep the staged values, and a read (command 2)
       must return the row as first written. Commands 1 and 2 must take the wait states of their
       table. Full and small size
   * - tbl_read_clears_staging
     - table reads over staging words of all ones. A channel and a neuron row written with every
       bit outside their fields set must read back with those bits and DATA1 to DATA3 at 0, also
       straight after a weight read that filled DATA1 to DATA3, and a weight row must replace all
       four words. Four channels of different ports are mapped to one input and a fifth is
       refused. After a reset the channel rows must keep pedestal, threshold and input with mapped
       and enable clear, and the neuron and weight rows must be unchanged. The input must then
       take four new channels and refuse a fifth, and a channel that names it unmapped must be
       accepted. Full and small size
   * - mask_release_same_update
     - auto masks that use the state before the update. A fresh channel on the first and on the
       last port has one hit in every step of a ten-step window. With MASK_ON 2, MASK_OFF 8 and
       RELEASE_STEPS 0 or 1 the channel must be masked for the hits of steps 2, 4, 6, 8 and 9
       only, so one update never both masks and releases it. With MASK_ON and MASK_OFF both 3 and
       RELEASE_STEPS 0 it must be masked from step 3 on. MASK_STATUS is read in every step and
       after the window, and MASKED and the record's masked hits must match. Stuck detection is
       off. Full and small size
   * - read_setup_in_reset
     - accesses whose setup cycle is the last cycle of a reset of one or five cycles. A read must
       complete in cycle 2 and a write in cycle 1, with PSLVERR for an unmapped and an unaligned
       read, a write to ID, HIT_LATENCY 1024, a partial PSTRB and a TBL_CMD during init, and none
       for STATUS, ACCEPTED, IRQ_ENABLE, HIT_LATENCY 200 and CTRL. STATUS must read 0x18 and
       ACCEPTED 0, and follow-up reads during init must show the effect of each write and none
       of a refused one. No input or write can change a register in cycle 0 after a reset, so
       the values of cycle 1 cannot be told from those of cycle 0 at the pins. The model takes
       every read from the cycle before its completion. Full and small size

Flip probes
~~~~~~~~~~~

The testbench flips stored bits through probes bound into the RAM wrappers, ``cb_tb_ram_probe``
for the behavioral synapse macros and ``cb_tb_ff_probe`` for the flip-flop membrane stores
(``dv/tb/cb_tb_hook_mon.sv``). Each probe registers a handle under its instance path, and a test
finds the store of a core by that path. The simulator builds one class per parameter set, so a
class method that wrote the store reached one fixed instance of that set, whichever handle it was
called on. Both probes now queue the request in one handle class (``cb_tb_flip_pkg``), and each
instance applies its own queue from a clocked process of its own, one time unit after the
falling edge at which the test asks for a synapse flip (ahead of the next read) and one time
unit after the next rising edge for a membrane store. A membrane probe applies every flip asked
before an edge.

Before that fix the flips of a parameter set all landed in the same instance, so most of them
changed another core than the test named. The failures of scrub_walk_bound at both sizes and of
membrane_flip_traffic at the small size came from this. The passes of weight_flip_ded,
load_meets_scrub, irq_set_cycles, membrane_parity_poison, membrane_flip_windows and
membrane_flip_traffic before the fix had their flips in other cores than planned. None of these
tests is listed in ``KNOWN_ISSUES`` of ``dv/run_top.py`` any more.

Scrubber checks
~~~~~~~~~~~~~~~

The specification gives the scrubber's walk timing with the synapse memory idle. With the write that
sets SCRUB_EN completing in ``c``, the ``k``-th row of the walk is read in ``c + 2 + 3 * k + j``,
where ``j`` counts the write-backs before it. A single error then sets SEC in ``c + 8 + 3 * k + j``
and a double one DED in ``c + 7 + 3 * k + j``, and SCRUB_CORRECTED and SCRUB_DED show the event from
that cycle. A load write to the row in ``t + 1`` or ``t + 2`` of its scrub read ``t``, or later but
before the write-back of a row that needs one, cancels both the write-back and the event. The model
does not predict these events, and they are checked as follows:

- The core unit testbench times every scrub read, write-back, counter step and the first
  IRQ_STATUS set of SEC and DED in a walk after reset. Every core has the same errors (core 0
  has more), so the events of all cores meet in one cycle and the counters step by the core
  count. It
  reloads a SEC row and a DED row in ``t + 1`` to ``t + 4`` and checks which loads cancel the
  event and that a reloaded row never reports again. It also starts a table read or write of
  another row of the core in ``t + 1`` to ``t + 4`` of a SEC row's scrub read. The write-back
  must then store the corrected row with its own check bits also when it is granted while the
  table access waits for its acknowledgement, and the test fails unless a read and a write each
  meet one.
- ``cb_core_chk`` asserts that a DED pulse comes exactly three cycles after the scrub read and a
  SEC pulse one cycle after the write-back, that every write-back is counted, and that no DED
  follows a load of the row after its read. The scrub_exclusion proof states the same for DED as
  ``a_cancelled_no_ded``.
- scrub_multi_core_events and irq_set_cycles check the set cycles, the counter steps and ``irq``
  at the top level at both sizes.
- scrub_walk_bound checks the idle walk at its exact read and set cycles, also with every row
  of core 0 written back.
- scrub_stop_boundary checks which row is read last when SCRUB_EN is cleared, with the memory
  idle and with a read that waits for the datapath, and the row that a later set reads first.

Ingest FIFO runs
~~~~~~~~~~~~~~~~

Outside a queue hold ``hit_ready`` falls only when the ingest FIFO fills while the conditioner seals
steps. The lane hold, port skew, quiet port, batch seal and reset queue tests force this with a
burst at a step boundary and check every run against ``T_ready`` of its own ``k``, except the
reset queue test, which checks every run against ``T_ready`` of the burst's ``k`` (4).

A seal takes three cycles in which the conditioner takes no hit, so a single seal that meets a
full FIFO can drop ``hit_ready`` for up to three cycles with no burst behind it. Each of these
tests therefore requires a run longer than three cycles on the burst port, and a shorter run does
not count as a fall. In lane_hold_short_period at the small size port 0's back-to-back hits fill
the FIFO before the burst, and one seal on the way drops ``hit_ready`` for exactly three cycles.

The figures below are for the burst port with the seeds of the ``TESTS`` table. For
port_skew_random seeds 146, 147 and 161 give the same ``k`` and longest run, and seed 2008 has
rows of its own.

.. list-table::
   :header-rows: 1
   :widths: 34 10 10 14 16 16

   * - Test
     - Size
     - ``k``
     - ``T_ready``
     - Longest run
     - Runs
   * - lane_hold_late_port
     - full
     - 4
     - 78
     - 64
     - 3
   * - lane_hold_late_port
     - small
     - 4
     - 22
     - 8
     - 1
   * - lane_hold_longest_latency
     - full
     - 4
     - 78
     - 64
     - 3
   * - lane_hold_longest_latency
     - small
     - 4
     - 22
     - 8
     - 1
   * - lane_hold_short_period
     - full
     - 2
     - 72
     - 58
     - 3
   * - lane_hold_short_period
     - small
     - 2
     - 16
     - 16
     - 2
   * - port_skew_quiet
     - full
     - 5
     - 81
     - 67
     - 5
   * - port_skew_quiet
     - small
     - 5
     - 25
     - 11
     - 5
   * - port_skew_random
     - full
     - 5
     - 81
     - 67
     - 13, 9, 16
   * - port_skew_random
     - small
     - 5
     - 25
     - 11
     - 8, 8, 10
   * - port_skew_random seed 2008
     - full
     - 2
     - 72
     - 65
     - 21
   * - port_skew_random seed 2008
     - small
     - 3
     - 19
     - 5
     - 10
   * - skew_quiet_port_longest_latency
     - full
     - 5
     - 81
     - 67
     - 1
   * - skew_quiet_port_longest_latency
     - small
     - 5
     - 25
     - 11
     - 1
   * - batch_seal_dense_steps
     - full
     - 8
     - 90
     - 76
     - 1
   * - batch_seal_dense_steps
     - small
     - 6
     - 28
     - 28
     - 1
   * - batch_seal_latency_zero
     - full
     - 15
     - 111
     - 97
     - 1
   * - batch_seal_latency_zero
     - small
     - 15
     - 55
     - 41
     - 1
   * - reset_queue_one_cycle
     - full
     - 4
     - 78
     - 48
     - 5
   * - reset_queue_one_cycle
     - small
     - 4
     - 22
     - 6
     - 1

Each empty step sealed with the full one lengthens the run by 3 cycles, as the ``3 * (k - 2)``
term allows. Where the full step has a sample on every channel, the runs stay 14 cycles below
``T_ready`` unless the FIFO still holds hits of that step when the burst arrives.
reset_queue_one_cycle stays 30 cycles below at full size and 16 at small size, because its full
step has samples on three quarters of the channels. Two runs at the small size meet ``T_ready``
exactly, so a run one cycle longer fails the test. In batch_seal_dense_steps (28 cycles) port 1's
hits on every channel of GSN 5 end four cycles before its burst of GSN 11, the worst case the bound
is derived from. In lane_hold_short_period (16 cycles) port 0's back-to-back hits of step 3 run up
to the burst of step 5 with the FIFO full, the same worst case for ``k = 2``. In
batch_seal_latency_zero the timer seals B14 57 cycles after the burst starts, so 48 of the 64
burst hits at full size and 16 of the 32 at small size are rejected as late.

Queue hold
~~~~~~~~~~

Every run of ``hit_ready`` low in the queue hold tests is measured against ``T_hold`` of the
Overload section as ``hold_bound`` in ``dv/tb/cb_tb_hold.svh`` computes it, with the tails of
``4 * ChPerPort + 18`` at full size and ``4 * ChPerPort + 20`` at small size. The longest runs of
hold_one_set_backlog, hold_sparse_backlog, hold_drop_late_end and hold_small_drop below were
measured with the seeds of the ``TESTS`` table on the RTL with the registered flush event. Those
of pool_stall_overload and pool_stall_queue_full are from the RTL before it and were not measured
again.

.. list-table::
   :header-rows: 1
   :widths: 30 10 15 15 15 15

   * - Test
     - Size
     - ``T_hold``
     - Limit checked
     - Longest run
     - RELEASE_MISS
   * - pool_stall_overload
     - full
     - 274
     - 274
     - 0
     - 0
   * - hold_one_set_backlog
     - full
     - 274
     - 274
     - 89
     - 0
   * - pool_stall_queue_full
     - full
     - 2675
     - 2675
     - 259
     - 59
   * - hold_sparse_backlog
     - full
     - 2675
     - 2675
     - 1536
     - 94
   * - hold_drop_late_end
     - full
     - 2675
     - 2675
     - 2522
     - 66
   * - hold_small_drop
     - small
     - 52
     - 52
     - 20
     - 41

Two tests come close to the bound, and their gaps are accounted for cycle by cycle on the RTL of
those runs. In both the stages of item 6 took 219 cycles from the end of ``G - 37``, 54 fewer than
the tail of 273 allowed then, because the samples of ``G`` that wait for room while ``G - 15`` is at
the head of a full queue are at most 11 (14 steps of 65 entries behind ``G - 15`` leave at least 53
of the 1028 entries to ``G``). Both runs started 17 cycles after ``T_end(G + 1)``, once the FIFO had
filled with hits of ``G + 2``. The flush now takes one cycle more, and the tail of the specification
grew with it.

- hold_one_set_backlog. The derivation gives a run of at most
  ``RELEASE_DELAY + D_max - 30 * P + 4 * ChPerPort + 18``, 164 cycles (163 with the earlier tail),
  and ``T_hold`` rounds the negative first term up to 0. ``G`` is step 75, and the unshed step 38
  ended 462 cycles after ``R(u + 8)``, 4 short of ``D_max``. The run was 163 - 54 - 17 - 4 = 88
  cycles on every port with the earlier tail, and 89 with the registered flush event.
- hold_drop_late_end. Step 10 (``G - 37``) runs unshed for 402 cycles, because 192 inputs are
  mapped, and ends 384 cycles after the release of step 18 (``G - 29``), 82 short of ``D_max``.
  The run was 2674 - 54 - 17 - 82 = 2521 cycles on port 0 with the earlier tail, and 2522 with
  the registered flush event. With
  every port mapped to its own lane the run ended 242 cycles before the end of step 10, because
  the samples of ``G - 15`` then go to port 0's own lane, whose pool does not fill, and only seal
  tokens need every lane.

pool_stall_queue_full and hold_sparse_backlog stay further below ``T_hold``, because their
unshed steps do not end next to the release of ``G - 29``. The full-size tests after a drop count
59, 94 and 66 release misses, which the bound covers.

At small size the sample queue of a port holds back the flush of its step ``G`` only until step ``G
- 56`` has started and the lanes have passed that start on, and the specification bounds that hold
by ``T_hold = 4 * ChPerPort + 20`` cycles (52). A run can start only once step ``G + 2`` is in
progress. With RELEASE_DELAY at most 4095, ``P`` at least 72 and ``D_max`` (46) below ``P``, the
step in progress is at most 58 steps past the last started one, so a run can only start inside the
tail. In hold_small_drop, ``G - 56`` is the last long-delay step, released in cycle 9256, and ``G +
2`` starts in cycle 9265. Eight hits, one per channel, do not fill the 16-entry ingest FIFO before
the tail ends, and with that stimulus ``hit_ready`` never fell. The test therefore adds two hits
below the threshold per channel and step, which fill the FIFO without changing a sample value. In
the run of the table both ports then held ``hit_ready`` low for 19 cycles from cycle 9281, and the
run ended 44 cycles after the release. It lies 3 cycles above ``T_ready``, and its length depends on
the actual tail, for which the specification gives only the upper bound.

The descriptor queue fills across the drop, and the engine counts 41 release misses. At least 30 of
them are forced. Up to the last long-delay release the queue holds that step and steps 0 to 30 of
the fast window, so a later step ``k`` enters it no earlier than the start of step ``k - 32``, and
every step runs for at least 18 cycles. Steps 32 to 61 therefore enter after their release, and the
test requires at least that count. The model's count of the queue, from each step's ``T_end`` to
its start, reaches 32 from cycle 6241, so it leaves out the step lines of GSN 7 to 119 and
RELEASE_MISS, and compares 39 steps instead of all 152. With one hit per channel and step and
compared without the region, all 152 steps matched the exact schedule and only RELEASE_MISS
differed (41 against 0), so the region is wider than this design needs.

Release at the minimum
~~~~~~~~~~~~~~~~~~~~~~

At the RELEASE_DELAY minimum the model expects every release on schedule, so skew_latency_drop,
batch_seal_dense_steps and batch_seal_latency_zero fail on any miss there. The minimum credits
three cycles per step in ``HL_eff``. With the registered flush event a dense flush takes 69
cycles at full size, so a lane gains exactly three cycles in each step of 72 cycles and the credit
has no margin per step left. The only margin is the 12 cycles that the minimum leaves above the
first step of a timer seal. This is derived from the stage lengths and has not been measured,
and the tests at the minimum run it only for their own traffic. The credit tests run dense steps
through timer seals of several steps at the minimum and one, 10 and 11 cycles below it, and all
but credit_long_batch_72 allow no miss down to 10 cycles below it.

Release misses below the minimum
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Below the RELEASE_DELAY minimum the model expects RELEASE_MISS only within a range, and its lower
end counts only steps released no later than their last seal. Two tests require misses that
the specification forces.

skew_latency_rise_miss raises HIT_LATENCY to 1023 and keeps RELEASE_DELAY 384 (160 at small
size). A step of that window is complete only after the timer seals it on the quiet ports at
``T_end + 1023``. Its scheduled release is the later of ``T_end + RELEASE_DELAY`` and the
previous step's actual release, and the previous step completes before this one, so every step
of the window misses. RELEASE_MISS must be exactly 40 at both sizes.

skew_latency_drop_below keeps the traffic of skew_latency_drop with RELEASE_DELAY 384 (160).
The quiet ports seal the last step of the first window and steps 0 to 11 of the second in one
timer seal. Lane 0 then runs their low and high passes one step at a time, and each pass takes
``n + 3`` cycles with ``n`` the 48 (6) channels that port 0 hits. A release is at most the later
of the first window's last release, ``T_end + RELEASE_DELAY`` and the previous step's
completion, so a step whose high pass ends after the first two cannot be complete at its
release. The testbench makes this count from the window cycles and requires at least that
many misses. It gives 32 at full size (steps 3 to 34), where the engine counts 38, and 8 at small
size (steps 5 to 12), where it counts 12. The model's range starts at 0 for this test, because
its lower end does not use the lane passes.

Random initial state
~~~~~~~~~~~~~~~~~~~~

The top-level testbench is built with ``--x-assign unique --x-initial unique`` and every run
gets ``+verilator+rand+reset+2 +verilator+seed+N``, with N the test's seed from the ``TESTS``
table, as in the unit testbenches. Every flip-flop, memory bit and X assignment therefore starts
from a random value that the seed fixes. Both passes of a test use the same seed, so they start
from the same state and drive the same stimulus, and a failure can be rerun exactly.

The pin monitor checks that ``hit_ready``, ``m_axis_tvalid``, ``pready`` and ``pslverr`` are low
in every cycle with ``rst_n`` low, the cycle before the first clock edge of the reset included
(reset cycle 0), and that ``trigger`` is low from reset cycle 1 on. Random initial state found
that ``m_axis_tvalid`` followed the record count, which clears only at the first edge of the
reset, so it was high in reset cycle 0 after power-up and when a reset met a pending record.
The record output now gates TVALID with ``rst_n``, as the APB port gates PREADY, and every test
checks it.

Random tests
~~~~~~~~~~~~

The random tests live in ``dv/tb/cb_tb_random.svh`` and draw a whole session from the seed. They
are compared with the model through the same two passes, so a draw needs no prediction of its
own. At the end each test drains, checks hit conservation and compares counters. A session is
made of:

- Settings: LENGTH 2 to 16, shed caps (SHED_INPUTS 16 to 40, SHED_SPIKES1 4 to 16, SHED_SPIKES2
  2 to 8), STEP_PERIOD from the smallest value the caps allow up to 48 above it, HIT_LATENCY 24
  to 160, RELEASE_DELAY 0 to 96 cycles above its minimum, layer thresholds, readout rule and
  mode, CLASS_THR, TRIG_CLASS_MASK, TRIG_LATENCY (0, or 16 to 416), MASK_CFG and RELEASE_STEPS.
- Windows: 10 to 16 windows with a random shower kind, centre and peak, pedestal noise, up to
  three hot and two stuck channels, pile-up bursts, runs of one to three dense steps that can
  push the sequencer into shed mode, early ``eos`` and gaps of up to three step periods. Before
  about a quarter of the windows new shadows (LENGTH 1 to 16, HIT_LATENCY, thresholds, trigger
  latency) are committed, and about a tenth of the starts meet PAUSE and are refused.
- Malformed hits: the shower generator's bad parity, wrong port, timestamp past the last step
  and duplicates, plus timestamps with bit 8 or 9 set, stale steps, unknown tags and a
  straggler of step 0 after its seal.
- Port backpressure: each port draws its arrival pattern per step. The hits are spread over the
  step and the jitter allowance, sent as a burst at the step start that leans on the DUT's own
  ``hit_ready``, or streamed with ``hit_valid`` gaps of 0 to 3 cycles. A port sends a dense step
  as a burst with a probability of 5/8. Hits that land after their seal are rejected as the model
  predicts.
- AXI backpressure: the TREADY duty (5 to 95%, or 100%) changes every 100 to 400 cycles, with
  holds of up to 1700 cycles and some of up to 21700 cycles that fill the record FIFO.
- Software load: STATUS and one counter are read every 150 to 650 cycles while traffic runs.

``random_traffic_reset`` resets the engine for 1 to 10 cycles once the third to seventh window
has been queued. From a random cycle between the start of that window and RELEASE_DELAY after
its end, half of the time TREADY is held low until a record waits, so the reset meets a pending
record. The test then reads every counter, IRQ_STATUS and the MASK_STATUS and STUCK_STATUS words
of the hot and stuck channels, at most 40 reads, and resets the engine after them. Half of the
time ``rst_n`` falls in the access phase of an APB read, and half of the time a hit waits in
cycle 0 after the reset. The test then brings the engine up again with fresh settings and noise
and runs the remaining windows. Before that, while init runs, it makes the same reads again, so
the run after the reset keeps the cycles it had without them. The model compares the traffic before the
reset as a segment of its own (records transferred, triggers issued, finished steps and register
reads, the counter reads included) and the traffic after it in full.

Each pass prints its draws on ``RANDOM`` lines. The cycle watchdog is 300000 cycles after the
last reset, and at full size the sessions end 24000 to 34000 cycles after it.

On the shared build machine the nine runs of random_traffic and random_traffic_reset with seeds
201 to 328 took 71 s of simulation at full size (both passes, out of 334 s for all 72 tests), so
they add about 36 s to the top-level run with ``-j 2``. At small size they took 5 s.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Test
     - Seeds
     - Sizes
   * - random_traffic
     - 201, 202, 203, 309, 316, 2120, 3002
     - full and small
   * - random_traffic_reset
     - 211, 212, 324, 328, 2135
     - full and small

At full size seeds 309 and 324 drop records, and 316 and 328 hold ``hit_ready`` low for more
than 50 cycles in a row on a port. They were picked for that from a full-size run of seeds 301
to 330, in which every seed matched the model and showed no testbench error other than the
reset-cycle TVALID fault above. Seeds 3002 at full size and 2120 and 2135 at the small size read
REJ_TIMESTAMP or REJ_PARITY a few cycles after a rejection between windows, where the model
expected the count too early until the specification gave the ingest rejections their cycle. An
entry of ``TESTS`` has no size of its own, so they run at both sizes.

Random configuration
~~~~~~~~~~~~~~~~~~~~

``random_config`` (``dv/tb/cb_tb_config_random.svh``) draws a new parameter set for most windows
and checks that COMMIT refuses the sets it must. It is compared with the model through the same
two passes as the other random tests. After init it loads the channel table and the weights,
writes every neuron row with a random threshold and decay, and commits a first set, which must
be accepted. It then runs 24 to 32 windows at full size and 32 to 40 at small size. The first
two form a dense part at ``RELEASE_DELAY = 22 * P`` with TREADY held high, where a pool or the
descriptor queue may fill and the model checks in part, and the test then waits for a STEPS read
that shows the engine drained. The windows draw:

- Sets: LENGTH 1 to 48 or 256, STEP_PERIOD 72 to 1023 (mostly up to 110), HIT_LATENCY 0 to 1023,
  layer configurations and thresholds with their end values, readout rule and mode, CLASS_THR,
  TRIG_CLASS_MASK, TRIG_LOGIT_THR, TRIG_LATENCY 0 to 1023 and the shed caps, whose cost is split
  at random over the three fields. RELEASE_DELAY lies between its ``HL_eff`` minimum and 14 or 22
  step periods (at most 4095), and the test checks that it is never drawn below the minimum.
- COMMIT: before about four windows in five a set is drawn. It is drawn to be accepted against
  every entry that may still be allocated, to be refused by its own cost, to be refused by a clash
  with the newest entry, or against the newest entry alone. The test requires PSLVERR where its own
  cost or a clash with an entry that is surely allocated makes the refusal certain, and no PSLVERR
  where no entry that may be allocated clashes. It leaves the other outcomes to the model, which
  decides every COMMIT from its setup cycle. While four entries may be allocated it waits or skips
  the set. After about one accepted COMMIT in eight it writes a shadow out of range, which must end
  in PSLVERR and keep the commit pending, and after about as many a COMMIT of 0. A window without a
  new set runs on the newest entry.
- Globals: MASK_CFG (with MASK_ON 0 or STUCK_STEPS 0 at times), RELEASE_STEPS, STEP_BUDGET and
  IRQ_ENABLE are drawn at bring-up and again before about one window in six.
- Windows: a window longer than 15000 cycles, and about a quarter of the others, is closed by
  ``eos`` at the start, end or inside a step. The traffic is a narrow, double or no shower with
  noise, and in heavy windows also a wide or late one with pile-up bursts and up to four dense
  steps. Each port adds a malformed hit to a step with a probability of up to 12% and keeps one
  arrival pattern per window (within the step, over the allowance, a burst at the step start or
  late before the timer seal). About one window in five has a straggler after the seal of step
  0, and an ``eos`` between windows must be ignored.
- Starts: about one window in six gets a start inside the open window, and about one in four
  with a gap and a HIT_LATENCY above 0 gets a start in the gap that carries the tag of the window
  just closed, which is still live. Both must be refused.
- Background: TREADY duty and short holds change every 100 to 400 cycles. Every 100 to 500
  cycles, and now and then in a run of two to six back-to-back accesses, the test reads STATUS,
  IRQ_STATUS, STEPS, another counter, a MASK_STATUS or a STUCK_STATUS word (mostly that of a hot
  or stuck channel), clears IRQ_STATUS or STUCK_STATUS bits, rewrites MASK_CFG, RELEASE_STEPS or
  STEP_BUDGET, or sets or clears SCRUB_EN. Each rise of ``irq`` is followed by an IRQ_STATUS
  read and half of the time by a W1C of the bits read. Every IRQ_STATUS read must agree with
  ``irq`` in its first access cycle, ``irq`` may fall only after a W1C or an IRQ_ENABLE write, and
  a rise must show an enabled bit at the next read.
- Table rounds: after the dense part, before about one window in eight, the test sets PAUSE
  (keeping SCRUB_EN), polls STATUS until PAUSED, and writes one to six rows while the reads and
  writes above go on. Channel rows get a new pedestal, threshold, mapped and enable bit and may
  move to another input of their own port. Neuron rows get a new threshold and decay, and weight
  rows new weights of -64 to 64. About one write in ten has an index out of range and must end
  in PSLVERR. Half of the accepted rows are read back and must return the written fields with
  the other bits 0. In about one round in four the channels of one port are mapped onto one
  input until the fan-in check must refuse the fifth, and in about half of the rounds a start
  with a free tag is sent, which PAUSE must refuse. Clearing PAUSE ends the round.

The model does not predict a full pool or descriptor queue, so the stimulus keeps both below
their depths. A window starts only when no more than 14 steps (heavy traffic at full size) or 22
steps are past ``T_end`` and before their nominal release, and the distinct channels of each lane
over 38 steps are held to 960 events by dropping the excess hits of a step. A channel never leaves
the inputs of its own port, so the lane budget holds after table rounds. The record FIFO is not
meant to fill.

The model cannot check a run in which a port can have more hits of a step waiting in its ingest
FIFO at ``Tseal(g)`` than the 10 of the RELEASE_DELAY minimum and the margin above it cover. The
testbench therefore plans every hit against the same bound. It follows each port's conditioner at its slowest (a take three cycles
after acceptance, three cycles per seal, and each seal after the flush of the step before it) and
drops a hit that would be accepted less than 12 cycles before the window's own timer seal, or that
would make more than four hits of its step wait at the chained ``Tseal(g)``. A dense step that
the first hits of a new window seal behind a window with a longer HIT_LATENCY can otherwise
leave 14 hits of the next step waiting. The straggler after step 0 is sent from ``Tseal`` of
that step, and the port's later hits are planned behind it.

The test has no reset and no flipped bits, and it never runs below the RELEASE_DELAY minimum, so
the model checks every window after the dense part in full. Each pass prints the counts of its
draws on ``CONFIG`` lines. The watchdog is 1,000,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Test
     - Seeds
     - Sizes
   * - random_config
     - 401, 402, 403, 510, 517
     - full and small

Seeds 601 to 660 were also run at both sizes and all passed, with 456 table rounds, 115 channel
writes refused by the fan-in check and 233 starts refused while paused among them. With the
conditioner bound switched off, seed 628 at full size left 10 hits beyond the margin at one seal,
which is the most the model still checks, so the bound is kept.

Cover points
------------

``dv/tb/cb_tb_cover.sv`` holds the 87 cover points of the test plan. It is bound into ``cb_snn``
in the coverage builds of the top-level tests and samples the engine pins, the step hook of the
sequencer and the readout hook. Everything else that a point needs is derived from the pins:

- A software view of the registers, from the APB writes and reads.
- A window tracker, which applies the start refusal rules. It judges a full parameter queue from
  the last STATUS read and takes a record that first shows in a start cycle as freeing the
  oldest entry, so it can lose step with the engine after such a start until the next one is
  accepted. It takes the queue as empty only until the first start after reset that takes a
  commit, because the newest entry is never freed, so c_refused_no_set is reached before that,
  as in start_refused_without_set.
- A seal model, which applies ingest checks 1 to 3 to every accepted hit, seals the steps of
  every port by hit and by the window timer, and keeps the stuck run of every channel. A
  STUCK_STATUS clear is taken to apply at the port's first seal update in a later cycle, which
  holds while the conditioner trails its seals by fewer than four updates.
- The occupancy count of every channel whose row was last written from staging data seen on the
  pins. A table read replaces the staging data, so a row written after a read and before the
  next TBL_DATA0 write is not counted.

In the table, a hot channel has an occupancy count of 8 or more and a stuck channel a run of 8
or more. ``T0`` is a start cycle, decided for a ``window_start`` pin in ``T0 - 1``, and ``p`` is
the cycle of a record push.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Cover points
     - Condition
   * - c_rej_parity, c_rej_range, c_rej_timestamp, c_rej_duplicate, c_rej_threshold, c_masked
     - a read of REJ_PARITY, REJ_RANGE, REJ_TIMESTAMP, REJ_DUPLICATE, REJ_THRESHOLD or MASKED
       (one point each) that returns a count above 0
   * - c_hit_new_tag_at_t0, c_hit_new_tag_after_t0
     - a hit carrying the tag of a start accepted in ``T0``, and in ``T0 + 1``
   * - c_hit_before_step, c_hit_first_step_cycle
     - a hit of step ``s >= 1`` of the open window accepted in ``T0 + s*P - 1``, and in
       ``T0 + s*P``
   * - c_hit_before_seal, c_hit_at_seal
     - a hit of the open window accepted in ``Tseal - 1`` of its step, and in ``Tseal``
   * - c_first_hit_cycle_129
     - a hit accepted in cycle 129 after reset, the first that init allows
   * - c_seal_by_hit, c_seal_several_by_hit
     - a hit that seals the one step before it on its port, and one that seals two or more
   * - c_seal_by_timer
     - the timer seal of the step of a port's last hit in the open window
   * - c_seal_update_with_hit
     - a hit accepted on a port in the 8 cycles after such a timer seal
   * - c_auto_mask_set, c_auto_mask_released
     - a MASK_STATUS read with a bit set, and a bit that reads clear after it read set in the
       read of that word before
   * - c_stuck_mask_set
     - a read of STUCK_EVENTS above 0
   * - c_stuck_mask_cleared
     - a bit that reads clear in a STUCK_STATUS word after it read set in the read before
   * - c_mask_on_zero_hits, c_stuck_steps_zero_hits
     - a hit accepted while MASK_ON is 0, and while STUCK_STEPS is 0
   * - c_mask_on_zero_hot
     - a seal update under MASK_ON = 0 of a step in which a channel of the port is hot
   * - c_stuck_steps_zero_run
     - a seal update under STUCK_STEPS = 0 of a step in which a channel of the port is stuck
   * - c_settings_fifth_change
     - a MASK_CFG or RELEASE_STEPS write that a port holds for a fifth update. It comes within
       16 cycles of a hit that sealed 8 or more steps, after four seals by hit that each took a
       change
   * - c_shed_entered, c_shed_left
     - a step in shed mode after one that was not, and the reverse
   * - c_shed_across_window
     - a shed step, the first to end after a degraded record was transferred while the step that
       ended last was shed
   * - c_cap_inputs, c_cap_spikes1, c_cap_spikes2
     - a shed step that keeps exactly SHED_INPUTS inputs, SHED_SPIKES1 layer 1 spikes, or
       SHED_SPIKES2 layer 2 spikes
   * - c_argmax_decided, c_first_decided, c_first_undecided, c_thr_argmax_decided,
       c_thr_argmax_undecided
     - a record transferred under argmax decided, first-to-threshold decided and undecided, and
       thresholded argmax decided and undecided
   * - c_first_early, c_logit_decided
     - a record with the early bit, and a decided record with a binary logit
   * - c_readout_tie
     - a readout in which two or more classes share the highest value
   * - c_trigger_on_time, c_trigger_late
     - a record whose trigger was on time, and one whose trigger was late
   * - c_trigger_back_to_back
     - ``trigger`` high in two consecutive cycles
   * - c_record_dropped
     - a read of RECORDS_DROPPED above 0
   * - c_record_drop_at_pop
     - a push dropped at a full record FIFO while the head is transferred in ``p``. With
       REC_DROP the only enabled bit and no IRQ_ENABLE write in the cycle before, ``irq`` rises
       in ``p + 2``, the set cycle of the drop, and TVALID and TREADY were high in ``p``
   * - c_meet_trigger_stream_held
     - a trigger pulse while a record waits with TREADY low
   * - c_meet_write_start, c_meet_write_pin
     - an APB write completing in ``T0`` of a start, accepted or refused, and in ``T0 - 1``
   * - c_meet_unpause_start, c_meet_unpause_pin
     - a CTRL write clearing PAUSE in ``T0``, and in ``T0 - 1``
   * - c_meet_pause_start
     - a CTRL write setting PAUSE in ``T0`` of an accepted start
   * - c_meet_commit_start, c_meet_commit_pin
     - a COMMIT write in ``T0``, and in ``T0 - 1``
   * - c_meet_shadow_start, c_meet_shadow_pin
     - a shadow write (0x010 to 0x050) in ``T0``, and in ``T0 - 1``
   * - c_meet_start_after_accepted, c_meet_start_after_refused
     - a start refused in the cycle after an accepted one, and one accepted in the cycle after a
       refused one
   * - c_meet_eos_step_end
     - ``eos`` acting in the first cycle of a step after step 0 of the open window
   * - c_meet_eos_start, c_meet_eos_start_cycle
     - ``eos`` acting in ``T0`` of an accepted start, and sampled in ``T0`` so that it acts in
       ``T0 + 1``
   * - c_meet_eos_start_at_end
     - ``eos`` acting in ``T0`` of a start accepted in ``T_end(L)`` of the window before
   * - c_meet_load_scrub
     - a table write command completing while SCRUB_EN is 1
   * - c_meet_stuck_clear_seal
     - a STUCK_STATUS write in the cycle of a timer seal as for c_seal_by_timer
   * - c_meet_stuck_clear_new_stuck
     - a STUCK_STATUS clear applied by the seal update in which its channel's run reaches
       STUCK_STEPS
   * - c_meet_settings_seal
     - a MASK_CFG or RELEASE_STEPS write completing in a cycle in which a port seals a step, by
       hit or by the timer
   * - c_refused_open, c_refused_pause, c_refused_init, c_refused_live_tag,
       c_refused_queue_full, c_refused_no_set
     - a start refused, one point for each reason: a window is open, PAUSE is set, init runs,
       the tag is live, a commit is pending with four entries, no commit is pending and the queue
       is empty
   * - c_refused_init_last, c_start_after_init
     - a start in cycle 127, the last of init, and one accepted in cycle 128
   * - c_start_queue_full_shared
     - a start accepted with no commit pending and four entries
   * - c_start_queue_freed
     - a start accepted with a commit pending and four entries, in the cycle after a record push
       that the tracker takes as freeing the oldest entry
   * - c_start_refused_at_push
     - a start refused only for a commit pending with four entries, decided in the cycle of
       such a push (TVALID rises in the cycle after it)
   * - c_scrub_sec_and_ded
     - an IRQ_STATUS read that shows SEC and DED together
   * - c_scrub_corrected_two, c_scrub_ded_two
     - SCRUB_CORRECTED, and SCRUB_DED, up by two or more between two reads
   * - c_parity_two
     - PARITY_ERRORS up by exactly two between two reads
   * - c_budget_written_in_step
     - a STEP_BUDGET write while a window is open
   * - c_status_at_start, c_status_after_start
     - a STATUS read whose first access cycle is ``T0`` of an accepted start, and ``T0 + 1``
   * - c_status_last_open, c_status_at_end
     - a STATUS read whose first access cycle is ``T_end(L) - 1`` of a window, and ``T_end(L)``
   * - c_commit_at_push, c_commit_after_push
     - a COMMIT write, accepted or refused, whose setup cycle is the push cycle of a record into
       an empty record FIFO, and the cycle after it

Every row of the specification's table of requests that meet has a point, with two exceptions.
A weight bit that changes during a table write of its row has none and no test makes it, because
the specification leaves the outcome open. For a load write that meets a scrub write-back,
c_meet_load_scrub covers only a table write while the scrubber runs, because the row in the
scrubber's hands is not on the pins. scrub_write_back_held makes that meeting and checks it.

Some conditions are checked by tests instead of cover points. The fill level of the record FIFO
is not on the pins, so a full FIFO is covered only through its drops. stuck_clear_queue_limit
counts the stuck clears at the four-update limit from the model's LIMIT lines. Within the
specification's limits at most 14 triggers can be pending, which the 14-entry queue holds, so no
trigger is dropped at the top level. The output unit's testbench reaches 14 pending triggers and
checks the drop path outside the limits.

The seven points added last were run in their tests with coverage at each size that ``make
test`` runs them at, but not yet in a whole ``make test``:

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Cover point
     - Test, seed
     - Sizes
   * - c_record_drop_at_pop
     - record_push_meets_pop, 271
     - full and small
   * - c_meet_trigger_stream_held
     - record_push_meets_pop, 271
     - full and small
   * - c_start_refused_at_push
     - start_meets_queue_free, 233
     - full and small
   * - c_meet_stuck_clear_new_stuck
     - stuck_clear_meets_new_stuck, 243
     - full and small
   * - c_meet_settings_seal
     - mask_write_meets_seal, 244
     - full and small
   * - c_mask_on_zero_hot
     - mask_on_zero_hot, 134, and shed_cut_equal_values, 195
     - full
   * - c_stuck_steps_zero_run
     - shed_cut_equal_values, 195
     - full

Quantization check
------------------

``cb_showers.py`` generates the team's synthetic showers on a segmented scintillator of 256
channels in four groups of 64 strips (one group per depth layer). It has four classes with
distinct shapes in space and time: noise only, electromagnetic (narrow, early layers, two steps),
hadronic (wide, late layers, several steps, heavy pile-up) and muon (a thin track through all
layers in one step). Every window adds pedestal noise, hot channels and pile-up.

``cb_train.py`` trains the 256-128-64-16 network on these showers with surrogate gradients and
fake-quantized Q4.4 weights, with a fixed seed, in well under two minutes on one core. It writes
``dv/tests/cases/shower_model.txt``, which loads the channel table, the weights and the window
settings over APB.

``cb_quant_check.py`` runs held-out showers through the fixed-point model as a hit stream and
through ``cb_float.py``, the same network in float64 on the same binned inputs. It prints the
agreement of the decisions and the list of misses. The target is at least 97% of windows, the
level reported at 8-bit precision in "Spiking Neural Network inference on FPGAs with hls4ml",
section "Software-to-HLS fidelity".

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Run
     - Result
   * - model tests
     - 202 passed
   * - quantization check, 300 held-out windows
     - 99.33% agreement (2 misses, both from readout saturation at 32 in Q6.10)

Unit testbenches
----------------

Every unit has a self-checking testbench of its own in ``dv/unit/``, run at full size and at the
small configuration by ``dv/run_unit.py`` (part of ``make test``). Each compares the unit against
a model written in its testbench. The binner and the cores, the hardest units, have the largest
ones.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Checks
   * - hit_port
     - every rejection reason at its boundary cycles, pile-up, stragglers, multi-step seals,
       masking, release, stuck detection and clear, random traffic with backpressure, reset,
       changes of the masking settings around seals and at the limit of four held updates (see
       below)
   * - binner
     - refusals, timer outputs every cycle, cross-group and one-lane maps, dense and equal-value
       sorts, release cycles, backlog, release misses, pool stall, reset in mid-traffic, a sample
       queue running ahead of quiet ports and at its highest level outside a hold behind dense
       ports that seal at their latest, back-to-back windows with stragglers at and below the
       ``HL_eff`` release minimum, a full queue behind held lanes and its two-cycle restart, a
       one-cycle reset with a queue read in flight, every lane's pool count and stall in every
       cycle, and pools filled by one lane (see below)
   * - seq
     - merge order, event bus timing, step length for nominal and dense steps, shed caps, idle gaps,
       first events after a pop, back-to-back steps with one-event and empty lanes, pool reads
       across the last entry, caps that cut the merge while entries land, releases on the step
       end, reset with pool reads in flight
   * - core
     - products and rounding, saturation, both resets, IF mode, recurrence, last-step zeroing,
       every single flip of the 144 stored bits of a row and every pair of flips in one half
       row, rows with errors in both halves (see below), double-bit zeroing, scrubbing and
       cancelled write-back,
       compares on the sequencer's timeline, membrane flips overwritten, read by the next window
       and read by the compares of one step (the stored words against the model and the cycle of
       every parity error), the walk over the rows above W1, rows reloaded in ``t + 1`` to
       ``t + 4`` of their scrub read, a scrub write-back granted while a table access of another
       row waits, and every scrub read, write-back, counter step and IRQ_STATUS set of a walk
       after reset against the walk timing (see Scrubber checks)
   * - out
     - every rule in both modes, ties, early decisions, flags, poison from DED in either half
       row, exact trigger cycles at latencies 0, 1, 50 and 1023, a full trigger queue, random
       TREADY, a full record FIFO
   * - regs
     - reset values and access types, PSLVERR cases, counters (SEC_CORRECTED and DED by half
       row), W1C, commit and queue allocation

The hit port testbench takes the MASK_CFG and RELEASE_STEPS of each seal update from the
update's seal cycle and holds changed settings for at most four updates that the conditioner
has not applied, as the Noise conditioner section of the specification asks. A change that
would need a fifth entry replaces the settings of the newest entry and moves that entry to its
own update. The scenarios are:

- ``settings_<field>_<mode>``, twelve scenarios for the four fields (``mask_on``, ``mask_off``,
  ``release_steps``, ``stuck_steps``) in three modes. A probe channel is hit once in every step.
  In each of twelve cases one field takes a pulse value that changes the probe's mask, written
  one cycle before, in or after the seal cycle of a step ``g``, and the old value is written back
  before the seal of ``g + 1`` or ``g + 2``. ``g`` is sealed by the timer or by the probe hit of
  ``g + 1``. In ``keep_up`` the conditioner keeps up with its ingest. In ``stalled`` the sample
  stream is held from just before the seal of ``g - lag`` (``lag`` 1 to 6) until 40 cycles after
  that of ``g``, and the test checks that the stream is held in the flush of ``g - lag``. In
  ``late_hits`` HIT_LATENCY is 1000 and the probe hits of ``g - lag + 1`` to ``g + 1`` come in
  consecutive cycles, each sealing the step before. The channel state is compared with the
  model after each case, every sealing hit must be accepted in its planned cycle and no probe
  hit may come late. The stuck scenarios clear the probe after each pulse. Each scenario prints
  how many updates were pending after the seal of ``g``.
- ``settings_limit`` holds the sample stream after the update of step 2 and then seals steps 3 to
  8 with hits four cycles apart, each accepted in its planned cycle and followed by a new
  setting. The fifth and sixth settings meet four held updates, so the model must count exactly
  two merges, and the updates of steps 5 to 7 all use the third setting. Had the fourth setting
  stayed with step 6 or the fifth with step 7, channel 1 would be released, channel 2
  stuck-masked and channel 3 left unmasked.
- ``settings_random`` changes the settings and clears stuck channels at random under random
  stalls of the sample stream.

The testbench cannot see the cycle in which an update is applied between the departure of the
seal token before it and its own, so a change or clear whose entry depends on that update is
undetermined. ``settings_random`` skips such changes, and any scenario in which one occurs fails.

The binner testbench keeps a pool scoreboard per lane. A lane's pool holds whole steps, from the
high pass that reserves them until the sequencer frees them, so in every cycle the lane's count
must equal the events of the steps from the last freed step up to the last one taken from the
done queues, plus up to four later steps. A lane may stall only while its next step finds no
room, and it must stall once that has lasted ``4 * ChPerPort + 40`` cycles with the step sealed
that long. POOL_STALL must equal the OR of the lane stalls, the done queues must be taken
together and each done entry must carry its step's count. ``pool_stall`` requires every lane to
stall at full size and none at the small size, where the descriptor queue holds the lanes first.
``pool_uneven`` maps every channel into the last lane and then into lane 0. A window of 12 dense
steps more than a pool holds must run without a stall behind a fast sequencer. Behind a stopped
sequencer at full size the dense lane must fill its pool with whole steps to exactly 1024 events
and stall, and the empty lanes must never stall. At the small size no lane may stall.

The core testbench's ``test_secded_positions`` stores bit ``b`` of half ``h`` of a row as bit
``72 * h + b``. It flips each of the 144 bits alone and every pair inside one half (2 times
2556 pairs). Each pattern goes into a W1 row of its own, spread over the cores, and one step reads
every W1 row once. Each core must count one SEC per single flip and one DED per pair, with no
scrubber event, and the step results are compared with the model, which zeroes the half with a
double error. The rows are restored after each step. It runs at both sizes.

``test_secded_halves`` damages the last five W1 rows of every core with one flipped bit in each
half, two in each, one in half 0 and two in half 1, the reverse, or none. The kind of a row is
rotated by the core number, so one event finds different kinds in different cores. Two steps read
every row back to back. For a bus event in cycle ``t`` each core must flag exactly its damaged
half rows in ``t + 3``, drop the lanes of its double-error halves in ``t + 2`` (all lanes when
both halves have two flips), and SEC_CORRECTED and DED of the counter bank must step in ``t + 5``
by the flagged half rows of all cores. At the small size a core has only the lanes of half 0.

The sample queue depth of 975 entries at full size counts 15 whole steps of ``ChPerPort + 1``
entries, and no traffic within the specification fills the fifteenth outside a queue hold. While
the oldest queued step ``g`` waits for the partial tables of ``g - 2``, the entries of ``g + 14``
can arrive only from ``T_end(g - 2) + 16 * 72``. The tables of ``g - 2`` are free by
``T_end(g - 2) + 1023 + 2 * ChPerPort + 24``. At one entry per cycle at most 23 entries of
``g + 14`` are then queued, 933 in all. The binner test queue_late_ports_peak drives the queue
as close to that as the ports allow:

- Port 0 hits every channel and offers its samples of each step from ``T_end``.
- The other ports are sealed by the timer at HIT_LATENCY 1023 and ``P = 72``, hit every channel
  and present their last seal token ``ChPerPort + 6`` cycles after the timer seal, the largest
  delay the specification allows. The test checks that delay.
- RELEASE_DELAY is at its minimum of 1311.

Port 0's queue then peaks at 922 entries at full size and 117 of 117 at small size, with no refused
sample, no pool stall, no full descriptor queue, no release miss and every entry checked in the
pools and descriptors. In an earlier run, before the registered flush event, the tables were free
about 140 cycles after the timer seal, against 151 in the bound then (152 now). The test requires
more entries than one step less than the depth count holds (910 at full size, 108 at small size), so
the queue holds entries of every counted step at once, and at most the bound above (933 and 117).
The specification keeps the depth count of 975 as its own limit, because the 933 rests on the lane
stage lengths of the design notes. The quiet-port test queue_quiet_port_full_depth peaks at 859 and
117. These peaks come from a run of the binner testbench on the current RTL, with the registered
flush event.

Bound assertions
----------------

The checkers of ``rtl/sva/`` are bound into the RTL by ``rtl/cb_snn_sva.f``. They run in every
top-level test and in the unit testbenches that list them, and a failing assertion fails its test.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Checker
     - Bound to
     - Asserts
   * - cb_hit_port_chk
     - cb_hit_port
     - hit and sample streams, the ready bound, seal order and conservation
   * - cb_hit_ingest_chk
     - cb_hit_ingest
     - ingest FIFO, open step and the stream to the conditioner
   * - cb_hit_conditioner_chk
     - cb_noise_conditioner
     - seal sequence, bank swap and flush
   * - cb_seal_masked_chk
     - cb_noise_conditioner
     - the masked hits carried by every seal token
   * - cb_binner_chk
     - cb_bin_front
     - sample and descriptor handshakes, order, release and the queue hold
   * - cb_bin_queue_chk
     - cb_sample_queue
     - capacity, macro port conflicts, order, GSN rebuild and reset
   * - cb_bin_lane_chk
     - cb_pool_lane
     - pool ring ownership, the lengths of the flush and sort passes and conservation per step
   * - cb_bin_desc_chk
     - cb_desc_queue
     - FIFO bounds, GSN order and the release schedule
   * - cb_bin_conservation_chk
     - cb_bin_front
     - hit conservation from the sample streams to the descriptors
   * - cb_seq_chk
     - cb_step_sequencer
     - event bus, phase order, pool reads and step length
   * - cb_core_chk
     - cb_core_slice
     - weight pipeline, error pulses, macro sharing, table handshake, scrub write-back and
       events, recurrent carry, select copies, the parameter store at a compare, parity errors
       and membrane write-back rows
   * - cb_readout_chk
     - cb_readout
     - the parameter set index around the decision cycle
   * - cb_out_chk
     - cb_trigger_out
     - stream protocol, record FIFO, trigger queue and pin, decisions and records
   * - cb_regs_chk
     - cb_regs
     - APB protocol, parameter queue, table access, init window and interrupt status

The interrupt status, error, parameter set and lane stage assertions are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - ``a_irq_set``, one per bit
     - an event line of a source sets its IRQ_STATUS bit exactly two cycles later. OVERRUN takes
       the step's D against the STEP_BUDGET value of the decision cycle.
   * - ``a_irq_from_event``
     - a bit rises only two cycles after an event line of its own
   * - ``a_irq_held``, ``a_irq_cleared``
     - a bit stays set until an IRQ_STATUS write with a 1 for it completes at the APB pins, and
       in the cycle after that write it holds exactly the event lines of the cycle before the
       write
   * - ``a_irq_pin``
     - ``irq`` equals ``|(IRQ_STATUS & IRQ_ENABLE)`` in every cycle
   * - ``a_sec_from_read``, ``a_ded_from_read``, ``a_parity_from_compare``
     - a core's SEC and DED pulses come exactly three cycles after its datapath read, and its
       parity pulse one cycle after its compare
   * - ``a_parity_exact``
     - a core's parity pulse comes exactly one cycle after each compare that reads at least one
       word of odd parity, and at no other time
   * - ``a_writeback_row``
     - outside init every membrane write-back goes to the row of the layer compared seven cycles
       earlier
   * - ``a_scrub_ded_from_read``, ``a_scrub_sec_from_writeback``, ``a_scrub_writeback_counted``
     - a scrubber's DED pulse comes exactly three cycles after its scrub read and its SEC pulse
       one cycle after a write-back, and every write-back gives a SEC pulse
   * - ``a_scrub_ded_not_loaded``
     - no DED pulse for a row that a table write reached after its scrub read
   * - ``a_flush_length``, ``a_low_pass_length``, ``a_high_pass_length``
     - a lane's flush of ``n`` events takes at most ``n + 5`` cycles and each sort pass exactly
       ``n + 3``, counted with the start cycle
   * - ``a_ro_set_stable``
     - the readout's parameter set index in the decision cycle equals that of the cycle before,
       in which the readout takes the set's fields. The row registers take the index in the
       decision cycle, so the record carries the set that was decided with.
   * - ``a_table_not_at_compare``, ``a_param_slot_copies``
     - no neuron table command owns the parameter store in a compare cycle, and without a command
       every slot select copy of the store follows the compare layer. Together they give a
       compare of the core the store with the slot select of its layer.

Together these fix the set cycles of the interface specification for the datapath DED and SEC,
PARITY and OVERRUN, and those of the scrubber's DED and SEC from its scrub read and write-back.
The event lines of the other sources sit at their reference cycles by the
structure of their units (the push, the trigger pin, the arrival, the ``window_start`` cycle, the
cycle before ``R'(g)`` and ``u + 2``), which no assertion checks. The set cycles at the pins are
left to a top-level test.

Formal proofs
-------------

``make formal`` runs seven SymbiYosys proofs and two cover runs at two ports of eight channels and
two cores of four lanes, ``JOBS`` at a time (the number of cores unless given), longest first by
the time of the last run in the same build folder or, without one, by the time limit. It runs
every ``.sby`` file in the folders of ``dv/formal``. A prove-mode proof runs two solver processes,
so ``JOBS`` proofs can keep up to twice as many cores busy. Each harness drives its unit from free inputs that keep the interface rules
and states its properties as immediate assertions. The same properties are concurrent assertions
in the bound checkers of ``rtl/sva/`` for simulation (the conservation through the binner to the
popped descriptors in ``cb_bin_conservation_chk.sv``, the masked count of a seal token in
``cb_seal_masked_chk.sv``).
Every proof has a time limit in its ``.sby`` file, and a proof that runs out of time fails, as
does a cover run that leaves a cover point unreached.
The run times below are from one ``make formal`` with two proofs in parallel on the shared
machine under load, which took about 13 minutes and passed all seven proofs and the cover run,
with ``hit_conservation`` still bounded at depth 20. The unbounded ``hit_conservation`` and
``hit_cover`` were run later on their own, one at a time on the loaded machine, and their rows
give those runs. ``bin_conservation``, ``bin_release`` and ``scrub_exclusion`` changed with the
registered flush event and the cancelled DED. They were run again on the current RTL through
``run_formal.py``, one at a time on the loaded machine, and their rows give those runs. A full
``make formal`` has not been run since.

.. list-table::
   :header-rows: 1
   :widths: 20 36 14 14 16

   * - Proof
     - Property
     - Engine
     - Depth
     - Run time
   * - step_bound
     - a step lasts exactly 18 + n_in + n_s1 + n_s2 cycles, each count is the descriptor's count
       or its shed cap, no event while idle
     - smtbmc bitwuzla, k-induction
     - unbounded
     - 22 s
   * - hit_conservation
     - every accepted hit of a port ends exactly once, in the conditioner on its own channel,
       the sample stream keeps its protocol and every seal token carries exactly the masked
       hits of its step
     - smtbmc bitwuzla, k-induction
     - unbounded
     - 109 s
   * - hit_cover
     - the hit_conservation harness takes a pile-up sample of the watched channel and a seal
       token with masked hits, and comes to rest after a sample of the watched channel
     - smtbmc bitwuzla, cover
     - 20
     - 59 s
   * - bin_conservation
     - every hit count taken by the binner in a sample passes its sample queue and is written
       exactly once into the descriptor queue, as total or masked hits
     - smtbmc bitwuzla, k-induction
     - unbounded
     - 102 s
   * - bin_release
     - every hit count taken by the binner leaves exactly once in a popped descriptor, as total
       or masked hits
     - smtbmc bitwuzla
     - 22
     - 68 s
   * - queue_conservation
     - at the full queue depth of 32, every entry written into the descriptor queue leaves
       exactly once, in push order, with its total and masked hits, and the queue never pops
       while empty
     - smtbmc bitwuzla, k-induction
     - unbounded
     - 511 s
   * - queue_cover
     - the queue_conservation harness pops a picked entry that joined a release group, with
       hits, and fills the queue
     - smtbmc bitwuzla, cover
     - 40
     - 130 s
   * - window_reset
     - a last-step write-back is zero and the recurrent carry is zero into the next window
     - abc pdr
     - unbounded
     - 52 s
   * - scrub_exclusion
     - the scrubber never uses the RAM in a datapath or table cycle, a load write to the row in
       flight cancels its write-back and its DED, and a half row is flagged only three cycles
       after a datapath read and never as both SEC and DED
     - abc pdr
     - unbounded
     - 3 s

Step bound
~~~~~~~~~~

The step bound is proved by k-induction over four cycles. The harness carries invariants that
tie the sequencer's phase state, step counters, compare pipeline, lane prefetch and spike router
to the reference counts of the harness, so that the properties are inductive and hold for a step
of any length and for every step after the first. The longest step at this size takes 46 cycles
(16 input events, 8 layer 1 and 4 layer 2 spikes). A cover run of the same harness reaches a
46-cycle step end in cycle 46, so the assumptions allow it.

Hit conservation
~~~~~~~~~~~~~~~~

Conservation from a hit port to the popped step descriptor is proved in three parts. They meet
at the sample stream between the conditioner and the binner and at the entry written into the
descriptor queue:

- ``hit_conservation`` takes one port with a free window timer. Accepted hits equal rejected,
  masked and sampled hits at rest, as two balances that meet at the ingest FIFO. It also proves
  what the binner part assumes of each port: a sample holds until it is taken, samples carry the
  step that the port flushes, seals come once per step in order, a data sample has hits and an
  existing input, and a seal token carries the masked hits of its own step. Table writes come only while the port is idle and no hit is
  offered, as the paused condition guarantees.
- ``bin_conservation`` and ``bin_release`` share one harness. It takes the whole binner (both
  sample queues, the crossbar, both pooling lanes with their partial tables, flush and both radix
  passes, the done queues and the descriptor queue) with free sample streams that keep that
  protocol and a free descriptor sink. In ``bin_conservation`` the hit and masked counts of the
  descriptors written into the descriptor queue never exceed the counts taken, and they are equal
  once the sample queues and the lanes are empty. ``bin_release`` proves the same for the popped
  descriptors, equal once the descriptor queue is empty as well.
- ``queue_conservation`` takes the descriptor queue alone at its full depth of 32. Every entry
  written into it leaves exactly once, in the order written, with the total and masked hits it
  was written with, and no descriptor is popped from an empty queue. It measures the hits at the
  same pushed entry as ``bin_conservation``, and it assumes nothing of the lanes or the timer.

Together with the ingest and conditioner counters, the descriptors' total and masked hits plus the
rejected hits equal the accepted hits. ``bin_conservation`` and ``queue_conservation`` are both
unbounded, so the binner part holds from the samples to the popped descriptors for a run of any
length. ``bin_release`` checks the same path in one harness, bounded. ``hit_conservation`` is
unbounded too, within the step limit given below, so conservation holds from the hit port to the
popped descriptors for a run of any length.

Two abstractions keep the binner part within reach of the solver. The window timer is cut at its
step info, time and release outputs, which become free values. It carries no hit count, and free
values let step info and releases come in any cycle, which covers every order the real timer can
produce. Hit counts only pass through adders and storage in the binner and no control decision
reads them, so conservation follows from conservation of each single hit. The harness therefore
gives one freely chosen sample of the run (data or seal, any port, input and step) a count of one
and every other sample a count of zero.

``bin_conservation`` is a 1-induction over invariants that the harness states on the binner's own
state, so it holds for steps of any length and density and for every step after the first:

- The hits taken equal the hits queued plus the hits held. Every place a hit can wait is counted
  once: the sample queues, the read and write stages of the partial tables, the table entries,
  the seal counts, the flush and its registered event, the list and sorted slots, the high pass
  and the done queues. A
  table entry counts from its first write, and in the flush of its buffer only until it is read.
  Masked hits count in lane 0 only, because only lane 0's copy goes into the descriptor.
- A sample in the read or write stage has its entry touched and its buffer open, a second sample
  to an entry sees it touched, and the value that a sample adds to is the entry's value in the
  cycle it writes, through either forwarding path.
- The flush owns a sealed buffer, reads each entry once and finds its list slot free.
- The low pass owns a full list slot and an empty sorted slot, the high pass a full sorted slot and
  a free place in the done queue, and a done queue holds at most four entries, its valid flag is
  set exactly when it holds one, and its head register equals the slot at the read pointer.
- In each sample queue the row count matches the distance from the read to the write pointer
  and is at most 128, the full flag is set exactly at 128 rows, the head count matches its
  pointers, the head entries plus a read in flight are at most four, and the output copy of the
  head equals the head entry at the read pointer.
- The harness follows the counted hit through its sample queue, into a macro row, the row read
  in flight or a head entry. That row lies between the read and the write pointer and holds one
  hit, that head entry is valid and holds one hit, and every other row between the pointers,
  every other valid head entry and a read in flight that is not the counted hit hold none. Rows
  outside the pointers and head entries outside the valid ones are free.

At the formal size each queue is 128 rows of the behavioral two-port model behind the four head
entries, and the row invariant reads all 128 rows of both queues. A first version that summed
the hits of all rows between the pointers did not finish within ten minutes. With the counted
hit followed instead, the induction took 524 s with the memories in the solver's array theory
and 209 s once ``memory_map`` turns them into flip-flops, each in a single run next to one other
proof, so the script maps them.

The invariants say nothing about the order of the queue entries or the GSN that the head
rebuilds, and the proof needs neither.

Each of three planted faults in a copy of the pooling lane made the induction fail: pile-up that
drops the earlier hits of an entry, a write that ignores the forwarding path, and a flush that
takes the masked hits of one port only. These faults were run with the earlier harness, which
counted the crossbar's two-entry buffers, and have not been repeated with the sample queues. Two
planted faults in a copy of the sample queue each make the induction fail at ``h_queues`` within 20
s: a bypass into the head while a macro read is in flight, and a macro read that does not count the
read already in flight against the free head entries. ``bin_release`` passed at depth 21, before the
registered flush event, with either fault, because a sample reaches the macro only behind a full
head and a lost hit shows there only once the binner is empty again, so the bounded run does not
reach the queue's macro path.

``bin_release`` adds the descriptor queue and its release schedule and is bounded. Depth 22 takes
a step of up to two events per lane from its first sample to its popped descriptor, one cycle
more than before the flush event was registered. A cover run
with the earlier crossbar buffers popped a descriptor with data and masked hits in cycle 18. An
idle sample queue writes a sample into its head in the cycle that the crossbar buffer took it,
so the lanes see it in the same cycle, but the cover has not been repeated with the sample
queues.

``hit_conservation`` is a 1-induction with bitwuzla over invariants on the port's own state,
read by name. The balance is split where the conditioner takes a hit from the ingest FIFO. The
ingest part counts the accepted hits against the four ingest rejections and the hits that the
conditioner takes. The conditioner part counts the hits taken against the threshold rejections,
the masked hits and the hit counts of the data samples, for one channel that a free input picks
and then holds. Any channel can be picked, so the two parts add up to the balance of the whole
port, and a hit counted on the wrong channel fails the proof. An earlier form with one balance
summed over the accumulators of all eight channels ran for ten minutes without a result, with
bitwuzla on the full port and with bitwuzla and yices with the ingest checks and the mask state
cut to free values. It was not repeated with the final set of invariants. The split form
closed in 90 s and 109 s in two runs through ``run_formal.py``, under a fifth of its 600 s limit.

The invariants are:

- The ingest part equals the hits in the two check stages, the FIFO entries and the rejection
  pulses. These places hold at most 16 hits, and at most 15 while ``hit_ready`` is high.
- The conditioner part equals the watched channel's hits in the two pipeline stages and its
  pulse, its accumulator entries in both banks where they are marked touched, the picked entry
  and the data sample at the output. A touched or picked entry holds at least one hit and belongs
  to a mapped channel, and a mapped channel's input exists.
- A seal is in its read or apply cycle only with the pipeline empty, the masked count cleared,
  no entry of the new bank touched and the flush of that step started. The bank being flushed has
  no touched entry left once the flush has picked its seal token, and a picked channel is no
  longer marked touched.
- The output holds at most the seal token of one step while the next step is flushed, so the
  conditioner's open step is at most two steps past the next seal token expected. For each of
  these steps the harness count of masked hits equals the count that the conditioner keeps for
  it (in the seal token, as the flushed step's count or as the open count), and the slots of
  later steps are zero.
- The hits of the open step in each channel, with those in the pipeline, are at most the hits
  taken for that channel in the step. The masked count is at most the hits taken in the step.

The last invariant needs a limit of the specification. A channel's accumulator keeps 11 bits
and saturates at 2047 hits. A hit arrives from the start of its step until the step's timer
seal, at most STEP_PERIOD + HIT_LATENCY = 2046 cycles later, so a port takes at most 2046 hits
of one step. The free timer of the harness does not keep this limit, and a channel that took
2048 hits in one step would leave one of them out of its sample (found by reading the
conditioner, not by a run). The earlier bounded proof at depth 20 could not reach such a step.
The harness therefore assumes that the conditioner takes at most 2046 hits in one step. This is
an assumption on the port's internal handshake. That the window timer keeps it follows from the
specification and is not proved.

The ingest decisions themselves are not checked here, only that every accepted hit takes exactly
one of them. A run of the same induction with the ingest check results, the ingest step numbers
and the mask state cut to free values passed in 97 s, so the properties do not depend on them.

``hit_cover`` runs the same harness in cover mode. A seal token with masked hits is taken in
cycle 12, a data sample of two hits of the watched channel in cycle 13, and the port comes to
rest after a sample of the watched channel in cycle 15.

Each of three planted faults in a copy of the port made the induction fail within 10 s. A seal
that starts with hits still in the pipeline fails ``h_sealing``, a flush that reads the bank
being filled fails ``a_sample_input``, and a ready that leaves out the hit in the capture stage
fails ``h_ingest_load``. Bounded runs of the same harness with only the ``a_`` properties fail
``a_seal_carries_masked`` in cycle 10 with the first fault and ``a_sample_input`` in cycle 12 with
the second. With the third they did not fail up to cycle 20, and the run reached its 400 s limit
in cycle 21. The FIFO overflows only once 16 hits wait behind a stalled conditioner, which a
bounded run this short is not expected to reach.

Descriptor queue
~~~~~~~~~~~~~~~~

``queue_conservation`` drives ``cb_desc_queue`` at its full depth of 32 with two lanes. Step
info, lane results, time and the sink are free in every cycle, so release times need not grow,
a step can be due in any cycle and the sink can pop whenever a descriptor is released. The only
assumption is a reset in the first cycle. The proof is a 1-induction with bitwuzla.

The property is stated on one entry. A free input picks one push, and the harness keeps that
entry's hit fields and the number of pushes before it. Once that many descriptors have been popped,
the next pop must carry exactly those fields, and the entry must have left once the queue is empty.
Because the picked entry can be any push, every entry leaves once and in push order with the hits
it was written with, so the hits popped equal the hits pushed whenever the queue is empty.
Following one stored word avoids a sum over the 64 macro rows. The invariants are:

- The push and pop counts equal the write and read pointers. At most 32 entries are queued, and
  the released entries are a prefix of them, so a pop never finds the queue empty.
- The picked entry lies between the read and the write pointer, and its macro row holds its hit
  fields. So does the head entry when it is at the head, and the word behind the head when it
  is next (the copy of the last write in the cycle after a write there, the macro read
  otherwise).
- The harness mirrors which entries start a release group. The first pending entry and the tail
  start one, and the tail group ends at the write pointer with the size that the queue keeps
  for it. A pending start keeps a nonzero size that reaches no further than the write pointer,
  the entry behind its group starts the next group, and no group before the tail reaches past
  it.

The group invariant is asserted at each of the 32 entries, and the induction takes about eight to
ten minutes on the loaded machine (465 s to 589 s in four runs), which is about half of its
20-minute limit. With the invariant asserted at one probed entry and assumed one cycle back at the
first pending entry, the same induction took 69 s. That form was not kept, because its assumption
is a device of the proof and not a property of the queue's environment. Runs at full depth that
followed the groups through a countdown of the entries left in each group were stopped unfinished
after nine minutes. The earlier harness, which summed the hits of all rows between the pointers,
did not finish within ten minutes at the full depth nor at a queue depth of 4.

The behavioural RAM model returns the old word on a read of the row that is written in the same
cycle, where the macro's output is undefined, so a queue that used such a read would fail the
proof. The harness has two lanes, as at the formal size. The lane count changes only the adder
that forms the pushed total, ahead of the point where the hits are measured.

``queue_cover`` runs the same harness in cover mode. A picked entry that joined a release group
pops with nonzero total and masked hits in cycle 6, and the queue holds 32 entries in cycle 35,
after the picked entry has left.

Each of three planted faults in a copy of the queue made the induction fail within 5 s. A head load
on a pop that ignores the copy of the last write, and a head load on a push that compares the write
pointer with the read pointer before the same cycle's pop, both fail ``h_watch_head``. Bounded runs
of the same harness with only the ``a_`` properties reach a popped descriptor with other hits in
cycle 5 and cycle 4. A join that does not grow the size kept for the tail group fails ``h_tail``
and the group invariant, and a bounded run reaches the failure of ``h_tail`` in cycle 4. The ``a_``
properties alone did not fail within 16 cycles with that fault, because a group released one entry
short loses no hit until the size left at the entry behind it is read.

Window reset
~~~~~~~~~~~~

The harness models the sequencer's event bus. Compares run layer 1, layer 2 and readout in every
step, events end at least four cycles ahead of their compare, and carry events come only in the
readout phase of a step that is not the last of its window. The parameter set on the bus changes
only between the readout compare of a step and the first event or compare of the next one, and
never in a cycle with an event or compare, because the sequencer holds it for the whole step and
the neuron core selects the compare fields a cycle ahead.

Coverage and planted faults
---------------------------

Every test runs once in CI. ``make test`` builds the top-level testbench and every unit
testbench with Verilator line and user coverage (``--coverage-line --coverage-user``), and
``make coverage`` merges and checks the data that this run left in the build folder, without
running any test:

- The top-level tests run through ``dv/run_top.py --both --coverage``. It builds the full and the
  small model side by side from ``dv/coverage/cb_snn_cov.f``, which adds every bound checker of
  ``rtl/cb_snn_sva.f``. The tests of a size join one pool of ``JOBS`` as soon as its model is
  built, the longest watchdogs first. The concurrent assertions therefore run in every top-level
  test, and a failing one fails its test. Pass 1 of a test writes its coverage to ``/dev/null``, so
  every test counts once.
- The unit testbenches run through ``dv/run_unit.py --coverage DIR``. It sets ``COV_DIR`` for each
  unit, whose Makefile or ``run.sh`` then builds a coverage variant in a folder of its own and
  writes one data file per size. The unit coverage builds are compiled without optimization,
  because the C++ compile of the instrumented models takes longer than their simulations.

Each runner deletes the data files of its tests before it starts. After its last test it writes
``record.json`` next to them, with a SHA-256 digest of the sources, its summary line and the
digest of every data file that it expected. The source digest covers ``rtl/``, ``dv/tb/``,
``dv/unit/``, ``dv/model/``, ``dv/tests/``, the coverage file list and both runners.
``make coverage`` recomputes it and stops before merging when a record is missing, was written
from other sources or by a run of selected tests, or names a data file that was not written or
has changed since. Stale data is therefore never reported, and ``make test`` must be run again
after any change to those sources. ``make coverage`` also fails when the recorded run had a
failing test outside the known issues.

``verilator_coverage`` merges the recorded data files. Lines and branches are counted over
``rtl/`` without ``rtl/sva/``, summed over instances, sizes and testbenches, and a branch is one
arm of an ``if``, ``case`` or conditional operator. Every exclusion in ``dv/coverage/exclusions``
carries its reason, and an exclusion that matches no point is reported. The run fails below 90%
of lines or of branches and when a test-plan cover point of ``dv/tb/cb_tb_cover.sv`` is missed.

The figures below come from ``make coverage`` in the run of ``.ci/run`` on 09fa5b2, with every
checker of ``rtl/cb_snn_sva.f`` bound in every top-level test, counted with the exclusions as
they stand. That run passed 150 top-level tests at full size, 84 at the small size and 15,134
unit checks, with no known issue, and hit all 80 cover points. The top-level tests added to
``dv/run_top.py`` after that run, mask_age_saturation among them, are not in these figures, and
neither are the seven cover points added since, which bring the total to 87.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - bin
     - 151 of 151 (100.0%)
     - 177 of 177 (100.0%)
   * - core
     - 211 of 211 (100.0%)
     - 166 of 166 (100.0%)
   * - hit
     - 113 of 113 (100.0%)
     - 154 of 155 (99.4%)
   * - mem
     - 5 of 5 (100.0%)
     - 10 of 10 (100.0%)
   * - out
     - 113 of 113 (100.0%)
     - 100 of 100 (100.0%)
   * - regs
     - 331 of 331 (100.0%)
     - 215 of 217 (99.1%)
   * - seq
     - 94 of 94 (100.0%)
     - 96 of 96 (100.0%)
   * - total
     - 1018 of 1018 (100.0%)
     - 918 of 921 (99.7%)

Verilator 5.052 counts no case arm that leaves a function by ``return``, whoever calls the
function. We checked this on a small module, where such arms read zero from an ``always_ff``
caller and from a continuous assignment alike, while arms that assign a variable are counted.
The three function decodes of the neuron core are excluded for that reason.

The three branches missed in that run are the saturated arm of the mask age in the noise
conditioner, the arm of ``cb_apb_sub.sv`` that holds the access phase, and the read of a counter
index past the last counter in ``cb_regs.sv``. No legal stimulus reaches the last two, and the
RTL keeps them as guards:

- The access state of ``cb_apb_sub.sv`` is held only while PSEL is high and the transfer does
  not complete. PREADY is high in every cycle of that state, so the transfer completes unless
  the master drops PENABLE in the access phase, which APB4 does not allow.
- The read multiplexer of ``cb_regs.sv`` checks a counter index against the 29 counters once
  more. The decode keeps the counter select only for a mapped address, whose index is below 29,
  and registers the index together with it, so the check always passes. An index past the last
  counter ends in PSLVERR at decode and reads 0.

The mask age saturates at 65535 seal updates, which keeps the release rule
``g - g_mask >= RELEASE_STEPS`` exact for every RELEASE_STEPS value. Its saturated arm needs a
channel that stays auto-masked for more than 65,536 updates. The small-size test
mask_age_saturation keeps one channel masked from step 0 to step 65647 under RELEASE_STEPS
65535, in 257 windows of 256 steps at STEP_PERIOD 72. It reads MASK_STATUS after the updates of
steps 65536, 65647 and 65648, and the channel must be released by the first update whose count
is at most MASK_OFF. A hit in step 65660 must then pass unmasked, and MASKED must count exactly
the 4,099 hits sent while the channel was masked. A wrapping age would hold the mask in both
checks. It has been run alone with coverage, where it passed and hit the arm with each of its two
passes taking about 2 minutes, but the whole of ``make test`` has not been run with it.

On a clean build folder, ``make test`` with ``JOBS=2`` took 1134 s on the shared 8-core machine
(load average 10 to 13 from two layouts and other builds). The model tests took 3 s, the unit
testbenches 492 s and the top-level tests 637 s. The small model was built after 132 s and the
full model after 335 s, and the tests of both sizes took 850 s of run time together, 320 s of it
in gsn_wrap. ``make coverage`` then took 5 s. With every model already built, ``make test``
took 770 s, 35 s of it in the unit testbenches and 731 s in the top-level tests, so the unit time
is nearly all C++ compile.

``make mutants`` applies the 69 planted faults of ``dv/mutants/mutants.tsv`` one at a time to a
copy of the RTL and runs the test named for each. ``dv/mutants/README.rst`` describes the draw and
the results. The last run of the whole table, in ``.ci/run`` on dc80e37, covered the 61 rows that
the table then held with four jobs beside two layouts and took 1,287 s, baselines included. Six
shared models held 51 rows, and m04, m08, m53, m54, m56 and the five rows m65 to m69, whose tests
are top-level tests, were built on their own. Every killed row failed on a checker assertion or on
a mismatch that its testbench reported, and none on a build error or a time-out. The whole table
has not been run with ``--separate`` since the rework of the neuron core, the sequencer merge, the
binner with its sample queues, and the readout and output.

No row was retired in that rework, because every line kept its text. Six lines moved and their
line hints were updated. Two control rows were drawn with ``--add`` to restore the half and half
balance, which the retirement of two crossbar rows had broken. One of them is in the output unit,
which had the fewest live rows, and one in the pooling lane.

The sample queue, descriptor queue, crossbar, decay unit, argmax and trigger queue held no row
after the rework. A draw held to these files (``--files`` with ``--min-per-file 1``) gave rows m40
to m46, one in each file (m45 and m46 both in the decay unit, because m45 first did not build and
came back once the stick operator cast its constant to the enum type). The scrubber held no row
when its DED cancel changed, and a draw held to ``cb_scrubber.sv`` gave the control row m47. With
it the drawn table held 20 control and 20 data rows.

Rows m48 to m60 were chosen by hand, not drawn. Ten files with statements had no row (the spike
router, the parameter queue, the SECDED decoder and encoder, the hit port, the core slice, the
time binner and the three RAM wrappers), and each got one row with a fault that a designer could
make there. Three rows cover the latest RTL changes of the time: the registered flush event, the
COMMIT compare against every allocated entry and the membrane parity check. They use two
operators of their own, ``drop_condition`` and ``wrong_select``, and are 9 control and 4 data
rows, so the table held 29 control and 24 data rows. All 13 were also run with ``--separate``
and gave the same verdicts. Row m61 was added with the conditioner's settings queue (a data row,
the settings taken one cycle early) and is killed by the hit port bench.

Row m34 was retired when the conditioner's stuck-clear queue moved into the tagged queue module.
Rows m62 and m63 were drawn in the register store and in that module, and rows m64 to m77 were
chosen by hand. ``dv/mutants/README.rst`` gives each of them with its result. Rows m70 to m77 are
newer than the run on dc80e37 and were run one at a time with ``--only``. Rows m70 and m71, two
faults in the write select of the synapse memory, are killed by the core testbench's case of a
scrub write-back granted while a table access of another row waits. The table below gives the
last verdict of each row.

=============== ====== ====== ========== ======== ====== =====================
Rows            Count  Killed Equivalent Survived Waived Control and data rows
=============== ====== ====== ========== ======== ====== =====================
m01 to m39      31     30     1          0        0      15 and 16
m40 to m46      7      7      0          0        0      3 and 4
m47             1      1      0          0        0      1 and 0
m48 to m60      13     13     0          0        0      9 and 4
m61             1      1      0          0        0      0 and 1
m62 to m64      3      3      0          0        0      0 and 3
m65 to m69      5      5      0          0        0      4 and 1
m70 to m77      8      8      0          0        0      7 and 1
total           69     68     1          0        0      39 and 30
=============== ====== ====== ========== ======== ====== =====================

The equivalent row is m08, whose changed saturation compare gives the same value at the boundary.
eqy proves the readout unchanged with it.

Gate-level simulation
---------------------

``make gls`` runs the synthesized netlist of the small configuration (``GLS_SIZE=small``, the
default, synthesized flat through ``syn/config_small.mk`` when it is missing) or of the full size
(``GLS_SIZE=full``, the netlist of ``make synth``). ``dv/gls/run_gls.py`` makes three checks, and
a missing file, a failed build, a time-out or a missing result line fails the run.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Check
     - Simulator
     - Passes when
   * - cell translation
     - Icarus
     - every translated standard cell matches the PDK's Verilog model on 4000 cycles of random
       inputs, wherever the model's output is known
   * - top-level tests (``GLS_TEST``)
     - Verilator
     - the two-pass run of ``make test-top`` with ``+ports_only`` passes. Records, triggers,
       register reads and the final counters are compared with the model. The STEP, MEM, SPK and
       RO lines need the bound monitor, which has no RTL hierarchy to bind to in a netlist.
   * - reset from X
     - Icarus
     - started from X, ``hit_ready``, ``trigger``, ``m_axis_tvalid``, ``m_axis_tlast``,
       ``pready``, ``pslverr`` and ``irq`` are known in the last reset cycle and in the 200 cycles
       after it, and the ID register reads back

The Icarus checks use the PDK's cell models. The Verilator build reads the netlist in two
steps:

1. ``dv/gls/flatten_netlist.py`` flattens the unit hierarchy of the netlist and gives every net
   except the top-level ports a short numbered name. Cells and macros stay instances.
2. ``dv/gls/cells_to_assigns.py`` rewrites each cell instance as a continuous assignment of its
   Liberty function and each flop as a clocked process. A reset pin driven by a tie cell is
   left out of the process. Cells with both a clear and a preset, tristate cells and cells
   without a Liberty function have no translation and stop the run.

The SRAM macros run on their functional models, and the model is compiled without
optimization, in four units so that the class header, which declares every net, is compiled
only a few times.

Verilator needs these steps at the full size. With the cells instantiated as modules, its
front end took 9 GB and had not finished after 7.5 minutes. Flattening into the cell functions
with Yosys failed at the 10 GB limit, and with the cells as black boxes Yosys took 8.7 GB only
to read the netlist. Without the flattening, the hierarchical netlist gave 413 MB of C++ with a
45 MB class header.

The default tests are ``reset_mid_traffic`` and ``random_traffic_reset``. At the small size the
twelve hits of ``reset_mid_traffic`` are all rejected, so the random run with resets is added to
carry hits through the binner and the cores to records.

Results on the small netlist of this revision (379,254 cells), from one ``make gls`` on the
shared machine under heavy load:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Step
     - Result
   * - synthesis
     - 21 minutes, 1.2 GB peak
   * - cell translation
     - pass
   * - Verilator build
     - 7.5 minutes, largest process 2.4 GB
   * - reset_mid_traffic seed 93
     - pass, 124 items compared, no mismatch
   * - random_traffic_reset seed 211
     - pass, 163 items compared, no mismatch
   * - reset from X
     - pass

A pass is limited to 900 s by ``dv/run_top.py``, so longer tests do not fit at the full size.
On the full-size netlist of this revision (``make gls GLS_SIZE=full GLS_TEST=reset_mid_traffic``
with the netlist of ``make synth``, 6.6 million lines) the Verilator build took 26 minutes with a
largest process of 6.7 GB, beside five layouts. ``reset_mid_traffic`` passed both passes (562 s
and 512 s for 455 us of simulated time) with 138 items compared and no mismatch. The cell
translation check and the reset from X in Icarus passed in the same run, which took about 50
minutes.
