Interface specification
=======================

Cobourg-SNN takes hits from four 64-channel front-end groups, bins them into timesteps of a
window, runs a three-layer spiking network on every step and ends each window in one 64-bit
decision record. A decision that passes the trigger criterion raises the trigger pin at a fixed,
programmed latency. This document is what the design is verified against. Where it and the RTL
disagree, this document decides which one is fixed.

The block has one clock (``clk``) and one synchronous active-low reset (``rst_n``). Every
real-time value below is a value of ``now``, a free-running 32-bit cycle count that is 0 in the
first cycle after reset. A state change caused by an input or an APB write in cycle ``t`` is
visible from cycle ``t + 1``. A decision taken in cycle ``t`` uses the state of cycle ``t``.

Sizes are those of the full configuration. The small configuration used by the formal proofs has
two ports of eight channels and two cores of four lanes, so it has 16 inputs, 8 layer 1 neurons,
4 layer 2 neurons and 4 classes. ``ChPerPort`` is the number of channels per port (64 at full
size, 8 at small size).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Use
   * - ``clk``
     - in
     - 1
     - clock, 96 MHz on IHP SG13G2
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``hit_valid``
     - in
     - 4
     - one bit per hit port
   * - ``hit_ready``
     - out
     - 4
     - one bit per hit port
   * - ``hit_data``
     - in
     - 4 x 32
     - hit words
   * - ``window_start``
     - in
     - 1
     - one-cycle strobe that opens a window, acted on in the next cycle
   * - ``window_tag``
     - in
     - 5
     - tag of the window, sampled with ``window_start``
   * - ``eos``
     - in
     - 1
     - end of sequence, closes the open window after its current step, acted on in the next
       cycle
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4
   * - ``paddr``
     - in
     - 16
     - byte address
   * - ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 32, 4, 3
     - APB4, ``pprot`` is ignored
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4
   * - ``trigger``
     - out
     - 1
     - one-cycle pulse
   * - ``m_axis_tdata``
     - out
     - 64
     - decision record
   * - ``m_axis_tvalid``, ``m_axis_tlast``
     - out
     - 1 each
     - AXI4-Stream, ``tlast`` is high with every record
   * - ``m_axis_tready``
     - in
     - 1
     - AXI4-Stream
   * - ``irq``
     - out
     - 1
     - level, high while any enabled interrupt status bit is set

A hit is accepted in cycle ``t`` when ``hit_valid`` and ``hit_ready`` are both high in ``t``.
Once ``hit_valid`` is high it stays high with stable ``hit_data`` until the hit is accepted or
``rst_n`` is low.
Once ``m_axis_tvalid`` is high it stays high with stable data until ``m_axis_tready`` is seen.

Reset and init
--------------

While ``rst_n`` is low no port accepts a transfer: ``hit_ready``, ``m_axis_tvalid``, ``pready``
and ``pslverr`` are low. The block has a single clock domain, so a reset always resets the whole
block. It clears every control state, the counters, the window table, the queues and the channel
masks, and it sets the registers to the reset values of the register map. Records that have not
been transferred and triggers that have not been issued are lost. Weights, neuron table entries
and the pedestal, threshold and input fields of the channel table are not reset.

The ``trigger`` pin is driven by a register that ``rst_n`` does not gate. A trigger whose issue
cycle ``I`` is the first cycle with ``rst_n`` low therefore still pulses in that cycle, and a
trigger with a later issue cycle is lost.

A register write takes effect only in a cycle that completes it with ``rst_n`` high. An access
whose completing cycle meets ``rst_n`` low does not complete and changes no register, and the
host starts it again after reset. A TBL_CMD that is in its wait states when ``rst_n`` falls may or
may not have written its row, so software repeats the command after reset.

After reset the block runs an init sequence of exactly 128 cycles (``INIT_CYCLES``, cycles 0 to
127) that clears the membranes, the occupancy history and the bin bookkeeping. During init a
``window_start`` whose start cycle falls in init is refused and counted. ``hit_ready`` stays low through init and in cycle 128,
the first cycle after it, so the first hit can be accepted in cycle 129. The APB port answers
from cycle 0, but model and table commands end in PSLVERR until init is done because the engine
is not paused. Init writes zero to the membrane rows repeatedly through its 128 cycles, so a
membrane bit that changes during init may or may not be cleared by it.

Hit word
--------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 31
     - parity, even over all 32 bits (the XOR of the 32 bits must be 0)
   * - 30:26
     - window tag
   * - 25:18
     - channel, 0 to 255, and ``channel / ChPerPort`` must equal the port index
   * - 17:8
     - timestamp, the step index within the window
   * - 7:0
     - amplitude, unsigned

Each port must deliver its hits in time order (window, then step). A hit of step 0 may arrive
from ``T0 + 1``, two cycles after the ``window_start`` pin, and a hit of a later step from the
start of its step. Either may arrive until its step is sealed, which happens ``HIT_LATENCY`` cycles after the step
ends at the latest.

Windows and steps
-----------------

``window_start``, ``window_tag`` and ``eos`` are registered at the pins, and the engine acts on
them in the next cycle. A ``window_start`` sampled in cycle ``S`` is decided in cycle ``T0 = S +
1``, its start cycle, and an ``eos`` sampled in cycle ``E`` acts in cycle ``E + 1``. Every rule of
this specification about a start or an ``eos`` names the cycle in which it acts. A pin sampled
while ``rst_n`` is low is lost, and so is one sampled in the last cycle before reset, because it
would act in the reset cycle.

A ``window_start`` with start cycle ``T0`` and ``window_tag = g`` opens a window with tag ``g``
unless it is refused. The window takes the next 8-bit window sequence number (windows opened since reset,
modulo 256, starting at 0) and starts its step 0 in ``T0``. With ``P`` the window's step period,
step ``s`` covers cycles ``T0 + s*P`` to ``T_end(s) - 1`` with ``T_end(s) = T0 + (s+1)*P``.

A window ends after its programmed ``LENGTH`` or with the step in which ``eos`` acts, whichever
comes first. Its last step is ``L = min(LENGTH, s_eos + 1) - 1``, where ``s_eos`` is the step that
contains the cycle in which ``eos`` acts. The window is open during ``T0`` to ``T_end(L) - 1``. A
``window_start`` with start cycle ``T_end(L)`` (sampled in ``T_end(L) - 1``) can open the next
window. An ``eos`` that acts while no window is open is ignored. An ``eos`` that acts in the first
cycle of a step belongs to that step, so it closes the window after that step, not after the one
before.

Every step that starts in real time takes the next global step sequence number (GSN, 16 bits,
wrapping). Steps of consecutive windows have consecutive GSNs with no gaps, and GSN 0 is the
first step after reset.

A ``window_start`` is refused (no effect, ``WIN_REFUSED`` counted, interrupt status ``WIN_REFUSED``
set) when any of these holds in its start cycle ``T0``:

- a window is open,
- CTRL.PAUSE is 1 (the value before any APB write completing in the same cycle),
- init is running,
- ``window_tag`` equals the tag of a live window, where a window is live until the timer seals
  its last step, which is cycle ``Tseal`` of its last GSN (a start with ``T0 = Tseal`` can take
  the tag again),
- a commit is pending and the parameter queue holds four entries,
- no commit is pending and the parameter queue is empty.

With ``P >= 72`` and ``HIT_LATENCY <= 1023`` at most ``1023 / 72 + 2`` (16) windows are live at
once, so 32 tags are enough when the timing system issues them in turn.

Ingest checks
-------------

Each port checks every accepted hit in the order below. The first failing check decides the
outcome, and each has its own counter.

.. list-table::
   :header-rows: 1
   :widths: 6 22 72

   * - #
     - Outcome
     - Condition
   * - 1
     - ``REJ_PARITY``
     - the XOR of the 32 bits is 1
   * - 2
     - ``REJ_RANGE``
     - ``channel / ChPerPort`` differs from the port index
   * - 3
     - ``REJ_TIMESTAMP``
     - no window with this tag exists, or the timestamp is past the window's last step, or the
       hit's GSN is later than the step in progress, or the hit's GSN is older than the port's
       open step
   * - 4
     - ``REJ_DUPLICATE``
     - channel, timestamp and amplitude equal those of the previous hit of the same channel in
       the same window that passed checks 1 to 3

The hit's GSN is the window's base GSN plus the timestamp. The window's last step is
``LENGTH - 1`` while it is open and ``L`` once it is closed. A hit accepted in cycle ``t`` is
judged by the state of cycle ``t``, which gives these exact cycle rules:

- A window opened in ``T0`` exists for hits from ``T0 + 1``. A hit carrying the new tag in
  ``T0`` is judged against the previous window with that tag, or rejected when there is none.
- Step ``s >= 1`` is in progress for hits from ``T0 + s*P``.
- The timer seal of GSN ``g`` holds from cycle ``Tseal(g)``. A hit of step ``g`` accepted at
  ``t >= Tseal(g)`` is late, and one accepted at ``t < Tseal(g)`` is on time.

The duplicate memory holds one entry per channel of the port. It is cleared by a reset and when
a hit of a new window passes checks 1 to 3, and a hit that fails one of them leaves it as it is.

Seals
-----

Every port has an open step (a GSN). The steps before it are sealed on that port, and the port
emits exactly one seal per GSN in GSN order. A hit that passes checks 1 to 3 with GSN ``h`` above
the open step seals the steps from the open step to ``h - 1`` and makes ``h`` the open step. The
window timer seals GSN ``g`` on every port in cycle

``Tseal(g) = max(T_end(g) + HIT_LATENCY, Tseal(g - 1))``

where ``T_end(g)`` and ``HIT_LATENCY`` are those of the step's own window. One hit or one timer
event can seal several steps.

Noise conditioner
-----------------

Each port conditions the hits that pass ingest. Channel state is local to the port.

- A hit on a channel that is disabled, unmapped, auto-masked or stuck-masked ends as ``MASKED``.
- Otherwise ``eff = max(amp - pedestal, 0)``. A hit with ``eff <= threshold`` ends as
  ``REJ_THRESHOLD``, and the others survive.
- The survivors of one channel in one step are summed (pile-up). The sample value is
  ``min(255, sum of eff)`` and its hit count is the number of survivors.

The mask state used for every hit of step ``g`` is the state after the seal update of step
``g - 1`` on that port. Ingest feeds the conditioner through a small FIFO and the conditioner
takes hits and seals in order, so this holds without a gap in ingest. A seal update normally
stalls the conditioner and leaves ``hit_ready`` high, and the hits that arrive meanwhile wait in
the FIFO.

At the seal of step ``g`` the conditioner sends one sample (input index from the pooling map,
value, hit count) per channel with survivors, then one seal token with the port's count of
masked hits in the step. It updates the channel state while the samples go out, so a hit of step
``g + 1`` can be judged under the new masks before the seal token of ``g`` has left. The update
is:

- Rate counters. The occupancy history has 64 rows indexed by ``g mod 64``, so the counters
  slide across windows. A channel's bit for step ``g`` is set when any of its hits in the step
  had ``eff > threshold``, whether masked, disabled or not. The counter is the number of set bits
  in the last 64 steps and moves by ``new - old`` at each update.
- Auto masks. After the update of step ``g`` a channel that is not masked becomes masked when its
  count is at least MASK_ON. A masked channel is released when its count is at most MASK_OFF and
  at least RELEASE_STEPS steps have passed since the step that masked it
  (``g - g_mask >= RELEASE_STEPS``). Both rules use the mask state before the update, so one
  update never both masks and releases a channel. MASK_ON = 0 turns automatic masking off. While it is 0 no
  channel becomes auto-masked, and a channel masked earlier is still released by the rule
  above.
- Stuck channels. The run of a channel grows by one when it had hits in steps ``g - 1`` and
  ``g`` whose first hits (in arrival order) carry the same raw amplitude. Otherwise the run is 1
  when the channel had a hit in ``g`` and 0 when it had none. A run of at least STUCK_STEPS
  stuck-masks the channel until software clears it, counts ``STUCK_EVENTS`` and sets interrupt
  status ``STUCK``. STUCK_STEPS = 0 turns stuck detection off. While it is 0 no channel becomes
  stuck-masked, the runs are still kept, and a stuck mask set earlier stays until software
  clears it.

Every hit reaching the conditioner counts for occupancy and for stuck detection, including masked
hits. A write of 1 to a STUCK_STATUS bit in cycle ``t`` takes effect with the first seal update
of that port in a cycle after ``t``. The seal update of step ``g`` counts as being in the cycle
in which the port seals ``g`` (the timer seal ``Tseal(g)`` or the acceptance of the hit that
seals it), although the conditioner applies it a few cycles later. It applies the update before
the samples of ``g`` leave the port, so MASK_STATUS and STUCK_STATUS show the update of step ``g``
to a read whose first access cycle is the start of step ``g`` or later. That update clears the stuck
mask and sets the run to 0 and forgets the previous step, so the run starts again at the next
step with a hit. MASK_CFG and RELEASE_STEPS are read by every seal update, with the value of the
update's cycle.

A port holds the clears for up to four seal updates that its conditioner has not applied yet.
The conditioner can fall that far behind while the sample stream is stalled, or when late hits
seal several steps in a few cycles, because it applies the update of step ``g + 1`` only after
the flush of ``g`` has handed over its seal token. Clears that would need a fifth update join
the clears held for the newest of the four, and all of them take effect with that later update.
A clear for an update that already holds clears simply joins them.

Changes of MASK_CFG and RELEASE_STEPS wait for their update in the same way. A port holds new
settings for up to four seal updates that its conditioner has not applied yet, and the update of
a step uses the settings of its seal cycle. A change that would need a fifth entry replaces the
settings held for the newest of the four and moves them to its own later update, so the updates
in between keep the settings before that entry.

Pooling, events and release
---------------------------

The pooling map sends each channel to one input (0 to 255) when its mapped bit is set. At most
four channels feed one input, and any channel may feed any input. Pooling lane ``k`` owns inputs
``64k`` to ``64k + 63``. It keeps two partial tables per source port, one for the steps with an
even GSN and one for those with an odd GSN, and takes one sample per port per cycle into the
table of the sample's step. A port can therefore fill the table of step ``g + 1`` while the table
of ``g`` waits for its flush, and its samples of ``g + 2`` wait until ``g`` has been flushed.

A step then passes through three stages of the lane, and each stage works on one step at a time.
With ``n`` the step's number of events in the lane (at most ``ChPerPort``), they are:

.. list-table::
   :header-rows: 1
   :widths: 14 44 30 12

   * - Stage
     - Work
     - Waits for
     - Cycles per step
   * - flush
     - merges the step's partial tables in ascending input index (value ``min(255, sum)``, hits
       summed) into one of two event lists
     - the seal tokens of all ports and a free event list
     - at most ``n + 5``
   * - low pass
     - sorts an event list on the low four value bits into one of two sorted buffers
     - a free sorted buffer
     - ``n + 3``
   * - high pass
     - sorts a sorted buffer on the high four value bits into the pool and puts the step in the
       lane's four-entry done queue
     - room for ``n`` events in the pool and a free place in the done queue
     - ``n + 3``

Both passes are stable and put high values first, so the pool holds a step's events in
descending value, with equal values in ascending input index. The flush frees the step's partial
tables, the low pass its event list and the high pass its sorted buffer, each when it is done. The
flush of step ``g`` therefore waits for the low pass of ``g - 2``, and the low pass of ``g`` for
the high pass of ``g - 2``. Each lane's pool holds 1024 events, and a step's events are freed when
the step ends. The binner writes a step's descriptor once every lane has the step in its done
queue, and takes it from all done queues in that cycle. An input with no sample produces no
event. Every GSN gets a step descriptor, an empty step included.

Each port's samples and seal tokens reach the lanes in order through a sample queue of its own,
which holds 1028 entries at full size and 132 at small size. A port seals each step with at most
``ChPerPort`` samples and one seal token, and the queue covers ``floor((1023 + 2 * ChPerPort + 24)
/ 72) - 1`` such steps (15 steps, 975 entries, at full size and 13 steps, 117 entries, at small
size). Together with the two partial tables this covers the longest HIT_LATENCY at the shortest
STEP_PERIOD, so outside a queue hold (see Overload) the queue takes every sample, and the samples
of a port never wait because another port has not yet sealed an older step. An empty queue adds
no cycle to the lane pipeline.

A dense step takes up to 69 cycles in the flush at full size. STEP_PERIOD is therefore at least
72, because a shorter period would let the lanes fall behind the steps.

Step ``g`` is released at

``R(g) = max(T_end(g) + RELEASE_DELAY, R(g - 1))``

with the RELEASE_DELAY of the step's window. The delay must cover the hit allowance, the
conditioner flush and the lane pipeline, both for the window's own HIT_LATENCY and for the work
that an earlier window with a longer HIT_LATENCY can leave in the lanes:

``RELEASE_DELAY >= HL_eff + 4 * ChPerPort + 32``

``HL_eff = max(HIT_LATENCY, HIT_LATENCY(V) - 3 * n(V) for every earlier window V)``

where ``n(V)`` is the GSN of the window's first step minus the GSN of the last step of ``V``.
The minimum is ``HL_eff + 288`` at full size and ``HL_eff + 64`` at small size. When every window
has the same HIT_LATENCY, ``HL_eff`` is that HIT_LATENCY, and the default RELEASE_DELAY of 384 is
the minimum for the default HIT_LATENCY of 96. A window that directly follows one with
HIT_LATENCY 1023 needs at least 1308, and a window with HIT_LATENCY 96 can use 384 again from 309
steps after the last step with HIT_LATENCY 1023.

The conditioner starts a timer seal once its two-stage hit pipeline has drained. A port whose
last hit of ``g`` is accepted in ``Tseal(g) - 1`` and finds its ingest FIFO empty therefore
starts the seal in ``Tseal(g) + 5``, and the last seal token of a port for step ``g`` reaches the
binner at most ``ChPerPort + 8`` cycles after ``Tseal(g)``, plus three cycles and the port's
samples of each earlier step that the same timer seal covers. Every hit of ``g`` that still
waits in the FIFO at that point delays the seal and its token by one more cycle. An idle lane
takes the token in the next cycle and starts the flush one cycle later. The flush, the low pass
and the high pass follow each other with one cycle between them, and the descriptor is queued
in the cycle after the high pass, so the lane adds ``3 * ChPerPort + 13`` cycles from the last
seal token to the queued descriptor.

A step that is sealed alone is therefore queued by ``Tseal(g) + 4 * ChPerPort + 21`` (277 at
full size, 53 at small size), 11 cycles before the minimum releases it. A lower HIT_LATENCY
lets one timer seal cover many steps, and a lane works through them at the stage lengths above
while every step lasts at least 72 cycles. The ``3 * n(V)`` term is the part of that difference
that the rule credits. The flush is the longest stage, so the step ``j`` steps after the first
step of a timer seal is queued by ``4 * ChPerPort + 21 + j * (ChPerPort + 5)`` cycles after that
seal, and the rule releases it no earlier than ``4 * ChPerPort + 32 + 69 * j`` cycles after it.
The margin is therefore 11 cycles for every ``j`` at full size and ``11 + 56 * j`` cycles at
small size. With the FIFO condition above, a RELEASE_DELAY up to 10 cycles below the minimum
still finds every step complete at its release cycle. This margin is not part of the rule.

A step that is not complete at ``R(g)`` is released when it completes and counted as
``RELEASE_MISS``, and the later releases are measured from that actual release. Exact timing is
only guaranteed while every window's RELEASE_DELAY is at or above its minimum, the descriptor
queue does not fill and no port still has more than 10 hits of a step waiting in its ingest FIFO
in cycle ``Tseal(g)``. The minimum covers those 10 hits and not the 16 that a full FIFO can hold.
A step sealed earlier by a hit counts only its hits that still wait in ``Tseal(g)``.
A port keeps its FIFO that short while it sends at most ``P - 5`` hits per step (see Overload),
and only a port that is held at a higher rate up to its seal, with ``hit_ready`` falling, can
leave more. Otherwise every hit still ends exactly once, no port holds
``hit_ready`` longer than ``T_hold`` for late releases (see Overload) and the engine keeps
running, but steps can complete after their release cycle. Each of them counts one
RELEASE_MISS, and the step starts, shed decisions, triggers and records that follow can differ
from those of the exact schedule.

Descriptors wait in a 32-entry queue from completion to start, and a full queue holds the lanes
like a full pool. Software must keep ``RELEASE_DELAY <= 22 * P``. With one parameter set the
queue then cannot fill while the backlog is below its shed limit of eight steps. The steps of a
window that follows one with a longer RELEASE_DELAY wait behind the releases of the earlier
window, which can span more than 22 of their own step periods, so the queue can fill although
every window keeps the rule. A step whose descriptor reaches a full queue only after ``R(g)``
counts RELEASE_MISS.

Step execution and timing
-------------------------

The sequencer starts step ``g`` at ``S(g) = max(R(g), E(g - 1))`` and the step ends at
``E(g) = S(g) + D``, the first free cycle after it, with

``D = 18 + n_in + n_s1 + n_s2``

where ``n_in`` is the number of input events processed, ``n_s1`` the number of layer 1 spike
events issued and ``n_s2`` the number of layer 2 spike events issued, all after the shed caps.
The input events come as a 4-way merge of the lanes, highest value first and ties to the lower
lane, so they arrive in descending value and ascending input index. Spike events are issued
lowest index first. An event on the bus in cycle ``t`` reads its weight row in ``t`` (the data
is registered in ``t + 1``), is corrected and multiplied in ``t + 2`` and accumulated in
``t + 3``. A phase's fire compare is four cycles after its last event slot.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycle
   * - layer 1 events
     - ``S + 3`` to ``S + 2 + n_in``
   * - layer 1 fire compare
     - ``S + n_in + 6``
   * - layer 2 events
     - ``S + n_in + 8`` to ``S + n_in + 7 + n_s1``
   * - layer 2 fire compare
     - ``S + n_in + n_s1 + 11``
   * - readout events
     - ``S + n_in + n_s1 + 13`` to ``S + n_in + n_s1 + 12 + n_s2``
   * - readout compare
     - ``S + D - 2``
   * - decision cycle, readout class values visible
     - ``S + D - 1``
   * - decision and record assembly
     - ``E = S + D``
   * - trigger arrival
     - ``E + 3``
   * - record push (last step of the window)
     - ``E + 3``

The budget check is made in the decision cycle ``S + D - 1`` with the STEP_BUDGET value of that
cycle, so a write completing during the step applies to it. A write completing in the decision
cycle itself applies from the next step. ``D > STEP_BUDGET`` counts ``STEP_OVERRUN`` and sets
interrupt status ``OVERRUN``. STEP_MAX keeps the largest ``D`` and is updated in the same cycle.

Overload
--------

Overload is handled in three stages, all decided by window timing and event counts only.

1. Up to eight released steps wait behind the step in progress.
2. A step runs in shed mode when, at ``S(g)``, at least eight later descriptors have
   ``R <= S(g)``. It keeps the first SHED_INPUTS input events of the merge (so the lowest values
   are shed), the SHED_SPIKES1 lowest-index layer 1 spikes and the SHED_SPIKES2 lowest-index
   layer 2 spikes as events. A neuron whose spike event is dropped still resets. The shed hits of
   the step are the descriptor's total hits minus the hits of the kept input events. The window
   is marked degraded. COMMIT accepts only caps with ``18 + caps`` below the STEP_PERIOD of
   every window that can be in flight with them (see Parameters, commit and pause), so a shed
   step always takes fewer than ``P`` cycles of the steps that follow it and the backlog shrinks.
3. A full event pool makes a lane hold its flush. The lane then keeps its partial tables
   sealed, which fills the ports' sample queues. The stall is counted in POOL_STALL cycles. It
   shows as a release miss only when it lasts past the held step's release cycle. A lane's pool
   fills when the events of its steps that wait for release, plus the backlog, pass 1024. One
   port with every channel firing in every step at a RELEASE_DELAY near ``18 P`` is enough.

A port's queue is held from the first cycle in which a lane stalls its pool or the descriptor
queue is full until the first later cycle in which the queue is empty while neither holds. The
hold therefore outlasts POOL_STALL by the cycles that the queue needs to drain. Only a held queue
can fill, and a port drops ``hit_ready`` behind a hold only once its queue is full. A port with a
sample on every channel adds ``ChPerPort + 1`` entries per step, so an empty queue needs 16 such
steps to fill at full size. A hold that starts with the port's queue empty and ends within 16 step
periods therefore never drops ``hit_ready``. Outside a hold the queue holds at most 975
entries, so a hold that starts then may drop ``hit_ready`` within its first step period.

A run of ``hit_ready`` low that starts in a queue hold is bounded from the port's own steps, not
from the held step, so the bound does not depend on what the port or the other ports carry. Let
the entry at the head of the port's ingest FIFO during the run be a hit of step ``G + 2`` or the
timer seal of ``G + 1``. Then:

1. That entry reaches the FIFO no earlier than ``T_end(G + 1)``, because a hit of ``G + 2``
   passes the timestamp check only from then and ``Tseal(G + 1) >= T_end(G + 1)``. The run
   cannot start earlier.
2. The conditioner takes the entry once it has started the seal of ``G + 1``, and that seal
   waits for the flush of ``G``. The run ends when the last entry of ``G`` is in the sample
   queue, plus the restart cycles counted in item 6.
3. A step takes at most ``ChPerPort + 1`` queue entries. Once step ``G - 15`` has left the
   queue, steps ``G - 14`` to ``G`` need at most 975 of its 1028 entries, and the flush of ``G``
   is no longer held.
4. ``G - 15`` leaves the queue when every lane has flushed ``G - 17``, because ``G - 15`` uses
   the partial tables of ``G - 17``. That flush waits for the low pass of ``G - 19``, which
   waits for the high pass of ``G - 21`` (see Pooling, events and release).
5. The high pass of ``G - 21`` has room once every step up to ``G - 37`` has ended. The pool
   then holds at most the 15 steps ``G - 36`` to ``G - 22``, 960 events, and the descriptor
   queue holds no more than these steps. The lane's done queue has a free place once every lane
   has run the high pass of ``G - 25``, which had room from the end of ``G - 41``.
6. The end of ``G - 37`` frees its pool room in its decision cycle, so the high pass of ``G - 21``
   starts at ``E(G - 37)`` if the lane is otherwise ready. The high pass and the low pass of ``G -
   19`` free their buffers ``ChPerPort + 3`` cycles after they start, and the flush of ``G - 17``
   frees its partial tables ``ChPerPort + 5`` cycles after it starts. ``G - 15`` then leaves the
   queue at one entry per cycle, and the conditioner writes into each freed entry two cycles after
   it was read, so the last sample of ``G`` is written within ``ChPerPort + 2`` cycles, with the
   seal token taken into the conditioner's output register in the same cycle. The seal of ``G + 1``
   starts in the next cycle and takes three, the FIFO pops its head when it ends, and ``hit_ready``
   rises one cycle later. The tail from ``E(G - 37)`` is therefore at most ``4 * ChPerPort + 18``
   cycles.

Without a room wait the queue takes every sample (see Pooling, events and release), so only the
wait of item 5 can hold the flush of ``G``. No stage takes more than ``ChPerPort + 5`` cycles per
step, less than ``P``, so when the ends that give room lie at least ``P`` apart, every stage is
free again before the next step's wait ends. The bounds on these ends derived below lie ``P``
apart, so a run ends within ``4 * ChPerPort + 18`` cycles after the bound on ``E(G - 37)``, and
it lasts at most that bound plus ``4 * ChPerPort + 18 - T_end(G + 1)`` cycles. Sparse steps in the
queue only move ``G`` further from the held step, and the bound moves with it.

It remains to bound ``E(G - 37)``. Let ``W`` be the largest RELEASE_DELAY and ``HL`` the largest
HIT_LATENCY of the windows involved, and

``W_eff = max(W, HL + 4 * ChPerPort + 32)``

A step is released by ``T_end(g) + W`` at the latest, and outside a queue hold it is complete
within the RELEASE_DELAY minimum of ``HL`` (see Pooling, events and release). We also need every
shed step to take less than the shortest STEP_PERIOD ``P`` of the windows involved, that is
``18 + caps < P`` for the caps of every window. The COMMIT check gives this for every combination
it accepts. A step runs in shed mode only once the eight steps after it are released, so their
windows have started while the shed step's record was still to come and its entry was
allocated. The COMMIT of each later entry was therefore checked against the shed step's set in
both directions, or the later window shares that set. ``D_max = 18 + 256 + 128 + 64 = 466`` is
the longest step. At full size the two statements below then hold for every step, by induction
over the steps, because item 1 for ``g`` uses item 2 for ``g - 16`` and item 2 for ``s`` uses
item 1 up to ``s + 8``:

1. Step ``g`` is released and complete by ``T_end(g) + W_eff``. In a hold a lane waits only for
   pool room, which ``g`` has once ``g - 16`` has ended (as in item 5), for a done place, free
   once ``g - 4`` is complete, or for a descriptor place, free once ``g - 32`` has started. By
   item 2, ``g - 16`` ends before ``T_end(g - 8) + W_eff + D_max``, and the high pass and the
   descriptor of ``g`` follow within ``ChPerPort + 4`` cycles. That is before ``T_end(g) +
   W_eff``, because ``D_max + ChPerPort + 4 = 534`` is less than ``8 * 72``. Every stage of the
   conditioners and the lanes takes less than ``P`` per step, so the stages keep pace with these
   bounds, which lie at least ``P`` apart.
2. Step ``s`` ends before ``T_end(s + 8) + W_eff + D_max``. Let ``u`` be the last step up to
   ``s`` that runs unshed or starts after the sequencer was idle. An unshed ``u`` starts before
   ``u + 8`` is both released and complete, and after an idle cycle ``u`` starts as soon as it
   is released and complete, so ``E(u) < T_end(u + 8) + W_eff + D_max`` by item 1. The steps
   ``u + 1`` to ``s`` follow back to back in shed mode, each in less than ``P``, while ``T_end``
   moves on by at least ``P`` per step.

With ``s = G - 37`` this gives

``T_hold = max(0, W_eff + D_max - P_30) + 4 * ChPerPort + 18``

where ``P_30 = T_end(G + 1) - T_end(G - 29)`` is the real time of 30 step periods, at least ``30 *
P``. The bound does not depend on how many sparse steps the port's queue holds or on how far the
conditioner trails the head of its FIFO, and it holds with or without release misses and below
the RELEASE_DELAY minimum as well. Its largest value at full size is 2675, for RELEASE_DELAY 4095
followed by steps of ``P = 72``. The bound holds for every combination that COMMIT accepts,
mixed periods and caps included, because no shed step can take as long as the period of a
window that starts behind it while it waits.

With one parameter set at or above its RELEASE_DELAY minimum, ``W_eff`` is RELEASE_DELAY, and
with ``RELEASE_DELAY <= 22 * P`` the first term is 0 at every ``P``. Such a hold causes no release
miss. A held step ``s`` has room before ``R(s - 8) + D_max`` and reaches the descriptor queue
within ``ChPerPort + 13`` cycles after that, which is before ``R(s) = R(s - 8) + 8 * P`` because
``D_max + ChPerPort + 13 = 543`` is less than ``8 * 72``.

At small size at most 37 steps hold pool entries, 296 events, so the pool never fills and only a
full descriptor queue holds the lanes. The queue holds 132 entries and a step takes at most 9, so
the flush of ``G`` is free once ``G - 14`` has left. That needs the high pass of ``G - 20``, which
gets its done place two cycles after ``G - 56`` has started, and the stages of item 6 end the run
within ``4 * ChPerPort + 20`` cycles after the bound on ``S(G - 56)``. Item 1 holds without the room
wait. ``D_max`` is 46 there, below every ``P``, so item 2 holds without shed mode in the form ``E(s)
< T_end(s) + W_eff + D_max``, and ``S(G - 56)`` is at most ``T_end(G - 56) + W_eff``. Because
``W_eff <= 4095 < 57 * 72``, every run is bounded by

``T_hold = 4 * ChPerPort + 20``

With one parameter set and ``RELEASE_DELAY <= 22 * P`` every step starts at its release, the
descriptor queue never fills and no hold occurs.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Case
     - ``T_hold``
   * - full size, one parameter set at or above its RELEASE_DELAY minimum and with
       ``RELEASE_DELAY <= 22 * P``
     - 274
   * - full size, any other case
     - ``max(0, W_eff + 466 - P_30) + 274``
   * - full size, RELEASE_DELAY 4095 followed by steps of ``P = 72``
     - 2675
   * - small size, one parameter set with ``RELEASE_DELAY <= 22 * P``
     - no hold
   * - small size, any other case
     - 52

Outside a queue hold the sample queue takes every sample, and a port drops ``hit_ready`` only
when its 16-entry ingest FIFO, counting the hits still in the ingest
checks, fills while the conditioner seals steps. The conditioner
seals one step at a time. A seal starts only when the conditioner's two-stage hit pipeline has
drained and the flush of the step before, at one sample per cycle, has handed over its seal
token. The next hit is taken three cycles after the seal starts. When the first hit of step
``g + 1`` waits behind the last hit of ``g``, the conditioner takes the last hit of ``g`` in
cycle ``t``, starts the seal in ``t + 3`` and takes the next hit in ``t + 6``, so such a seal
costs the port exactly five cycles of intake. A seal that becomes due after the pipeline has
drained costs three cycles from its due cycle. A port that sends its hits of each step at one per
cycle from the first cycle of the step therefore keeps ``hit_ready`` high with at most ``P - 5``
hits per step (67 at ``P = 72``). With more, the FIFO gains the excess in every step, and once
it is full ``hit_ready`` falls for up to five cycles at each seal. The ingest checks, the
duplicate compare and the stuck-clear queue never hold the FIFO. The longest wait follows a full
FIFO whose last hits touch every channel of step ``g`` and are followed by a hit of step
``g + k``. A run of ``hit_ready`` low therefore lasts at most

``T_ready = ChPerPort + 8 + 3 * max(0, k - 2)``

consecutive cycles (72 at full size and 16 at small size for ``k <= 2``), where ``k`` counts the
steps from the last hit the conditioner took to the hit at the FIFO head. A run that starts
in a queue hold is bounded by ``T_hold`` alone.

The reference model covers stages 1 and 2 exactly and does not predict a stall. It holds a
step's ``n`` events in its lane's pool from ``2n`` cycles after the step's last port seal until
``E``, and a step's descriptor in the descriptor queue from its last port seal until its start.
Where the pool count can exceed 1024 in a lane or the queue count can reach 32, it checks only
what a stall or a full queue cannot change until a STEPS read shows the engine drained, and
everything again from the next window on. Elsewhere it expects POOL_STALL to be 0, and
RELEASE_MISS as well while RELEASE_DELAY is at or above its minimum.

Every accepted hit ends exactly once, so at rest

``ACCEPTED = REJ_PARITY + REJ_RANGE + REJ_TIMESTAMP + REJ_DUPLICATE + REJ_THRESHOLD + MASKED +
BINNED + SHED``.

Arithmetic
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Quantity
     - Format
   * - weight
     - signed 8 bits, Q4.4
   * - layer 1 input value
     - unsigned 8 bits, Q0.8
   * - membrane
     - signed 16 bits, Q6.10
   * - threshold
     - Q6.10, 1 to 32767
   * - decay
     - unsigned 8 bits, Q0.8, with a per-layer IF flag
   * - accumulator
     - signed, exact (24 bits are enough)
   * - spike count
     - 9 bits, saturating at 511

Rounding is convergent (half to even) everywhere. Saturation clamps to -32768 and 32767 and
happens once per compare, never during accumulation.

- A layer 1 contribution is ``round_half_even(w * x / 4)`` in Q6.10 LSBs.
- A spike contribution is ``w << 6``, which is exact.
- Fire: ``v = sat16(m + acc)``, plus the recurrent carry in layer 2. The neuron spikes when
  ``v >= thr``. Subtract reset stores ``sat16(v - thr)`` and zero reset stores 0.
- Decay: ``m' = round_half_even(beta * v_reset / 256)``, or ``v_reset`` in IF mode.
- In the window's last step every stored membrane is 0, and no carry is loaded, so all state is
  zero before the next window's first event.
- Recurrence: the layer 2 input of step ``s`` is ``W2 . s1(s) + Wrec . s2(s - 1)``. The carry is
  accumulated in the readout phase of step ``s - 1`` from the kept layer 2 spike events. It is
  zero in a window's first step and when RECUR_EN is 0.
- Decay and threshold are scalar per layer, or per neuron from the neuron table when the layer's
  PER_NEURON bits are set.

The readout runs in one of two modes. In membrane mode the class values are
``v = sat16(m + acc)``, with the readout decay, no threshold and no reset. In spike-count mode
the readout lanes are LIF neurons with the readout parameters and each class counts its spikes.

Neuron ``16c + l`` of layer 1 is lane ``l`` of core ``c``, layer 2 lives in cores 0 to 3 and
class ``l`` is lane ``l`` of core 4. Synapse rows 0 to 255 hold W1 in every core. Cores 0 to 3
add W2 in rows 256 to 383 and Wrec in rows 384 to 447, and core 4 adds W3 in rows 256 to 319.

Decision and trigger
--------------------

The class value is ``v`` (signed) in membrane mode and the count in spike-count mode. Ties go to
the lowest index in every rule.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - RULE
     - Name
     - Decision
   * - 0
     - argmax
     - after the last step, the class with the largest value, always decided
   * - 1
     - first-to-threshold
     - after every step, the largest class among those with value ``>= CLASS_THR``, at the first
       step where one exists. Early when that step is not the last. The window still runs to
       its end. Undecided when no step qualifies.
   * - 2
     - threshold-then-argmax
     - after the last step, argmax, decided only when its value is ``>= CLASS_THR``
   * - 3
     - binary logit
     - after the last step, ``sat16(v1 - v0)``, always decided, record bit 63 set

An undecided window reports class 0 and its last step as decision step. A decided window
triggers when its class bit is set in TRIG_CLASS_MASK, or, for binary logit, when the logit is at
least TRIG_LOGIT_THR (signed).

A trigger is due at ``T_end(decision step) + TRIG_LATENCY`` and reaches the trigger unit at
``A = E + 3`` of the decision step. Decisions are issued in decision order:

``I(i) = max(due(i), A(i), I(i - 1) + 1)``

and the ``trigger`` pin is high exactly in cycle ``I``. The trigger is late when TRIG_LATENCY is
not 0 and ``I > due``. It is then counted in TRIG_LATE and sets interrupt status ``TRIG_LATE``.
With TRIG_LATENCY = 0 the trigger is issued at ``max(A, I(i - 1) + 1)`` and is never late, so a
first-to-threshold decision reaches the pin three cycles after its step ends.

A trigger is pending from its arrival to its issue cycle, both included, and at most 14 can be
pending at once. The bound follows from the limits above. A step starts no earlier than its end in
real time and takes at least 18 cycles, so a trigger arrives at least 21 cycles after the end of
its step. A trigger issued in its arrival cycle is pending alone, because every earlier one has
issued. Any other pending trigger issues at its due cycle, at most 1023 cycles after its step end,
or one cycle after the trigger before it, whose step ended at least 72 cycles earlier. Such a chain
cannot start at a trigger issued in its arrival cycle, because arrivals are at least 18 cycles
apart. Following it back to a trigger issued at its due cycle shows that every trigger pending in
cycle ``t`` ended its step between ``t - 1023`` and ``t - 21``. Step ends are at least 72 cycles
apart (the shortest STEP_PERIOD), so these 1003 cycles hold at most 14 of them.

The trigger queue has 14 entries. It keeps a guard for a bound that fails: a decision that
arrives while 14 are pending is dropped, counted in TRIG_DROPPED, sets interrupt status
``TRIG_DROP`` and its record shows no trigger. Within the limits the guard never acts, so
TRIG_DROPPED reads 0 and ``TRIG_DROP`` stays clear.

Record
------

The record is assembled after the window's last step and pushed into the eight-deep record FIFO
at ``E + 3`` of that step. A record pushed in cycle ``c`` can be transferred from ``c + 1``. A
push that finds the FIFO full at the start of its cycle is dropped, even when the head is
transferred in that cycle, and is counted in RECORDS_DROPPED with interrupt status ``REC_DROP``.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Bits
     - Field
   * - 15:0
     - class (zero-extended) or signed binary logit
   * - 23:16
     - decision step
   * - 35:24
     - shed hits of the window, saturating at 4095
   * - 47:36
     - masked hits of the window, saturating at 4095
   * - 55:48
     - window sequence number
   * - 56
     - decided
   * - 57
     - early (first-to-threshold before the last step)
   * - 58
     - trigger issued (queued for issue, even if the pin pulses after the record is sent)
   * - 59
     - trigger late
   * - 60
     - degraded (a step of the window ran in shed mode)
   * - 61
     - poisoned (uncorrectable weight error or membrane parity error in a step of the window,
       see Errors)
   * - 62
     - closed by end-of-sequence (an ``eos`` acted while the window was open)
   * - 63
     - result is a binary logit

Registers
---------

Registers are 32 bits wide at byte addresses. Bits outside the fields below are ignored on write
and read as 0. These accesses end in PSLVERR with no effect:

- an unmapped or unaligned address,
- a write with ``pstrb`` other than ``4'hF``,
- a write to a read-only register (reads of write-only registers return 0),
- a write to a numeric shadow (WIN_LENGTH, STEP_PERIOD, HIT_LATENCY, RELEASE_DELAY, L1_THR,
  L2_THR, RO_THR, TRIG_LATENCY) whose 32-bit value is outside the field's range, or above the
  field's largest value where the table gives no range,
- a refused COMMIT or table command (see below).

The numeric shadows are checked on the whole written word, not on the field alone, so a value
just above a field (1024 for HIT_LATENCY) or a negative threshold is refused instead of being
taken modulo the field width.

Every access is decoded in its setup cycle, and PSLVERR is decided there. A write takes effect
in the cycle in which it completes (PREADY high) and is visible from the next cycle. A read spends
one wait state in the read multiplexer and returns the register, counter and status values of its
first access cycle. By the rule at the top of this document, a read whose first access cycle is
``c`` therefore sees every change of STATUS, MASK_STATUS and STUCK_STATUS of the cycles up to
``c - 1``, its setup cycle included, and none of cycle ``c`` or later. An interrupt status bit is
set in the set cycle that Interrupt status below gives for its event, and a read whose first
access cycle is ``c`` sees the bit when that cycle is ``c`` or earlier.

Counters are the exception. The units send their counter events to the counter bank through two
register stages, so that no counting path crosses the block in one cycle, and a counter shows an
event of cycle ``t`` from cycle ``t + 3``. WIN_OPENED, WIN_REFUSED, RECORDS, RECORDS_DROPPED,
TRIGGERS, TRIG_LATE, TRIG_DROPPED, STEP_OVERRUN and STEP_MAX are the exceptions. The binner, the
output unit and the sequencer's step-done pulse drive these events in their own cycle, and the
counter bank takes them into a register at its port, so these counters show an event of cycle
``t`` from ``t + 2``, in the same cycle as the interrupt status bits that the same events set. The
event of STEP_OVERRUN and STEP_MAX is the budget check in the step's decision cycle ``E - 1``.

A read whose first access cycle is ``c`` returns ACCEPTED with every hit accepted up to cycle
``c - 3`` and none accepted later. The ingest checks take two cycles, so the same read returns
REJ_PARITY, REJ_RANGE, REJ_TIMESTAMP and REJ_DUPLICATE with the rejection of every hit accepted up
to ``c - 5`` and of none accepted later. SCRUB_CORRECTED and SCRUB_DED show a scrubber event from
the cycle in which it sets its IRQ_STATUS bit, so a read whose first access cycle is ``c`` counts
the event exactly when that set cycle is ``c`` or earlier. They add one for every core with an
event, also when several cores have one in the same cycle. SEC_CORRECTED and DED show a datapath
read in the same way, from the set cycle of its SEC or DED bit (``t + 5`` for an event on the bus
in ``t``). The cycle of the other counters' events is not specified more closely than their sections
give it.
The wait states of each kind of access are:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Access
     - Wait states
   * - read of any address, also one that ends in PSLVERR
     - 1
   * - write other than an accepted TBL_CMD, also one that ends in PSLVERR
     - 0
   * - TBL_CMD refused at decode (not paused, bad command or index)
     - 0
   * - channel write refused by the fan-in check
     - 1
   * - accepted TBL_CMD
     - until the cycle after the target acknowledges

The table request is raised in the first access cycle, or in the second for a channel write,
whose fan-in is checked first. The channel target and a weight write acknowledge one cycle after
the request. A neuron read or write is acknowledged two cycles after it, because the parameter
store of a neuron core holds the values of a lane group in one row and a write is a
read-modify-write of that row. A weight read is acknowledged three cycles after the request,
because the row passes the SRAM and the SECDED decoder. A channel write and a neuron read or
write therefore take 3 wait states, a weight read 4 and a weight write or channel read 2. An
access whose setup cycle falls into reset is decoded in its first access cycle and takes one wait
state more. Such a read returns the values of the cycle after its first access cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 60

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - 0xCB5E_0100
   * - 0x004
     - CTRL
     - RW
     - [0] PAUSE (1), [1] SCRUB_EN (0)
   * - 0x008
     - STATUS
     - RO
     - [0] PAUSED, [1] WINDOW_OPEN, [2] SEQ_BUSY, [3] INIT_BUSY, [4] COMMIT_PENDING,
       [13:8] BACKLOG, [18:16] PQ_USED. BACKLOG is the number of released steps that wait behind
       the next step to start, the count that the shed rule compares with eight (0 while none is
       released). SEQ_BUSY is set while a step runs, and its edges lie
       within three cycles of the step's start and end. WINDOW_OPEN is set for a read whose first
       access cycle lies in ``T0 + 1`` to ``T_end(L) - 1``.
   * - 0x00C
     - COMMIT
     - WO
     - [0] 1 sets commit pending
   * - 0x010
     - WIN_LENGTH
     - shadow
     - [8:0] 1 to 256 (256)
   * - 0x014
     - STEP_PERIOD
     - shadow
     - [9:0] 72 to 1023 (96)
   * - 0x018
     - HIT_LATENCY
     - shadow
     - [9:0] (96)
   * - 0x01C
     - RELEASE_DELAY
     - shadow
     - [11:0] (384)
   * - 0x020
     - L1_CFG
     - shadow
     - [7:0] DECAY (0xC0), [8] IF (0), [9] RESET_ZERO (0), [10] PER_NEURON_DECAY (0),
       [11] PER_NEURON_THR (0)
   * - 0x024
     - L1_THR
     - shadow
     - [14:0] 1 to 32767 (1024)
   * - 0x028
     - L2_CFG
     - shadow
     - as L1_CFG, and [12] RECUR_EN (0)
   * - 0x02C
     - L2_THR
     - shadow
     - [14:0] 1 to 32767 (1024)
   * - 0x030
     - RO_CFG
     - shadow
     - as L1_CFG (DECAY 0xC0), and [12] SPIKE_MODE (0), [14:13] RULE (0)
   * - 0x034
     - RO_THR
     - shadow
     - [14:0] 1 to 32767 (1024)
   * - 0x038
     - CLASS_THR
     - shadow
     - [15:0] signed (0x1000)
   * - 0x03C
     - TRIG_CLASS_MASK
     - shadow
     - [15:0] (0xFFFF)
   * - 0x040
     - TRIG_LOGIT_THR
     - shadow
     - [15:0] signed (0)
   * - 0x044
     - TRIG_LATENCY
     - shadow
     - [9:0] (0)
   * - 0x048
     - SHED_INPUTS
     - shadow
     - [8:0] (40)
   * - 0x04C
     - SHED_SPIKES1
     - shadow
     - [7:0] (16)
   * - 0x050
     - SHED_SPIKES2
     - shadow
     - [6:0] (8)
   * - 0x060
     - MASK_CFG
     - RW
     - [6:0] MASK_ON (48), [14:8] MASK_OFF (8), [23:16] STUCK_STEPS (32)
   * - 0x064
     - RELEASE_STEPS
     - RW
     - [15:0] (128)
   * - 0x068
     - STEP_BUDGET
     - RW
     - [15:0] (96)
   * - 0x080
     - IRQ_STATUS
     - W1C
     - [0] DED, [1] PARITY, [2] REC_DROP, [3] TRIG_LATE, [4] TRIG_DROP, [5] WIN_REFUSED,
       [6] RELEASE_MISS, [7] OVERRUN, [8] DEGRADED, [9] STUCK, [10] RECORD, [11] SEC (0).
       Set cycles under Interrupt status.
   * - 0x084
     - IRQ_ENABLE
     - RW
     - [11:0] (0), ``irq = |(IRQ_STATUS & IRQ_ENABLE)`` in every cycle
   * - 0x100 to 0x170
     - counters
     - RO
     - 32 bits, saturating, cleared only by reset (0)
   * - 0x200 + 4k
     - MASK_STATUS k
     - RO
     - auto-mask state of channels ``32k`` to ``32k + 31``
   * - 0x220 + 4k
     - STUCK_STATUS k
     - W1C
     - stuck-mask state of channels ``32k`` to ``32k + 31``. Words of MASK_STATUS and
       STUCK_STATUS past the last channel (words 1 to 7 at the small size) read 0 and ignore
       writes.
   * - 0x300
     - TBL_INDEX
     - RW
     - [11:0] index, [17:16] table (0 channel, 1 weight, 2 neuron) (0)
   * - 0x304 to 0x310
     - TBL_DATA0 to 3
     - RW
     - 128-bit row staging, DATA0 holds bits 31:0 (0)
   * - 0x314
     - TBL_CMD
     - WO
     - 1 writes the row, 2 reads it into TBL_DATA0 to 3

.. list-table:: Counters
   :header-rows: 1
   :widths: 12 28 12 48

   * - Address
     - Name
     - Address
     - Name
   * - 0x100
     - ACCEPTED
     - 0x13C
     - STEP_OVERRUN
   * - 0x104
     - REJ_PARITY
     - 0x140
     - STEP_MAX (largest ``D``)
   * - 0x108
     - REJ_RANGE
     - 0x144
     - RECORDS (pushed)
   * - 0x10C
     - REJ_TIMESTAMP
     - 0x148
     - RECORDS_DROPPED
   * - 0x110
     - REJ_DUPLICATE
     - 0x14C
     - TRIGGERS (pin pulses)
   * - 0x114
     - REJ_THRESHOLD
     - 0x150
     - TRIG_LATE
   * - 0x118
     - MASKED
     - 0x154
     - TRIG_DROPPED (0 within the limits)
   * - 0x11C
     - BINNED (hits of processed events)
     - 0x158
     - SEC_CORRECTED
   * - 0x120
     - SHED (hits)
     - 0x15C
     - DED
   * - 0x124
     - WIN_OPENED
     - 0x160
     - PARITY_ERRORS
   * - 0x128
     - WIN_REFUSED
     - 0x164
     - SCRUB_CORRECTED
   * - 0x12C
     - RELEASE_MISS
     - 0x168
     - SCRUB_DED
   * - 0x130
     - STEPS
     - 0x16C
     - POOL_STALL (cycles)
   * - 0x134
     - SHED_STEPS
     - 0x170
     - STUCK_EVENTS
   * - 0x138
     - SPIKES_DROPPED (layer 1 and layer 2 spike events dropped by the shed caps)
     -
     -

Interrupt status
~~~~~~~~~~~~~~~~

Each IRQ_STATUS bit is set by the events below and stays set until software clears it. The set
cycle is the first cycle in which the bit reads as set, and ``irq`` is high from the same cycle
when the bit is enabled in IRQ_ENABLE. It is counted from a reference cycle that this document
already defines for the event.

.. list-table::
   :header-rows: 1
   :widths: 16 42 28 14

   * - Bit
     - Event
     - Reference cycle
     - Set cycle
   * - 0 DED
     - a datapath weight read finds two flipped bits in a half row
     - the event's bus cycle ``t``
     - ``t + 5``
   * - 0 DED
     - the scrubber finds two flipped bits
     - the row's scrub read ``t``
     - ``t + 5``
   * - 1 PARITY
     - a compare reads a membrane with a parity error
     - the layer's fire compare ``f``
     - ``f + 3``
   * - 2 REC_DROP
     - a record push finds the record FIFO full
     - the push, ``E + 3`` of the window's last step
     - ``E + 5``
   * - 3 TRIG_LATE
     - a late trigger
     - its issue cycle ``I``
     - ``I + 2``
   * - 4 TRIG_DROP
     - a decision arrives while 14 triggers are pending
     - its arrival ``A = E + 3``
     - ``E + 5``
   * - 5 WIN_REFUSED
     - a refused ``window_start``
     - its start cycle ``T0``, one after the pin
     - ``T0 + 2``
   * - 6 RELEASE_MISS
     - a step is released after ``R(g)``
     - its actual release ``R'(g)``
     - ``R'(g) + 1``
   * - 7 OVERRUN
     - ``D > STEP_BUDGET``
     - the step's ``E``
     - ``E + 1``
   * - 8 DEGRADED
     - a record with the degraded flag is written into the record FIFO
     - the push, ``E + 3`` of the window's last step
     - ``E + 5``
   * - 9 STUCK
     - a channel becomes stuck-masked
     - the cycle ``u`` of its STUCK_STATUS change
     - ``u + 4``
   * - 10 RECORD
     - a record is written into the record FIFO
     - the push, ``E + 3`` of the window's last step
     - ``E + 5``
   * - 11 SEC
     - a datapath weight read finds one flipped bit in a half row
     - the event's bus cycle ``t``
     - ``t + 5``
   * - 11 SEC
     - the scrubber writes back a corrected row
     - the write-back ``w``
     - ``w + 3``

Notes on the reference cycles:

- The bus cycle ``t`` of an event is its slot in the event rows of the table under Step execution
  and timing. Every core that reads a row for the event reads it in ``t``, and a readout event
  that loads the carry reads its recurrent row in the same cycle. The fire compare ``f`` is the
  compare row of the layer in that table, and only the cores that host the layer compare in it.
- A record that finds the FIFO full is dropped and sets REC_DROP alone. A written record with the
  degraded flag sets RECORD and DEGRADED in the same cycle.
- ``R'(g)`` is the first cycle in which the late step can start, so it starts at
  ``S(g) = max(R'(g), E(g - 1))``. ``R'(g) = S(g)`` when the step before it has ended by then, and
  ``R(g) + 1 <= R'(g) <= S(g)`` otherwise.
- OVERRUN uses the budget check under Step execution and timing, which is made in the decision
  cycle ``E - 1``.
- A read whose first access cycle is ``u + 1`` is the first to see the STUCK_STATUS change.
  With ``r`` the set cycle of STUCK, a STUCK_STATUS read whose first access cycle is ``c`` sees
  the new stuck bit exactly when ``c >= r - 3``.
- The scrub read ``t`` of a row and its write-back ``w`` are defined under Errors, which also
  gives both cycles from the SCRUB_EN write when the synapse memory is idle.

Events that meet in one cycle have these outcomes:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Events in one cycle
     - Outcome
   * - set cycles of different bits
     - Each bit is set.
   * - several events with the same set cycle for one bit, or an event while the bit is set
     - The bit is set once and stays set. Each event is still counted by its counter.
   * - an IRQ_STATUS write with a 1 for the bit completing in cycle ``c``
     - The bit reads as clear from ``c + 1`` unless one of its events has the set cycle
       ``c + 1``. Such an event wins and the bit stays set. Events with a set cycle of ``c`` or
       earlier are cleared.
   * - an IRQ_ENABLE write completing in cycle ``c``
     - ``irq`` follows the new enable from ``c + 1``.

Parameters, commit and pause
----------------------------

Per-window parameters (0x010 to 0x050) are written to shadow registers, which software can
change at any time. A write of 1 to COMMIT sets commit pending, and every accepted shadow write
clears it, so a pending commit stands for the shadows as its COMMIT checked them, or for the
reset values. Software writes the shadows first and COMMIT last. At an accepted ``window_start`` with commit pending a
new parameter queue entry is allocated from the shadows, the front end takes LENGTH, STEP_PERIOD,
HIT_LATENCY and RELEASE_DELAY, and pending clears. Without commit pending the window shares the
newest entry and the front end keeps its previous values. After reset the shadows hold their
reset values, commit is pending and the queue is empty. A shadow write before the first window
therefore needs a COMMIT too, and until it comes every ``window_start`` is refused.

The cost of a parameter set is ``C = 18 + SHED_INPUTS + SHED_SPIKES1 + SHED_SPIKES2``, the longest
that a shed step of the set can take, and its period ``P`` is its STEP_PERIOD. A write of 1 to
COMMIT ends in PSLVERR with no effect unless, with the shadows and the queue of its setup cycle,

- ``C < P`` for the shadows,
- ``C`` of the shadows is below ``P`` of every allocated entry, and
- ``C`` of every allocated entry is below ``P`` of the shadows.

A write of 0 to COMMIT has no effect and is never refused. Every pair of sets in flight together
has been checked in both directions. An entry stays allocated until the record of its last
window, so every set still in flight when a new entry is allocated was already allocated in the
setup cycle of the COMMIT that the new entry takes, or was allocated by a start in the setup or
completing cycle of that COMMIT, which takes the same shadows. No other entry can be allocated
between the COMMIT and the start that takes it, a shadow write in between withdraws the commit,
and a window that shares the newest entry brings no new set.

The newest entry stays allocated while no window uses it, so its cost also limits the next set.
Software that lowers STEP_PERIOD to or below the cost of the newest set first commits the new caps
at the old period and lets one window start on them. The new period is accepted once the records
of the windows on the older set are done and the older entry is freed (STATUS.PQ_USED).

An entry counts as allocated from the cycle after the start cycle ``T0`` of its window. It no
longer counts as allocated from cycle ``max(p, T1) + 1``, where ``p`` is the cycle in which the
record of the last window using it is pushed or dropped and ``T1`` is the start cycle of the
window that allocates a newer entry. The start check, the COMMIT check and PQ_USED all use this
count. The newest entry therefore always stays allocated.

The engine is paused (STATUS.PAUSED) when CTRL.PAUSE is 1, no window is open, the record of every
opened window has been pushed or dropped in an earlier cycle and init is done. Table commands are
accepted only while paused. CTRL.PAUSE resets to 1, and no window opens while it is set.

Tables
------

TBL_CMD acts on the table and index in TBL_INDEX. It ends in PSLVERR with no effect when the
engine is not paused, when the command is not 1 or 2, when the index is out of range for the
table, or when a channel write would give an input a fifth mapped channel or map a channel to an
input that does not exist. The access completes in the cycle after the target acknowledges, and
its wait states are given under Registers.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Table
     - Index
     - Row in TBL_DATA
   * - 0 channel
     - channel
     - DATA0 [7:0] pedestal, [15:8] threshold, [23:16] input, [24] mapped, [25] enable. Mapped
       and enable reset to 0.
   * - 1 weight
     - ``core*512 + row``, in range for a core that exists and a row that the core holds (``N``
       under Scrubber). Other indexes are refused at decode.
     - lane ``l`` in bits ``8l+7:8l`` of the 128-bit row. The check bits are computed on write.
       A read returns the corrected data, and a half row with two flipped bits as stored. It
       counts in neither SEC_CORRECTED nor DED.
   * - 2 neuron
     - ``layer*256 + neuron``
     - DATA0 [14:0] threshold, [23:16] decay. Layer 0 is L1, 1 is L2 and 2 is the readout.

A read replaces all 128 bits of TBL_DATA. After a channel or neuron read the bits outside the
fields above, DATA1 to DATA3 included, read 0. A weight read at the small size returns the whole
stored row, the lanes in DATA0 and the rest of the row, corrected like the lanes, in the bits
above them. TBL_CMD takes the whole 32-bit word as the command, so a write of 0x101 is refused.

Errors
------

Each synapse row holds two (72,64) SECDED codewords. Half row ``h`` holds lanes ``8h`` to
``8h + 7``, data in bits 63:0 and check bits in 71:64. A row keeps all 128 data bits and both
codewords at both sizes. The small size has its four lanes in DATA0, and the rest of the row is
stored, decoded, counted and scrubbed like the lanes, so a double error in half 1 also poisons
the window. The datapath reads both halves of a row on
every access and only the rows its events need (Wrec rows only when the carry is loaded).

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Condition
     - Result
   * - one flipped bit in a half row read
     - corrected, SEC_CORRECTED, interrupt status ``SEC``
   * - two flipped bits in a half row read
     - that half row contributes zero, the window in progress is poisoned, DED, interrupt status
       ``DED``
   * - scrubber finds one flipped bit
     - written back, SCRUB_CORRECTED, interrupt status ``SEC``
   * - scrubber finds two flipped bits
     - SCRUB_DED, interrupt status ``DED``, no write-back
   * - a compare reads a membrane word with odd parity
     - the word is used as read, the window in progress is poisoned, PARITY_ERRORS, interrupt
       status ``PARITY``

A datapath read adds one to SEC_CORRECTED or DED for every half row of every core in which it
finds the error, so one event can add more than one.

A stored bit changed in cycle ``c`` is seen by reads issued after ``c``. A table write of a row
writes the data and fresh check bits of both halves, so a reloaded row reports no error until one
of its bits changes again.

Scrubber
~~~~~~~~

Each core has its own scrubber, which walks the core's rows while CTRL.SCRUB_EN is 1. It reads
every row that the core holds (W1, then W2 and Wrec in cores 0 to 3 or W3 in core 4) in
ascending order and goes on after the last row with row 0. ``N`` counts these rows, 448 in cores
0 to 3, 320 in core 4 and 256 in the others at full size, and 28 in core 0 and 20 in core 1 at
small size. The walk starts at row 0 after reset. When SCRUB_EN is cleared, the row in progress is
finished, and a later set continues with the next row. The scrubber decides in each cycle, with
that cycle's SCRUB_EN, whether to read a row in the next cycle, so a clear completing in ``c`` can
still let a row be read in ``c + 1``. A read that waits for a free cycle is still made. Either row
counts as the row in progress.

The datapath read has absolute priority over the scrubber, and a table access comes before it.
The scrubber therefore reads and writes only in cycles in which neither uses the core's synapse
memory. A row read by the scrubber in cycle ``t`` (its scrub read) is decoded in ``t + 2``.

- A row without an error, or with two flipped bits in a half row, takes 3 cycles. The next row can
  be read from ``t + 3``.
- A row with one flipped bit in one or both halves and two in neither is written back corrected,
  with fresh check bits, in the first free cycle ``w`` from ``t + 3`` on. The next row can be read
  from ``w + 1``.

A load write to the row in ``t + 1`` or ``t + 2``, or in a later cycle before the write-back of a
row that needs one, cancels the write-back and the event of the row. The scrubber then reports
nothing for the row and goes on with the next row from ``t + 3``, or from the cycle after the load
when that is later.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Found in the scrub read ``t``
     - Write-back
     - IRQ_STATUS set cycle, and the counter from that cycle
   * - one flipped bit in one or both halves
     - in ``w``
     - SEC in ``w + 3``, SCRUB_CORRECTED one higher from ``w + 3``
   * - two flipped bits in a half row
     - none
     - DED in ``t + 5``, SCRUB_DED one higher from ``t + 5``

With the synapse memory idle the walk has a fixed timing. Let the write that sets SCRUB_EN
complete in cycle ``c``, and let the core's synapse memory have no datapath read or table access
from ``c`` on. SCRUB_EN must have been 0 since reset, or since a write that completed in ``c - 4``
or earlier with the memory idle from that write on. The first row of the walk is then read in
``c + 2``. Every later row is read 3 cycles after the row before it, or 4 cycles after it when
that row was written back, and a write-back is made in ``w = t + 3``. The ``k``-th row of the
walk (``k = 0`` for the first) is therefore read in ``c + 2 + 3 * k + j``, where ``j`` counts the
write-backs among the ``k`` rows before it, and every row of a core with ``N`` rows is read by
``c + 4 * N - 2``. A single flipped bit found in that row sets SEC in ``c + 8 + 3 * k + j`` and a
double one sets DED in ``c + 7 + 3 * k + j``.

Every core keeps one membrane row for each layer it hosts. Row 0 holds layer 1. Row 1 holds layer 2
in the cores that host it and the classes in the readout core (core 4, or core 1 at the small
size). A row has one word per lane, the 16-bit membrane and above it a parity bit that makes the 17
bits even. Rows are kept in stores of four lanes, lane ``l`` in store ``l / 4`` at bits
``17 * (l % 4) + 16`` (parity) down to ``17 * (l % 4)``.

A layer's fire compare in cycle ``f`` reads the layer's membrane row, and the decay unit writes the
updated row back with fresh parity in cycle ``f + 7``. A membrane bit changed in cycles ``f`` to
``f + 6`` is therefore overwritten by the write-back and is never seen, and a change from ``f + 7``
on is read by the next step's compare of that layer. Only the row of the layer being compared is
written back. In a core with two layers each row follows this rule with its own compare, so a
change of row 1 from the first compare's cycle to the cycle before the second is read by the second
compare of the same step.

A compare that finds a word with odd parity uses it as read. The parity bit is dropped and the 16
stored bits, the changed bit among them, are the membrane ``m`` of that lane. The lane then runs as
in any other step, so it can spike and reset from ``v``, and its decayed value is written back with
fresh parity. The changed value is thus carried into the later steps of the window, and the error
is reported once. In the window's last step 0 is written back as usual. A readout lane takes its
class value or count from the same ``v``, and the decision and trigger follow from it. Two changed
bits in one word leave its parity even, so they are not detected and the word is used as read with
no error.

Each compare of one core that finds at least one word with odd parity is one parity error, an event
of cycle ``f``. It adds 1 to PARITY_ERRORS and sets interrupt status ``PARITY``. Several lanes of a
core in one compare count once, while two cores in the same compare or the two compares of a core
with two layers count separately. The record of the window that the step belongs to has its
poisoned bit (61) set, also when the compare is the readout compare of the window's last step. A
parity error does not set the degraded bit (60), and the other fields follow from the values as
read.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests in one cycle
     - Outcome
   * - APB write and a window start
     - The start, decided in ``T0``, sees every register as it was before a write completing in
       ``T0``, and the write takes effect from ``T0 + 1``. A write completing in the pin cycle
       ``T0 - 1`` is seen by the start.
   * - CTRL write clearing PAUSE and a window start
     - Refused when the write completes in ``T0``, because PAUSE was still 1. A write setting
       PAUSE in ``T0`` does not refuse the start. A clear completing in ``T0 - 1`` lets the start
       through.
   * - COMMIT write and a window start
     - A COMMIT completing in ``T0`` is not seen, so it applies to the next accepted start. A
       COMMIT completing in ``T0 - 1`` is taken by this start.
   * - shadow write and a window start
     - A shadow write completing in ``T0`` is not seen by the start, which takes commit pending
       and the shadows as they were, and the write then clears commit pending. A shadow write
       completing in ``T0 - 1`` withdraws the commit before the start, so the start shares the
       newest entry, or is refused when the queue is empty.
   * - two window starts in consecutive cycles
     - The second is decided in ``T0 + 1``. It is refused when the first opened a window,
       because the window is still open, and decided on its own when the first was refused.
   * - ``eos`` and a step boundary
     - ``eos`` that acts in ``T_end(s)`` belongs to step ``s + 1``. If ``s`` was the window's last
       step, that window is already closed. The ``eos`` then applies to a window that a start
       accepted in the same cycle opens, which ends after its step 0, and is ignored otherwise.
   * - ``eos`` and a window start
     - An ``eos`` sampled with the start acts in ``T0`` after the start is decided, and applies
       to the window open in ``T0``, which is the new one if it was accepted (a one-step
       window). An ``eos`` sampled in ``T0`` acts in ``T0 + 1``, inside step 0, and closes the
       new window after step 0 as well.
   * - STATUS read and a window start
     - A read whose first access cycle is ``T0`` returns PAUSED, WINDOW_OPEN, COMMIT_PENDING and
       PQ_USED as they were before the start, and a read whose first access cycle is ``T0 + 1``
       shows the start.
   * - load write and scrub write-back on one row
     - The load write wins, and the pending write-back and the row's event are cancelled.
   * - weight bit change and a table write of its row
     - A bit that changes in the first access cycle of the TBL_CMD, or in a later cycle before
       the command completes, may or may not be overwritten by the write.
   * - pop and push at a full record FIFO
     - The pop completes and the pushed record is dropped.
   * - hit and timer seal of its step
     - The seal holds from ``Tseal(g)``, so the hit is late.
   * - STUCK_STATUS clear and a seal update
     - The clear applies at the first seal update in a later cycle. A clear written in the cycle
       of a timer seal, or of the hit that seals a step, waits for the next step's update.
   * - STUCK_STATUS clear and a channel that reaches STUCK_STEPS in the update applying it
     - The clear wins. The run starts again, the channel is not stuck-masked, STUCK_EVENTS does
       not count and interrupt status ``STUCK`` is not set.
   * - MASK_CFG or RELEASE_STEPS write and a seal update
     - A write completing in the seal cycle of step ``g`` applies from the update of ``g + 1``.
   * - record push that frees a parameter entry and a window start
     - The entry still counts in the push cycle, so a start in that cycle with commit pending and
       four entries is refused. A start in the next cycle finds the place free.
   * - ``m_axis_tready`` held low and a trigger
     - The trigger is issued in ``I`` as if the stream were ready. Backpressure only delays the
       records, or drops them once the FIFO is full, and bit 58 of a record that is sent still
       shows its trigger.

Changes against the architecture
--------------------------------

- Registered timing inputs. ``window_start``, ``window_tag`` and ``eos`` act one cycle after the
  pins carry them, so step 0 starts in the cycle after the pulse. Decided in the pulse's own
  cycle, the start ran from the pins through the tag lookup in the binner into the parameter
  queue allocation in the registers, which did not fit in one 96 MHz cycle after layout.
- Window tag. The tag grew to five bits (hit bits 30:26) and comes from the new ``window_tag``
  input. A one-bit tag cannot tell three live windows apart, which happens with one-step windows
  and HIT_LATENCY above P. The engine keeps no toggle of its own, so a reset of the engine alone
  cannot leave its tag inverted against the front end.
- Start refusals. A start is also refused while init runs, because init is still clearing the
  membranes and the bin bookkeeping, and while its tag is live, because its hits could not be told
  from those of the live window. A full parameter queue refuses only a start that would allocate,
  and a start with no commit pending is refused when the queue is empty, because it has no set to
  share.
- Ingest FIFO. Ingest feeds the conditioner through a 16-entry FIFO, so a seal update drops
  ``hit_ready`` only when the FIFO fills. Every hit of a step is still judged under the masks left
  by the update of the step before, without a gap in intake.
- Sample queues. Each port feeds the lanes through an in-order queue of 1028 entries (132 at
  small size), so a port that seals its steps early does not wait for a port sealed by the
  timer. RELEASE_DELAY must then also cover an earlier window's longer HIT_LATENCY.
- Per-port partial tables. Each pooling lane keeps two partial tables per source port, one per
  GSN parity, so it takes one sample per port per cycle. A step can be released
  ``3 * ChPerPort + 14`` cycles after its last seal token, one cycle after its descriptor is
  queued.
- Seal and release order. ``Tseal(g)`` and ``R(g)`` are never earlier than those of the step
  before, so seals and releases stay in GSN order when a window has a shorter HIT_LATENCY or
  RELEASE_DELAY than the window before it.
- RELEASE_DELAY limit. The 32-entry descriptor queue holds each step from completion to its
  start. Software keeps ``RELEASE_DELAY <= 22 * P`` so that the queue cannot fill with one
  parameter set, and a full queue holds the lanes like a full pool.
- Stall bound. The architecture bounded a pool stall by one step's processing time, but a full
  pool can also hold steps that still wait for their release, and the sample queues must drain
  after it. We bound the run of ``hit_ready`` low instead (``T_hold`` under Overload), and a stall
  shows as a release miss only when it lasts past the held step's release cycle.
- Commit bit. Shadows are taken into a parameter entry only after COMMIT, and a shadow write
  withdraws a pending commit, so a window that starts in the middle of a multi-register update
  never runs on a mixed set. COMMIT checks the shed caps against the STEP_PERIOD of every set in
  flight, so the queue hold bound covers windows of different periods.
- Paused condition. Paused also requires every opened window's record and the end of init, so a
  load cannot change weights under a step that is still waiting in the backlog.
- Parameter entry freeing. An entry is freed only once a newer one exists, so the entry that the
  next uncommitted window would share is never released under it.
- Read wait state. Register reads take one wait state, so the address decode and the read
  multiplexer are in separate cycles at 96 MHz. Writes keep zero wait states.
- Counter latency. Counter events reach the counter bank through registers, so a counter shows an
  event three cycles after it, or two for the window start, record, trigger and step budget
  counters, which share the register of their interrupt status bits.
- Trigger queue. The architecture gives no depth for pending triggers. The queue holds 14, the
  most that the parameter limits allow, and its drop path (TRIG_DROPPED, interrupt status
  ``TRIG_DROP``) is a guard that never acts within the limits.
- Stuck clears. A port keeps clears for at most four pending seal updates, because the
  conditioner can lag its ingest by several seals during a sample stall.
- Masking settings. A port keeps changed MASK_CFG and RELEASE_STEPS settings for at most four
  pending seal updates, for the same reason, so each update uses the settings of its seal cycle.
