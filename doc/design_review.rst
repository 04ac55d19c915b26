Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, and a second
review of the plan followed. Each case below held for the plan. The table keeps the failing case,
its severity, the fix now in the design and the test or run that covers it. Test names are those
of ``dv/run_top.py`` (top level) and ``dv/run_unit.py`` (unit testbenches), proof names those of
``make formal``, and names starting with ``a_`` are assertions of the bound checkers.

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
     - ``back_to_back_straggler_pairs`` (windows of 3, 3, 1, 1, 1, 1 and 2 steps, so in four
       of the six pairs window A has one step and its stragglers carry timestamp 0 like B's step
       0 hits, with stragglers of A accepted after ``T0(B)`` in the cycles of B's step 0 hits and
       REJ_TIMESTAMP, REJ_DUPLICATE and every step's input events checked),
       ``back_to_back_stragglers``, ``one_step_unchanged_params``, ``three_live_windows``
   * - Two parameter banks refuse a third short window's start while the sequencer lags after a
       dense step.
     - high
     - Four-entry parameter queue. Consecutive windows with unchanged parameters share one entry,
       which is freed at the last user's record.
     - ``review_param_queue_lag`` (every start checked against the allocated entries),
       ``one_step_unchanged_params``, ``one_step_rewritten_params``, ``param_queue_full_refusal``
   * - A window_start during a model load runs a window on mixed weights.
     - high
     - window_start is ignored and counted while CTRL.PAUSE is set.
     - ``ws_during_weight_load``, ``start_meets_apb_and_eos`` (PAUSE written in the cycle of a
       start), ``start_meets_writes`` (PAUSE cleared in every cycle from the one before the pin
       to two after it, and set in the pin cycle and in the start cycle, at both sizes)
   * - Shedding inputs alone does not bound step time when both hidden layers fire densely.
     - high
     - Shed mode caps input events, layer 1 spike events and layer 2 spike events, with caps that
       keep a shed step under one step period.
     - ``review_sustained_burst`` (40 dense steps on every channel, in which every hidden neuron
       fires unless the step is shed, with the lag, the step bound and ``hit_ready`` checked),
       ``shed_spikes_without_input`` (saturated membranes that keep firing with no input),
       ``burst_shed_boundary``
   * - Whether a step was shed depended on hit arrival inside HIT_LATENCY, so the model could not
       predict it.
     - high
     - Step s is released at T_end(s) + RELEASE_DELAY and starts at the later of its release and
       the previous step's end.
     - ``arrival_jitter_shed_twins``. ``arrival_jitter_early`` and ``arrival_jitter_late`` are
       compared with each other but run no shed step, so they cover only the unshed case.
   * - Sorting on value bits 7:4 shed a 63 and kept a 48 of the same class.
     - medium
     - Two-pass stable radix sort on the full 8-bit value, merge by value with ties to the lower
       input index.
     - ``shed_cut_equal_nibble`` (the tied pair feeds two neurons, and every shed step must fire
       the one of the lower input), ``shed_cut_equal_values``, binner unit testbench (every pool
       read against a stable sort on the full value, ``dense_identity_ties``), sequencer unit
       testbench (value ties, shed caps cutting the merge)
   * - An input could not pool channels from two front-end groups.
     - medium
     - Pooling lanes own input ranges behind a 4x4 crossbar. The RELEASE_DELAY minimum covers
       the worst lane load.
     - ``pool_cross_group``, ``pool_one_lane``, ``credit_dense_72`` (every channel into one
       lane with dense steps at the RELEASE_DELAY minimum, no release miss)
   * - Weight read and SECDED correction in one cycle miss 96 MHz.
     - medium
     - Macro output registered, correction shares the next stage with the multiply.
     - Not covered on the current RTL. ``make synth`` and ``make sta`` were last run on an
       earlier RTL and left +1.50 ns of setup slack at the slow corner. ``make pnr-core`` on
       7742fd9 missed setup at the slow corner by 0.027 ns on the path from the table index
       through the write select into the SECDED encoder and the check bit macro. No layout of
       the current RTL has a result yet.
   * - Occupancy history indexed by the window-relative step never masks hot channels in short
       windows.
     - medium
     - History indexed by the global step sequence number.
     - ``occupancy_short_windows`` (16-step windows with stuck detection off, masked within 64
       steps and released after the channels stop). ``stuck_eight_masked`` runs with stuck
       detection on and accepts a mask from either source, so it does not show the history at
       work.
   * - Membrane store as an SRAM macro per core costs area for 816 bits.
     - medium
     - No change. Flip-flop RAM with parity behind the wrapper.
     - ``membrane_parity_poison``
   * - Subtract reset wraps for a membrane at 32767 and a negative threshold.
     - medium
     - Thresholds are 1 to 32767 and the reset result saturates.
     - ``saturated_subtract``, ``reg_pslverr`` (threshold 0 refused), ``regmap_walk`` (negative
       thresholds and 32768 refused on the whole word)
   * - A mask change lands in the middle of a step.
     - medium
     - The conditioner finishes the seal update before it takes the next step's first hit.
       Ingest buffers hits in a small FIFO meanwhile and drops ready only when it fills.
     - ``mask_change_at_hit_seal`` (a release and a new mask at one seal update, met by a burst
       that does not fill the ingest FIFO), ``mask_change_fifo_full`` (the same update behind a
       burst that fills the FIFO and drops ``hit_ready``), hit port unit testbench
       (``release_during_burst``)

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
     - Partial tables per source port in each lane (two per port, one for each GSN parity), so
       a lane takes four samples per cycle.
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
     - ``three_live_windows``, ``start_meets_apb_and_eos`` (a live tag refused)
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
faults and gaps of the specification that its tests found, each with the fix and the test that
covers it.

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
     - binner unit testbench (``pileup_back_to_back``), ``pool_one_lane`` (four channels of a
       port on each input)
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
     - Each port now has a sample queue ahead of the crossbar (see "Sample queue proposal"
       below), so no port waits for another port's seal outside a stage 3 hold.
     - ``lane_hold_late_port``, ``lane_hold_short_period``, ``lane_hold_longest_latency``,
       ``port_skew_quiet``, ``port_skew_random``, binner unit testbench (``table_wait``,
       ``queue_quiet_port_full_depth``), hit port unit testbench (``ready_low_bound``)
   * - The compare's parameter-set select fanned out from one sequencer flip-flop into every
       lane and missed the clock by 6.4 ns after synthesis.
     - medium
     - The sequencer holds the set for the whole step and each core selects the next compare's
       fields a cycle ahead.
     - core unit testbench. ``make sta`` and ``make pnr-core`` have no result on the current
       RTL yet (see the row on weight read and SECDED).
   * - COMMIT compared the shed caps only with the STEP_PERIOD of the same set. A window at
       STEP_PERIOD 1023 with SHED_INPUTS 511, SHED_SPIKES1 255 and SHED_SPIKES2 127 (``18 + caps
       = 911``) was accepted, and so were the windows at STEP_PERIOD 72 that follow it. Each of
       its shed steps then takes up to 911 cycles while the later steps end every 72 cycles, so
       the backlog grows, and the ``T_hold`` derivation, which needs ``18 + caps`` below the
       period of every window involved, gives no bound. A shadow write after an accepted COMMIT
       also reached the queue unchecked at the next start.
     - medium
     - COMMIT ends in PSLVERR unless ``18 + caps`` of the shadows is below their own period and
       the period of every allocated parameter entry, and ``18 + caps`` of every allocated entry
       is below the shadows' period. The queue keeps each entry's period and cost, and the
       shadow cost is registered, so the compare starts from flip-flops. A shadow write
       withdraws a pending commit, and a start with nothing pending and an empty queue is
       refused.
     - ``commit_caps_mixed_periods``, registers unit testbench (``commit_mixed_periods``,
       ``commit_withdrawn_by_write``, ``commit_shed_cap``) and the checker's COMMIT assertions
   * - The pooling lane's flush path, from the partial sums through the saturation and the sort
       digit into the histograms, took about 9 ns after layout, and an earlier layout of the
       lane (65255dc) missed setup at the slow corner by 0.30 ns.
     - medium
     - The summed, saturated event is registered ahead of the histograms and the event list. The
       flush takes ``n + 5`` cycles, a step can be released ``3 * ChPerPort + 14`` cycles after its
       last seal token, and the tails of
       ``T_hold`` grow by one cycle. ``make synth`` and ``make sta`` were last run on RTL
       older than the register, and ``make pnr-lane`` has no result on the current RTL yet.
     - binner unit testbench, ``a_flush_length`` and the sort pass lengths in the lane checker,
       ``bin_conservation``, ``bin_release``
   * - A load write to the row in flight cancelled the scrubber's write-back but not its DED
       event, so a reloaded row could still be reported as a double error.
     - medium
     - The load cancels the row's event as well, and the specification says so.
     - core unit testbench (rows reloaded in ``t + 1`` to ``t + 4``), ``a_scrub_ded_not_loaded``,
       ``scrub_exclusion`` (``a_cancelled_no_ded``)
   * - The scrubber's events had no defined set cycle, so a test could only poll for them.
     - low
     - The specification gives the scrub read and write-back cycles with the synapse memory idle,
       the SEC and DED set cycles and the counters from the same cycles.
     - core unit testbench (the walk timing after reset), ``scrub_multi_core_events``,
       ``irq_set_cycles`` at both sizes, the scrub event assertions of the core checker
   * - The layer of a membrane row, the value that a compare uses after a parity error and how
       often the error is counted were not specified, so flips in a core with two layers could
       not be predicted.
     - low
     - The specification gives the rows of each core, uses the word as read, and counts one
       error for each core and compare with a word of odd parity.
     - ``membrane_flip_between_compares``, ``membrane_two_flips_one_step``, core unit testbench
       (membrane flip cases), ``a_parity_exact``, ``a_writeback_row``, model tests

Sample queue proposal
---------------------

The proposal to put a sample queue per port ahead of the pooling lanes (design notes, "Sample
queues ahead of the pooling lanes") was reviewed before any of it was built. Its depth budget
holds when recomputed. ``Δ = 2 * ChPerPort + 24``, as it now stands, gives 15 steps and 975
entries at full size and 13 steps and 117 entries at small size, and
``F(s) <= T_end(s) + 1023 + Δ`` survives stragglers, one-step and back-to-back windows and changes
of HIT_LATENCY and P. The 11-bit hit counts, the
four GSN bits also check out. The ``T_hold`` figures restated then (1864 and 3691) let the oldest
step in the held lane's pool start at its release. They were replaced by 3352 and 5758, which
count the steps ahead that hold no room in the lane, and then by 282 and 4996 at full size and
226 at small size, counted back from the step that the port's conditioner flushes. That form
still added up to 822 cycles for every queue head older than ``G - 15`` after a drop of
RELEASE_DELAY, with no bound on the number of such heads.

The bound now in the Overload section of the specification bounds the end of ``G - 37`` from
``W_eff`` for any queued steps and counts the tail stage by stage as ``4 * ChPerPort + 18``
cycles. It gives 274 at full size with one parameter set and RELEASE_DELAY from its minimum up
to ``22 * P``, at most 2675 after a drop (RELEASE_DELAY 4095 followed by steps of ``P = 72``)
and 52 at small size for any traffic. It needs no release on schedule, so it holds with release
misses and below the RELEASE_DELAY minimum as well, but it needs ``18 + caps`` of every window
below the shortest STEP_PERIOD in use. After a drop to a shorter STEP_PERIOD, a window whose
caps gave ``18 + caps`` at or above the shortest period could fall behind the shorter steps that
follow. COMMIT now refuses such a combination against every allocated parameter entry
(``commit_caps_mixed_periods``). Two points remain open:

- The three-cycle credit per step in ``HL_eff`` is derived from the stage lengths. With the
  registered flush event a dense flush takes 69 cycles in a 72-cycle step, so the credit has no
  margin per step at full size, only the 12 cycles that the minimum leaves above the first step
  of a timer seal. The tests at the ``HL_eff`` minimum run it only for their own traffic, and
  the margin has not been measured.
- The statement that the conditioners and lanes keep pace with the bounds on the step ends is
  argued from the stage lengths, not proved cycle by cycle.

The cases below failed for the proposal as first written. The fix column gives the change made.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A backlog in an early port's queue outlasts a lower HIT_LATENCY. Window A runs at full
       size with ``P = 72``, HIT_LATENCY 1023 and RELEASE_DELAY 1311. Port 0 hits all 64
       channels, which feed lane 0, early in every step, and ports 1 to 3 stay quiet. Lane 0
       flushes each step only after its timer seal, so port 0's queue holds about 14 dense steps
       when A ends in cycle ``T``. Window B of 256 steps starts in ``T`` with ``P = 72``,
       HIT_LATENCY 96 and RELEASE_DELAY 384. The timer seals A's last step and B's steps 0 to 11
       in ``T + 1023``, and from then lane 0 runs at its own rate of one dense step per 68
       cycles. B's step ``j`` is queued at about ``T + 1233 + 68 * (j + 1)`` but released at
       ``max(T + 72 * (j + 1) + 384, T + 1311)``, so steps 1 to about 211 are late, step 30 by
       about 720 cycles. The model takes the last port seal plus 288 cycles and predicts no
       miss, so RELEASE_MISS, step starts, triggers and records differ from it. Today the same
       traffic holds port 0 at ``hit_ready``, and the lanes never carry more than the steps in
       their tables. The design note states that a change of HIT_LATENCY or P between windows
       needs no drain.
     - high
     - The minimum RELEASE_DELAY is taken from ``HL_eff``, the largest HIT_LATENCY of the window
       and of every earlier window less three cycles per step in between, so window B needs
       1308. Holding the early port instead would bring back the table wait and still miss the
       next row. The specification states what the engine does below the minimum (every hit
       ends once, each late step counts RELEASE_MISS), and the statement that a change needs no
       drain is gone.
     - ``skew_latency_drop`` (RELEASE_DELAY 1308, no miss) and ``skew_latency_drop_below``
       (384, the misses counted), each with the case above at full and small size.
       ``skew_quiet_port_longest_latency`` runs 20 dense steps behind quiet ports at
       HIT_LATENCY 1023 and ``P = 72``. Binner unit testbench (``queue_quiet_port_full_depth``)
       runs the same skew on the queue.
   * - Two dense steps sealed by one timer event miss their release at the RELEASE_DELAY
       minimum, with or without the queue. Window A (``P = 72``, HIT_LATENCY 1023,
       RELEASE_DELAY 1311) is followed in ``T`` by window B (``P = 72``, HIT_LATENCY 951,
       RELEASE_DELAY 1239). The timer seals A's last step and B's step 0 in ``T + 1023``, and
       both are released in ``T + 1311``. Port 1 hits every channel of A's last step late, port
       2 every channel of B's step 0, and both feed lane 0. The lane queues A's step about 277
       cycles after the seal and B's step 0 about 69 cycles later, 58 cycles after its release.
       The specification allows 12 cycles for several steps sealed at once, which covers only
       the seal tokens, and even that allowance is short. The conditioner spends three cycles
       on each further empty step, 42 cycles for the 15 steps that HIT_LATENCY 1023 followed by
       HIT_LATENCY 0 seals at once at ``P = 72``. The proposal's ``Δ`` and its statement that
       the RELEASE_DELAY minimum is unchanged rest on this allowance.
     - medium
     - The rule of the row above covers this case. Window B needs RELEASE_DELAY 1308, so step 0
       is released in ``T + 1380``, after the lane queues it. The specification now allows three
       cycles and the port's samples for each earlier step of one timer seal instead of 12
       cycles, and the design notes derive ``Δ`` per step of such a group. The queue depth still
       holds, because step ``k`` of a group ends at least ``72 * k`` cycles after its first step.
     - ``batch_seal_dense_steps`` with the case above, and ``skew_latency_drop``.
   * - The end of a stage 3 hold is not defined for the queue. With the parameter change of the
       ``T_hold`` bound (RELEASE_DELAY 4095 at ``P = 187``, then steps of ``P = 72``), a hold
       lasts about 3400 cycles, the queue fills after about 1140 and ``hit_ready`` falls. When
       room frees, POOL_STALL stops counting as the held step's high pass starts, but the queue
       stays full through that pass, the low pass of the step two after it and the flush of
       the step four after it, about 200 cycles. The proposed binner assertion that every
       sample is taken outside a pool stall and a full descriptor queue fails there, and the
       specification says the same. With one parameter set at ``P = 186`` and RELEASE_DELAY
       4092, as in ``pool_stall_overload``, the lanes take step ``G - 15`` of a port before
       ``T_end(G + 1)``, so the queue never fills, ``hit_ready`` cannot fall and that test
       measures neither the ``T_hold`` path nor the two extra restart cycles.
     - medium
     - The queue hold lasts from a pool stall or a full descriptor queue until the queue is
       next empty while neither holds. The specification, the design notes and the binner
       checker use that hold instead of POOL_STALL, and the specification states that
       ``hit_ready`` falls behind a hold only once the queue is full, which a hold with one
       parameter set at ``P = 186`` cannot cause.
     - ``pool_stall_queue_full`` with RELEASE_DELAY 4095 at ``P = 187`` followed by
       dense steps of ``P = 72``, measuring the longest ``hit_ready`` low run against
       ``T_hold``. ``pool_stall_overload`` measures every run against ``T_hold`` and
       ``hold_one_set_backlog`` drops ``hit_ready`` with one parameter set at ``P = 72``.
       Binner unit testbench (``queue_full_pool_stall``) fills a queue behind a held lane and checks
       its restart and the hold assertion.
   * - ``T_hold`` let the first step that a held port's queue passes on free the rest of the
       conditioner's flush, which needs a sample on every channel of that step. A port whose
       queued head steps hold little more than their seal tokens frees a few entries per step,
       and each further step needs another high pass and possibly another step end, so the
       bound rested on the port's traffic.
     - medium
     - ``T_hold`` is counted back from the step ``G`` whose flush holds the conditioner. The
       queue is full only while ``G - 15`` is in it, so a run ends within ``4 * ChPerPort + 18``
       cycles after the end of ``G - 37`` whatever the queued steps hold. The end of ``G - 37``
       is bounded by induction over the steps from ``W_eff``, which needs no release on
       schedule and no count of older queue heads.
     - ``hold_drop_late_end`` ends ``G - 37`` as late as a drop allows and checks the run's end
       against the tail. ``hold_sparse_backlog``, ``hold_one_set_backlog``, ``hold_small_drop``
   * - A macro read issued in a one-cycle reset returns after it. The reset clears the
       pointers, the row count, the head's valid bits and its step count, but not the reads in
       flight. In the reset cycle the count and the valid bits still hold their old values, so
       a head with a free entry reads the oldest row. The macro returns that stale row in the
       first cycle after reset, and if the head takes it as a valid entry the lanes get a
       sample or seal token of the old traffic as GSN 0. A stale seal token seals the port's
       GSN 0 tables in every lane and steps the head's count, so every later step of that port
       is merged one GSN late until the next reset. The statement that no row is read before it
       has been written does not hold for this read. It is the first-reset-cycle pattern of the
       TVALID case above.
     - medium
     - The reset clears the read in flight and the head, and the macro read enable is gated
       with ``rst_n``. The queue checker asserts that no macro read returns into the head in the
       first cycle after reset and checks every entry against a mirror queue.
     - ``reset_queue_one_cycle``, a one-cycle reset while a port's queue holds macro
       rows. Binner unit testbench (``queue_reset_read_in_flight``). ``random_traffic_reset``
       draws resets of 1 to 10 cycles and meets the case only by chance.

Registered timing inputs
------------------------

Registering ``window_start``, ``window_tag`` and ``eos`` at the pins changes the cycle of every
start and ``eos``, so the change was reviewed against the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A hit of step 0 sent in ``T0`` with the new tag is rejected, although the hit word section
       let a hit arrive from the start of its step.
     - medium
     - The specification lets a hit of step 0 arrive from ``T0 + 1``.
     - ``review_start_edges``
   * - An ``eos`` and a start acting together in ``T_end(L)`` were given two outcomes by two rows
       of the meeting table, and record bit 62 named the pin cycle.
     - medium
     - The ``eos`` applies to the window that the start opens, which ends after step 0. Bit 62
       names the acting cycle.
     - ``review_start_edges``, ``start_pairs_and_eos``
   * - STATUS.WINDOW_OPEN read with its first access cycle in ``T0`` had two values.
     - low
     - WINDOW_OPEN is set for first access cycles ``T0 + 1`` to ``T_end(L) - 1``.
     - ``review_start_edges``
   * - The cycle from which a freed parameter entry stops counting was not definite.
     - low
     - An entry stops counting from ``max(p, T1) + 1``.
     - ``review_entry_free_edges``, ``start_meets_queue_free``
