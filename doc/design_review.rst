Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, and a second
review of the plan followed. Each case below held for the plan. The table keeps the failing case,
its severity, the fix now in the design and the test or run that covers it. Test names are those
of ``dv/run_top.py`` (top level) and ``dv/run_unit.py`` (unit testbenches).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Back-to-back windows: a straggler of window A's last step and window B's step 0 carry the
       same timestamp, so one of them is rejected.
     - high
     - Window tag in the hit word. Each port closes the old window's open step while the new one
       runs, and a newer-window hit seals it.
     - ``back_to_back_stragglers``, ``one_step_unchanged_params``
   * - Two parameter banks refuse a third short window's start while the sequencer lags after a
       dense step.
     - high
     - Four-entry parameter queue. Consecutive windows with unchanged parameters share one entry,
       which is freed at the last user's record.
     - ``one_step_unchanged_params``, ``one_step_rewritten_params``
   * - A window_start during a model load runs a window on mixed weights.
     - high
     - window_start is ignored and counted while CTRL.PAUSE is set.
     - ``ws_during_weight_load``
   * - Shedding inputs alone does not bound step time when both hidden layers fire densely.
     - high
     - Shed mode caps input events, layer 1 spike events and layer 2 spike events, with caps that
       keep a shed step under one step period.
     - ``burst_shed_boundary``
   * - Whether a step was shed depended on hit arrival inside HIT_LATENCY, so the model could not
       predict it.
     - high
     - Step s is released at T_end(s) + RELEASE_DELAY and starts at the later of its release and
       the previous step's end.
     - ``arrival_jitter_early`` and ``arrival_jitter_late`` (compared with each other)
   * - Sorting on value bits 7:4 shed a 63 and kept a 48 of the same class.
     - medium
     - Two-pass stable radix sort on the full 8-bit value, merge by value with ties to the lower
       input index.
     - ``shed_cut_equal_nibble``, binner unit testbench (pool order)
   * - An input could not pool channels from two front-end groups.
     - medium
     - Pooling lanes own input ranges behind a 4x4 crossbar.
     - ``pool_cross_group``, ``pool_one_lane``
   * - Weight read and SECDED correction in one cycle miss 96 MHz.
     - medium
     - Macro output registered, correction shares the next stage with the multiply.
     - ``make sta`` at the slow corner and ``make pnr-core`` (core slice 0 with its macros)
   * - Occupancy history indexed by the window-relative step never masks hot channels in short
       windows.
     - medium
     - History indexed by the global step sequence number.
     - ``occupancy_short_windows``, ``stuck_eight_masked``
   * - Membrane store as an SRAM macro per core costs area for 816 bits.
     - medium
     - No change. Flip-flop RAM with parity behind the wrapper.
     - ``membrane_parity_poison``
   * - Subtract reset wraps for a membrane at 32767 and a negative threshold.
     - medium
     - Thresholds are 1 to 32767 and the reset result saturates.
     - ``saturated_subtract``
   * - A mask change lands in the middle of a step.
     - medium
     - The conditioner finishes the seal update before it takes the next step's first hit.
       Ingest buffers hits in a small FIFO meanwhile and drops ready only when it fills.
     - ``mask_release_burst``, hit port unit testbench

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A pooling lane taking one sample per cycle falls behind when 192 channels pool into 48
       inputs of one lane.
     - high
     - One partial table per source port in each lane, so a lane takes four samples per cycle.
       The sort passes are pipelined across steps.
     - ``lane_intake_four_ports``
   * - After a reset of the engine alone a private tag toggle stays inverted against the front
       end and every hit is rejected.
     - high
     - The tag is an input (window_tag) sampled with window_start, so the engine keeps no private
       toggle.
     - ``tag_survives_reset``
   * - A one-bit tag cannot separate three live windows when HIT_LATENCY exceeds the step period.
     - high
     - Five-bit tag in hit bits 30:26. HIT_LATENCY is at most 1023 cycles and the step period at
       least 72, so at most 16 windows are live at once. A window_start whose tag is still live is
       refused.
     - ``three_live_windows``
   * - Model writes are accepted after a window has ended but before its step was sealed and
       processed.
     - high
     - PAUSED also needs the record of every opened window written or dropped. One condition
       serves every model and table write.
     - ``paused_waits_for_record``
   * - A window shares a parameter entry that was already freed, and a later window reuses it.
     - high
     - The newest entry always stays allocated. An entry is freed only when its last record is
       done and a newer entry exists.
     - ``param_entry_shared_then_freed``
   * - A window_start between two APB writes runs with a mixed parameter set.
     - high
     - COMMIT register. A window takes the shadows only when a commit is pending, otherwise it
       keeps the previous complete set, front-end values included.
     - ``param_set_split_by_start``

Closure changes
---------------

The timing and area rework after the second review changed memories, pipelines and a few cycle
relations inside the units. The cases below are a hazard that the rework brought in and the
faults that its tests found, each with the fix and the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A pile-up of samples to one input in consecutive cycles reads a stale partial sum from the
       registered-read table.
     - high
     - The two samples ahead are forwarded into the sum.
     - binner unit testbench (``pileup_back_to_back``), ``pileup``
   * - A STUCK_STATUS clear that completes in the timer-seal cycle is applied one step early.
     - medium
     - Clears are tagged with the open step one cycle after the write and applied at that seal.
     - ``stuck_clear_meets_seal``, hit port unit testbench (six cycle relations and random)
   * - TVALID follows the record count, which clears only at the first edge of the reset, so it
       is high in the first reset cycle.
     - medium
     - TVALID is gated with ``rst_n``.
     - pin monitor in every top-level test, ``random_traffic_reset``
   * - The cycle in which a register read sees a counter event was not specified, and ACCEPTED
       lagged a read by three cycles.
     - low
     - The specification states the three-cycle counter latency.
     - ``random_traffic``, model test ``test_register_reads``
   * - Fourteen triggers can be pending within the parameter limits, and a 32-entry queue hid
       whether the drop path could act.
     - low
     - The queue holds 14 entries, and a checker asserts that no trigger is ever dropped.
     - output unit testbench (``trigger_queue_worst_case``)
   * - A port whose hits seal steps early waits, with no pool stall, while a lane keeps its
       partial table of two steps back for another port's timer seal. The specification said
       that only a full pool drops ``hit_ready``.
     - medium
     - No RTL change. The specification gives the wait (``T_wait``) and ``hit_ready`` low
       outside a stall (``T_ready``), and the binner and hit port checkers assert both.
     - ``lane_hold_late_port``, ``lane_hold_short_period``, ``lane_hold_longest_latency``,
       binner unit testbench (``table_wait``), hit port unit testbench (``ready_low_bound``)
   * - The compare's parameter-set select fanned out from one sequencer flip-flop into every
       lane and missed the clock by 6.4 ns after synthesis.
     - medium
     - The sequencer holds the set for the whole step and each core selects the next compare's
       fields a cycle ahead.
     - core unit testbench, ``make test``, ``make sta``, ``make pnr-core``
