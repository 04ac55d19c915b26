Design notes
============

These notes record implementation choices that do not show at the ports, with the figures they
were made on. The behaviour at the ports and registers is in ``doc/interface.rst``.

Memories
--------

Every array sits behind a wrapper in ``rtl/mem``. ``cb_ram_1p`` and ``cb_ram_2p`` map the shapes
below to IHP SG13G2 macros when ``CB_IHP_MACROS`` is defined (the flow sets it) and use a
behavioral model otherwise. ``cb_ram_ff`` builds flip-flops with a combinational read.

.. list-table::
   :header-rows: 1
   :widths: 28 10 22 40

   * - Memory
     - Copies
     - Organization
     - Implementation
   * - synapse memory, cores 0 to 4
     - 5
     - 448 or 320 rows by 144 bits
     - 2 x 1P 512x64 and 1 x 1P 512x16
   * - synapse memory, cores 5 to 7
     - 3
     - 256 rows by 144 bits
     - 2 x 1P 256x64 and 1 x 1P 256x16
   * - event pool
     - 4
     - 1024 by 32
     - 2P 1024x32
   * - occupancy history
     - 4
     - 64 by 64
     - 1P 64x64
   * - partial tables, two per port in each lane
     - 32
     - 64 by 22
     - 2P 64x22
   * - event list and sorted buffer, two each per lane
     - 16
     - 64 by 32
     - 2P 64x32
   * - descriptor queue, step info
     - 1
     - 64 by 100
     - 3 x 2P 64x32 and 1 x 2P 64x22
   * - descriptor queue, descriptors
     - 1
     - 32 by 168, in 64 rows
     - 5 x 2P 64x32 and 1 x 2P 64x22
   * - membranes, neuron parameters, channel tables, release times and group sizes of the
       descriptor queue, parameter queue, FIFOs
     - 
     - small or wide and shallow
     - flip-flops

A core keeps one membrane row per layer it hosts, and no core hosts more than two (layers 1 and
2 in cores 0 to 3, layer 1 and the readout in core 4), so its membrane store holds at most
544 bits (two rows of 16 lanes at 17 bits with parity). The architecture's 816 bits counted a
third row that no core uses.

We moved the pooling lanes' tables into macros. In flip-flops they were 22,765 flip-flops and
2.0 mm² of standard cells per lane, most of it write enables and 64-way read multiplexers. With
eight 64x22 and four 64x32 two-port macros a lane has 3,301 flip-flops, 0.32 mm² of standard cells
and 0.53 mm² of macros, so the four lanes went from 8.0 mm² to 3.4 mm² (standalone synthesis of
one lane at the slow corner). The same tables narrowed to the bits the specification needs would
still take 1.3 mm² per lane at about 67 um² a bit. One 256x32 macro per port was rejected: it is
larger than two 64x22 macros, and its single read port cannot fill one buffer while the flush
reads the other.

The macros have a registered read and no conflict handling, so the lanes were reworked around
them:

- A pile-up is read, registered and written back over three cycles. The two samples ahead are
  forwarded into the sum, so a run of samples to one input adds up as before.
- The radix passes read their source two entries ahead. Buffer read, digit select with offset
  update, and pool write are separate cycles, and the pass still takes one cycle per event, so a
  pass of a dense step takes ``ChPerPort + 3`` cycles.
- Partial hit counts are 14 bits, enough for four channels of 11 bits each.

The occupancy history stays in the 1P 64x64 macro. In flip-flops it synthesized to 0.36 mm² per
port against 0.05 mm² for the macro, and its read-modify-write already spans two seal updates
that are 64 rows apart, so no forwarding is needed. Two 2P 64x32 macros would take twice the
area of the 1P macro for no gain.

The descriptor queue's step info FIFO (64 by 100 bits) and descriptor FIFO (32 by 168 bits)
were flip-flops, about 1.1 mm². They now sit in ten two-port macros, each word split into
32-bit slices with the remainder in a 64x22 macro. From the LEF sizes (64x32 is 702.83 by
74.87 um, 64x22 is 526.03 by 74.87 um) the step info FIFO takes 0.197 mm² and the descriptor FIFO
0.302 mm², 0.50 mm² of macros in all. The FIFO arrays held 11,776 flip-flops (6,400 and 5,376).
The prefetch described below adds 538, so 11,238 flip-flops are removed. The release time and
group size of every entry (1,216 bits) stay in flip-flops, because only the first pending entry
is compared with the clock and that entry moves in steps of a whole group. The standard-cell
area of the queue after the change has not been synthesized.

Each FIFO keeps its head entry in flip-flops, so the macro's registered read is spent before
the entry is needed and push, release and pop keep their cycles:

- The macro reads the entry behind the head in every cycle, at the address that follows the
  head after this cycle's pop, so a pop in the next cycle loads it into the head.
- An entry written into an empty FIFO, or in the cycle its predecessor leaves the head, goes
  straight to the head. A descriptor released in the cycle after its push is therefore valid at
  once.
- The macros do not forward a row written in the cycle it is read. The last written entry is
  kept in flip-flops, and a pop in the next cycle takes that copy.
- The descriptor macro has 64 rows for 32 entries and is addressed with the pointers' wrap
  bit, so a row is rewritten only a full lap after its read.

Timing
------

Every path was reworked for 10.4 ns at the slow corner (1.08 V, 125 C) without a change of the
step time, the trigger latency or any other cycle at the ports, except where noted.

- Hit port. The GSN and duplicate compares run one stage ahead, against every value the open
  step can take next, so the open-step loop only selects registered results. The ingest FIFO
  head is a register. The lowest pending channel is found with a log-depth prefix instead of a
  64-bit borrow chain.
- Pooling lane flush. The path from the ``stage2_*`` registers through the four-port value and
  hit sums, the value saturation, the sort digit and the histogram and hit accumulators took
  about 9 ns after layout. That left no room for the delay cells of hold repair, and the lane's
  second layout missed setup at the slow corner by 0.30 ns on that path. The summed,
  saturated event (input index, value and hits) is now registered in ``stage3_entry_q``. The
  port sums, the saturation compare and the index add lie ahead of that register. The sort
  digit, the histogram select, increment and write, the hit and event count adders and the
  event list write lie behind it. The flush of a step takes one cycle more, ``n + 5`` cycles,
  and the lane pipeline ``3 * ChPerPort + 13`` cycles from the last seal token to the queued
  descriptor. The RELEASE_DELAY minimum keeps its form (see Parameter changes below) and the
  tails of ``T_hold`` grow by one cycle. With the register, pooling lane 0 met both corners
  in its layout of c75c5d1 (see Timing history), under the port constraints of that revision.
- Binner. The radix pass is pipelined as described above. Descriptors with the same release
  time form a group, and only the first pending entry is compared with the clock, which removes
  32 comparators and a population count. The window timer splits its seal schedule over two
  cycles and computes release time, next step end and next last cycle ahead of the boundary.
- Neuron core. The core tracks the layer of its next compare itself. Compare and accumulate use
  one carry-save level and one adder, shared with the recurrent carry. A neuron-table command
  takes the parameter store in the cycle after it is accepted, so it acknowledges one cycle
  later than before. The sequencer holds the step's parameter set on the event bus for the
  whole step, so each core selects the threshold, decay and reset fields of its next compare
  one cycle ahead into its own registers. The set select no longer fans out from one sequencer
  flip-flop into every lane's compare. The decay unit shifts the pass operands down instead of
  selecting them, so the multipliers start from flip-flops. Each lane registers its threshold
  and decay at the compare, so the reset subtraction and the decay unit start from flip-flops.
  The membrane and parameter stores are split into groups of four lanes, and every group has
  its own copies of the slot, recurrence, per-neuron and reset-mode selects. The copies sit in
  separate ``always_ff`` blocks marked ``keep``, because Yosys merges equivalent flip-flops
  otherwise. The multipliers are built at their operand widths (8 by 9 and 16 by 9 bits).
- Synapse memory. The table and scrubber write data are each encoded ahead of the write
  select, because an encoder behind the select missed setup at the check macro by 0.027 ns
  (core slice 0 on 7742fd9). The write select then still followed the table grant, which waits
  for the datapath request and so for ``ev_carry``, and core slice 0 on f9c3583 missed setup by
  0.05 ns from ``ev_carry`` through a chain of fanout buffers to the data macro. A datapath
  access never writes, so the select now uses the table request and busy flag only, which equal
  the grant in every write.
- Registers. The setup cycle registers the decoded select, and a read spends one wait state in
  the read multiplexer. Writes keep zero wait states. The table acknowledge is registered before
  the channel table's fan-in bookkeeping and input copy, which are updated one cycle after it,
  because the acknowledge came from the hit ports through hold delay cells and drove the write
  enables of the whole copy. The next table command samples the copy two cycles after the
  acknowledge at the earliest, so the APB timing did not change. The parameter queue's start
  refusal (``ws_pq_full``) is computed one cycle ahead from the queue's next state and leaves a
  flip-flop. The register storage lives in ``cb_reg_store`` and the register map in
  ``cb_regs_pkg``, so ``cb_regs`` keeps the decode, the read multiplexer and the wiring.
- Window start. ``window_start``, ``window_tag`` and ``eos`` are registered in the window timer,
  so a start is decided and an ``eos`` acts one cycle after the pins (see Port budgets below).
- Noise conditioner. The stuck clears and the masking settings wait for their seal update in
  two instances of one tagged queue (``cb_tagged_queue``), which merges a clear by OR and a
  settings change by replacement.
- Init level. ``init_busy`` reaches every unit, so it is driven from a flip-flop. Each neuron
  core registers its own copy, and the window timer derives its own from the cycle count.
- Event pool read. The pool macro's clock-to-output time is about 7.5 ns at the slow corner,
  so the lane registers the read data (the ``OutReg`` option of ``cb_ram_2p``) and the pool port
  leaves the lane from a flip-flop. An entry now reaches the sequencer two cycles after its read
  instead of one. The merge absorbs the extra cycle with a bypass. A lane whose prefetch buffer
  is empty compares the entry on the port directly in the cycle it lands, and otherwise the
  entry joins the buffer behind the held ones. An entry therefore becomes a merge candidate in
  the same cycle as before, after a pop as well as in a run of wins, and the step time and the
  cycle table of the specification are unchanged. The lane's occupancy count includes the
  landing entry, so the read credit and the three-entry buffer did not change.
- Pool read address. The address leaves the merge through a single multiplexer, which selects
  the head base of the descriptor queue in every idle cycle and the next address register
  otherwise. The descriptor valid drives only the read enable.
- Readout and output. The readout takes the fields of the step's parameter set into registers
  before the decision cycle and holds them through the cycle after it. This is safe because the
  sequencer holds the set index from the step's start, at least 17 cycles ahead, and an entry
  in use never changes. The decision cycle now holds only the pairwise and threshold compares
  of the class values, and spike counts are compared from registers ahead of the row. The
  winner, the rule and the record follow one cycle later from the registered compare bits.
  The trigger queue compares the decision as it arrives instead of copying it into a stage of
  its own, and it takes the arrival cycle from the timer one cycle early. The decision output
  leaves the readout one cycle later than before, and the trigger arrival and the record push
  stay at ``E + 3``.

At the sequencer's pool read ports, logic on both sides of the unit boundary shares one cycle:

- ``pool_rd_data`` enters the merge compare, the winner select and the binned-hit adder. The
  lane drives it from a flip-flop, so only wire delay is spent outside the sequencer.
- ``pool_rd_en`` and ``pool_rd_addr`` are combinational from ``desc_valid`` and ``desc_head``
  in the pop cycle, so the descriptor queue's head read, the sequencer's select and the pool
  macro's address setup share one cycle. Registering them would add a cycle to every step.

Port budgets
~~~~~~~~~~~~

Every partition is timed with ``syn/constraint.sdc``, and both sides of a boundary are timed
against the same times, counted from the clock edge at the flops, one tree latency (0.9 ns) after
the ideal edge. The driver must deliver by 40% of the 10.4 ns period (``port_time``) and the
receiver has the remaining 60%. No data at a boundary changes before 0.1 ns after the edge
(``port_min``). The driver is held to both with the setup and hold uncertainty (0.2 and 0.1 ns)
on top, and the receiver assumes them, so a connection whose two layouts meet their own
constraints meets across the boundary as well. ``make lint`` runs ``syn/crossing.py
connections``, which fails on a connection whose two ends have different times in the SDC and
on a path through a partition without a flip-flop whose output time is not later than its
input time. It finds those paths in a flat elaboration of each wrapper with the memories mapped
to flip-flops.

A path from an input to an output of the same partition has no time left under these budgets.
The ports on such a path are given the time at which the signal crosses them, as a fraction of
the period after the edge, and the driving partition's output delay and the receiving
partition's input delay are both derived from it, so the partitions on the path fit in one
period together. A fourth field gives the earliest change where it is not ``port_min``. An
output driven straight from a flip-flop with a crossing time of 0.2 cannot be held to ``port_min``
at the fast corner, where the partition's own tree is about 0.4 ns shorter than the tree latency:
the delay cells it would need take more of its setup budget than the hold repair allows. Those
ports (``ing_gsn``, ``done_valid``, ``ws_pause``, ``ws_pq_full``) change from 0.4 ns before the
edge, and so does ``cfg_ws_accept``, which follows the last two through the binner in the same
cycle. The receiver repairs hold on them. Such an input can reach an output of the receiver in the
same cycle only where that output changes early as well, as ``cfg_ws_accept`` does. A path from it
to an output held to ``port_min`` needs 0.6 ns at the fast corner and can take no more than its
crossing window at the slow corner, which the conditioner's path from ``ing_gsn`` to ``ing_ready``
could not meet in layout (hold -0.27 ns at the fast corner after global routing). The conditioner
therefore drives its first unsealed step to the ingest as ``ing_take_gsn``, from a flip-flop, and
both sides compare the head's step with it, so ``ing_ready`` follows the seal state alone and a hit
moves when valid and ready are high and its step is ``ing_take_gsn``. The binner's status outputs,
which the registers take into flip-flops at the port, change no earlier than 0.4 ns after the edge,
so that their hold is repaired in the binner, where the crossing time of 0.9 leaves room for delay
cells.
Queues whose head leaves a partition drive it from flip-flops: the record FIFO's ``m_axis_tdata``
and ``m_axis_tvalid``, the lanes' ``done_data`` and ``done_valid``, the sample queues'
``lane_data`` and the descriptor queue's ``desc_backlog``. A head register is loaded at every
edge with the slot that the read pointer will name after the edge, or with the entry written
into that slot at the same edge, so the ports show the same values in every cycle as a
combinational read. With the read multiplexer at the port, its select path from the read
pointer got no hold delay cells (``done_data`` missed hold by 0.09 ns at the fast corner) and
its depth took setup budget (``m_axis_tdata`` -0.07 ns at the slow corner after global routing).
The late ready of each queue only selects between two settled candidates in front of the head
register.
The crossing times are listed per design name, so the core slice, readout and output and the
full block read only the common budget.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Ports (driver to receiver)
     - Crossing time
     - Reason
   * - ``ing_gsn``, ingest to conditioner
     - 0.19
     - The ingest drives it straight from its head register. Its layout on an earlier RTL brought
       it out 1.94 ns after the edge, within the 1.98 ns of the crossing time.
   * - ``ing_ready``, conditioner to ingest
     - 0.4
     - The ingest keeps the common input budget.
   * - ``desc_valid``, ``desc_head``, binner to sequencer
     - 0.4
     - The sequencer keeps its input budget.
   * - ``pool_rd_en``, ``pool_rd_addr``, sequencer to lane
     - 0.6
     - Combinational in the sequencer from the descriptor head, see above.
   * - ``lane_data`` to ``in_data``, binner to lane
     - 0.3
     - Start of the lane handshake, from binner flip-flops.
   * - ``in_ready`` to ``lane_ready``, lane to binner
     - 0.45
     - The lane's ready depends on the sample it is offered.
   * - ``lane_valid`` to ``in_valid``, binner to lane
     - 0.7
     - The binner's valid depends on the lane's ready.
   * - ``done_valid``, lane to binner
     - 0.2
     - Driven from a lane flip-flop.
   * - ``done_ready``, binner to lane
     - 0.7
     - Depends on the lanes' ``done_valid``.
   * - ``pool_stall`` to ``lane_stall``, lane to binner
     - 0.6
     - The binner passes it on to its own ``pool_stall`` in the same cycle.
   * - ``win_opened``, ``win_refused``, ``release_miss``, ``pool_stall``, binner to registers
     - 0.9
     - The registers take the status bits into flip-flops at the port.
   * - ``ws_pause``, ``ws_pq_full``, registers to binner
     - 0.2
     - Driven from register flip-flops.
   * - ``cfg_ws_accept``, binner to registers
     - 0.45
     - The window start decision begins at the binner's input registers, and the parameter
       queue's allocation behind it takes the larger part of the cycle, see below.

``cfg_ws_refuse`` is read only by the assertions in the registers, and ``cfg_paused``, which the
registers derive from ``window_open`` in the same cycle, only by the assertions of the other
partitions. Neither has a receiver after synthesis, and both cross at 0.9.

The pop path runs through three partitions. The binner has 40% of the period, less the
uncertainty, to bring the descriptor head out, the sequencer has 20% for the pop select, and the
lane has 40% from its port to the pool macro's address and enable pins.

An earlier version of ``syn/port_paths.tcl`` listed every input-to-output pair of a synthesized
partition and the worst slack between each port and the flip-flops and macros. The slacks below
come from the flow's synthesis netlists, at the slow corner for setup and the fast corner for
hold, without wires, so they only indicate what a layout will see. The binner's figures after the
change come from the netlist with the window timer's new tag lookup (see below). They were taken
with the earlier budgets, in which an output kept 60% of the period and changed from 0.7 ns.

.. list-table::
   :header-rows: 1
   :widths: 14 24 24 13 13 12

   * - Partition
     - Input
     - Output
     - Setup before
     - Setup after
     - Hold
   * - binner
     - ``window_tag``
     - ``cfg_ws_accept``
     - -1.966 ns
     - -0.099 ns
     - +1.228 ns
   * - binner
     - ``window_tag``
     - ``win_refused``, ``win_opened``, ``cfg_ws_refuse``
     - -2.257 ns
     - +1.275 ns
     - +1.219 ns
   * - binner
     - ``window_start``, ``cfg_ws_pause``, ``cfg_ws_pq_full``
     - the same four outputs
     - -0.248 ns
     - +1.351 ns
     - +0.604 ns
   * - binner
     - ``done_valid``
     - ``done_ready``, ``release_miss``
     - -0.110 ns
     - +2.944 ns
     - +1.064 ns
   * - binner
     - ``lane_ready``
     - ``lane_valid``
     - +0.687 ns
     - +1.183 ns
     - +0.676 ns
   * - binner
     - ``lane_stall``
     - ``pool_stall``
     - +1.529 ns
     - +2.569 ns
     - +0.559 ns
   * - lane
     - ``in_data``
     - ``in_ready``
     - +1.391 ns
     - +0.871 ns
     - +0.636 ns

The path from ``window_tag`` to ``cfg_ws_accept`` was the tightest while the pins drove the start
decision in their own cycle. ``window_tag`` is a block input and kept the 40% budget. The window timer first looked the tag up and then compared that tag's last
GSN with the seal pointer, which took 3.85 ns in the binner's netlist. It now compares every tag
ahead of the lookup, so the tag only selects one bit of a vector computed from registers on its way
to the accept, and with the crossing times in place the binner's slack to the 0.75 crossing went
from -0.41 ns to -0.10 ns in synthesis. Most of what is left is the synthesis buffer tree behind the
accept, which the layout flow removes and rebuilds. The parameter queue takes 2.73 ns with setup
from ``ws_accept`` in the registers' netlist, 0.33 ns more than the 2.4 ns that the crossing leaves
it, and ``make crossing`` on the layouts found the pair 1.23 ns too long (the binner brought
``cfg_ws_accept`` out at 7.99 ns, and the registers needed 3.64 ns behind their port).
In the binner's layout the subtraction from the seal pointer behind that vector still left
``cfg_ws_accept`` 0.84 ns short after the repair that follows global routing, so the end flags are
now computed one cycle ahead from the next seal pointer and tag table and registered.

The window timer therefore registers ``window_start``, ``window_tag`` and ``eos`` and acts on
them one cycle later. The decision now starts at those registers and the tag lookup's vector, the
only late inputs left are ``ws_pause`` and ``ws_pq_full``, and the registers drive both from
flip-flops (the refusal is computed one cycle ahead from the queue's next state). The binner
must bring ``cfg_ws_accept`` out by 45% of the period and the registers have the remaining 55%
for the allocation and the entry counts. A registered ``eos`` also takes the pin off the path
into the step boundary, on which the binner's second layout missed setup.

The ingest drives ``ing_gsn`` from a flip-flop. ``make crossing`` on an earlier ingest layout
gave its latest bit at 1.94 ns (``ing_gsn[3]``), later than the 1.56 ns of the first crossing
time of 0.15, which was therefore moved to 0.19. The registers take the status bits from the
binner into flip-flops at their port, within the 0.84 ns that the crossing time of 0.9 leaves.
Both are now constraints of the driving and receiving layouts.

Crossing paths after layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each layout is timed against its own port budgets. Because the budgets of the two sides agree,
a connection between two layouts that meet their constraints meets as well, but only for the
parasitics and trees that each layout assumed. ``make crossing`` joins the finished layouts at
every connection between two partitions and times each from the layouts of both sides.

.. code-block:: sh

   make crossing LAYOUTS="lane=<flow work directory> binner=<flow work directory> ..."

The partition keys are those of ``syn/units.txt``, and the results are written to
``$(BUILD)/crossing``. The check has three steps: ``syn/crossing.py connections`` derives the
connection list from the RTL, ``syn/port_paths.tcl`` takes the port figures of each layout in
its own OpenSTA run, and ``syn/crossing.py report`` joins them.

The connection list is derived on every run, so a change of the top level or a wrapper cannot
drop a connection unseen. Yosys reads the top level and the wrappers with ``read_slang``
and keeps the hierarchy. The partition units of the top level are blackboxed after elaboration,
because ``read_slang`` cannot blackbox a module with interface ports, and the wiring between them
(``cb_snn``, ``cb_hit_port``, ``cb_time_binner``) is flattened. Every net of the top level then
runs from one unit port to others. In each wrapper a unit port is matched to the flat port that
shares its bits, so ``cfg.pq`` of the registers becomes ``cfg_pq``. A unit output that only
repeats another output takes that one's flat port, which is how the binner's ``stat.backlog``
(assigned from ``desc.backlog``) reaches ``desc_backlog``. Arrays are laid out at index 0 and
stand for every index, so there is one record per driver partition and port and receiver
partition and port.

.. list-table::
   :header-rows: 1
   :widths: 14 62 24

   * - Record
     - Meaning
     - In the report
   * - ``connection``
     - A flat output of one partition drives a flat input of another.
     - timed
   * - ``pin``
     - A flat port is wired to a pin of the block (hit ports, APB, AXI4-Stream, trigger,
       window control, ``clk``, ``rst_n``).
     - counted only, each layout meets the SDC there
   * - ``unused``
     - The receiving wrapper ties the unit port off, and nothing inside the unit reads it.
     - counted only
   * - ``unmatched``
     - A flat input is driven by a unit port that no wrapper brings out.
     - not timed, the check fails

The derivation stops with an error when a flat port is on no connection and no pin (a port that
is tied or unloaded at the top level included), when a flat port reaches no unit port, when a
wrapper ties off a unit input that the unit reads, when the top level holds logic between the
units, or when a net of the top level has two drivers. It also reads the crossing list of
``syn/constraint.sdc``. Every port in that list must be on a connection, in the direction given,
and the two ends of a connection must have the same crossing time where both are listed.

The list has 157 connections, 40 pins, 21 unused and no unmatched records at full size, and
the 27 crossing ports of the SDC lie on the 19 connections of the crossing table. Core slice 4
drives the readout row (``ro_valid``, ``ro_v``, ``ro_spike``) into the readout, and its synapse
store is shallower than core 0's, so it is a partition of its own (``rocore``) with a wrapper
that brings the row out. ``syn/units.txt`` lists it ahead of the other cores, and an instance
belongs to the first line that matches it. The unused records are configuration and timer
members that wrappers tie off, for example ``cfg.glob`` in the binner and the timer's GSN fields
in the trigger unit.

Every partition named in ``LAYOUTS`` is timed from its final netlist (``6_final.v``) and
extracted parasitics (``6_final.spef``), with this revision's ``syn/constraint.sdc`` and
propagated clocks. The flow extracts one parasitic corner, and we read it for both corners, as the
flow does. ``syn/sta_load.tcl`` loads synthesized and laid-out netlists alike and propagates the
clocks when ``SPEF`` is set. ``PORT_DELAYS`` adds maximum port delays as pairs of port and
crossing fraction, set like the SDC's crossing times, so a layout can also be timed against the
crossing time that the other side of a port is held to (``PORT_DELAYS_<key>`` in
``make crossing``).

The final netlist leaves out the physical-only cells, and with them the antenna diodes, which
stay on their nets in the SPEF. The router can run a net through a diode pin on its way to
the sinks, and OpenSTA cuts the RC tree at a node that the netlist does not have, so the pins
behind it lose their wire and the driver most of its load. ``syn/sta_load.tcl`` therefore puts
every diode of the SPEF back on its net as an ``sg13g2_antennanp`` before the SPEF is read. It
stops with an error on any other SPEF instance that the netlist lacks and on a net that is still
only partly annotated.

On core slice 0 of 7742fd9 the check put back 151 diodes, the number in the flow's cell report,
and its four worst slacks equal the flow's ``6_corner_slack.rpt`` (setup -0.027 ns and hold
+0.575 ns slow, setup +3.051 ns and hold +0.104 ns fast). Without the diodes, nine drivers were
partly annotated and the worst hold at the slow corner was +0.571 ns, from ``tbl_wdata[17]`` to
the data input of an SRAM. The port's input buffer drives a net that runs through a diode to the
write data multiplexer, and only 0.016 pF of its 0.062 pF was left, so the buffer and the
multiplexer came out 0.30 ns faster than with the diode (+0.870 ns). The difference on 18ece7a
(+0.13 ns against the flow's +0.55 ns at an SRAM data pin behind ``tbl_wdata``) has the same
form, and that layout was not timed again.

For every connected bus ``syn/port_paths.tcl`` writes the worst bit of these figures, at the slow
and at the fast corner:

- At an output, the latest and earliest arrival from flip-flops, macros and the inputs that are
  not on a connection.
- At an input, the latest and earliest arrival that still meet every setup and hold check behind
  the port, at flip-flops, macros and the outputs that are not on a connection. The arrival is
  taken at the SDC's external delay, ahead of the ``sg13g2_buf_2`` driving cell.
- From every connected input to every connected output, the longest and shortest delay through
  the partition.

Times count from the clock edge at the partition's clock port and include the partition's own
clock tree. We assume that the block's tree brings the edge to every partition's clock port at
the same time, so any skew between two partitions adds directly to their margins. The setup
slack of a connection is the receiver's latest allowed arrival less the driver's latest arrival,
and the hold slack is the driver's earliest arrival less the receiver's earliest allowed arrival,
both at each corner. The uncertainty (0.2 ns for setup, 0.1 ns for hold) is counted once, on the
receiver's side. Each side of a bus takes its own worst bit, which may not be the same bit, so
the slack is a lower bound. The delay of the driving cell is counted on top of the driver's output
stage into its 0.01 pF load and stands in for the wire between the partitions, which neither SPEF
contains.

A path that runs through a partition from one connection to another in the same cycle is followed
into the next partition with its longest and shortest delay, instead of stopping at the SDC's
port delay. The handshake from the binner's ``lane_data`` through the lane's ``in_ready`` and the
binner's ``lane_valid`` to the lane's flip-flops is therefore checked as one path, and so is the
descriptor head through the sequencer to the pool read of the lanes. The report marks slacks that
came through such a path with ``*`` and stops with an error on a loop through several partitions.
Where such a path goes back through an input that several partitions drive (``tbl_ack`` of the
registers), the latest and earliest of their arrivals are taken.

The report lists every connection with its crossing time from the SDC and its four slacks, and
then every partition pair with its number of connections and its worst setup and hold slack and
the bus that gives them. ``make crossing`` fails with ``crossing check FAILED`` on a negative
slack, on a partition of the connection list that was not given, has no single ``6_final.spef``
with its ``6_final.v`` under ``results/`` or whose run failed, on an unmatched record, and on a
line of the connection list or of a figure file that it cannot read. A connection with no path
on one side at either corner (an input that nothing reads, such as ``ws_refuse`` in the
registers) is listed and counted as having no timing path. The check passes only when every other
connection fits.

We ran the derivation at both sizes, and on copies of the RTL and the SDC with a top-level
assignment removed, a wrapper assignment removed, a gate at the top level, a crossing time changed
on one side, a crossing time on a pin and a tied-off input read by its unit. It stopped with an
error on each. We ran ``syn/port_paths.tcl`` on two hand-written netlists of IHP cells with
``syn/constraint.sdc``, one with a small SPEF, and checked several of its figures by hand. On a
hand-written SPEF with a net through a diode pin, the check gives the same slacks with and without
the diode in the netlist, with and without a name map, and it stops with an error on a missing
instance that is no diode and on a net cut in the SPEF itself.
We ran ``make crossing`` on generated netlists with the real port lists of the registers, the
binner front end, lane 0 and the sequencer (up to 25,000 cells and 3,479 port bits, 35 s for the
registers). The report fails, as it should, on hand-made figure files with a negative slack, a
partition not given, a missing or incomplete figure file, a line it cannot read, a driver that no
layout carries, two periods and a loop through two partitions, and it passes when every connection
fits.

The figures below were taken with the earlier version of the check, which timed only the 19 pairs
of the crossing table, setup at the slow corner and hold at the fast corner, and left only the
crossing ports out of a port's own figure.

The worst slacks of our runs equal those of the flow's final report (``6_corner_slack.rpt``) for
both layouts that had finished, readout and output (setup +0.615 ns slow, hold +0.000 ns fast) and
the first run of pooling lane 0 on 02789ce (setup +0.243 ns slow, hold -0.071 ns fast). Its second
run, with hold repaired to a 0.45 ns margin at the clock tree stage, will give other figures.
Readout and output has no crossing port. Every pair of the lane has its partner in the binner front
end or the sequencer, so no pair was timed yet. The lane's own figures are below, in ns after the
edge at its clock port. For an input the required time is given in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 18 26 30 26

   * - Lane port
     - Pair
     - Latest, slow
     - Earliest, fast
   * - ``pool_rd_en``
     - sequencer to lane
     - 10.056 (0.344)
     - 0.461
   * - ``pool_rd_addr``
     - sequencer to lane
     - 10.393 (0.007)
     - 0.500
   * - ``in_data``
     - binner to lane
     - 6.066 (4.334)
     - 0.429
   * - ``in_valid``
     - binner to lane
     - 8.701 (1.699)
     - 0.252
   * - ``done_ready``
     - binner to lane
     - 10.092 (0.308)
     - 0.369
   * - ``in_ready``
     - lane to binner
     - 2.777
     - 0.999
   * - ``done_valid``
     - lane to binner
     - 2.167
     - 0.840
   * - ``pool_stall``
     - lane to binner
     - 6.138
     - 1.173

The pool read address needs almost none of the period on the lane's side. Its path to the pool
macro takes 1.26 ns, including a 0.61 ns hold buffer at the port, but the macro's clock arrives
0.91 ns after the edge and its library gives the address a setup time of -0.54 ns at the slow
corner. The path from ``in_data`` to ``in_ready`` takes 1.117 ns at the slow corner and at least
0.273 ns at the fast corner, on top of the binner's arrival at ``lane_data``. On the layouts of
the sequencer, hit ingest 0 and the lane's second run, ``ing_gsn`` leaves the ingest 1.94 ns
after the edge, and the sequencer brings ``pool_rd_en`` out by 3.90 ns and ``pool_rd_addr`` by
4.52 ns, against the 6.24 ns of their crossing time. Every pair still lacks one side, because the
binner front end, the registers and the noise conditioner have no finished layout, so
``make crossing`` fails and ``window_tag`` to ``cfg_ws_accept`` and the registers' status bits
are not timed after layout.

We also ran ``syn/port_paths.tcl`` by hand on the flow's synthesized netlists of the binner front
end and the registers, which have ideal clocks with the 0.9 ns latency, and paired them with the
lane's layout. ``cfg_ws_accept`` arrives at 8.599 ns and the registers allow ``ws_accept`` until
8.366 ns, so that pair misses setup by 0.233 ns. Every other pair among the three fits, with at
least +1.992 ns for setup and +0.062 ns for hold, and ``ws_refuse`` has no load in the registers.

Sample queues ahead of the pooling lanes
----------------------------------------

A lane flushes a step only once every port has sealed it, and it keeps two partial tables per
port. A port whose hits seal its steps early therefore had to wait whenever another port was
sealed two steps back by the timer. We remove that wait by giving every port a sample queue in
front of the crossbar. The queue takes the port's samples and seal tokens in order, one per
cycle, and hands them to the crossbar in the same order. The lanes, the crossbar routing and the
partial tables stay as they are, so the pile-up sums, the input order of the event list, the
radix sort and the records do not change. The release schedule keeps its form, but
RELEASE_DELAY must now also cover the longer HIT_LATENCY of an earlier window, as explained
under Parameter changes below.

Structure
~~~~~~~~~

Each queue is one 2P 1024x32 macro behind a head of four flip-flop entries. The head replaces
the crossbar's two-entry input buffer and feeds its routing directly.

- An entry is written into the head when the macro is empty, no macro read is in flight and the
  head has a free entry, counting the entries it holds at the start of the cycle. An idle queue
  therefore adds no cycle, so the lanes still take a seal token one cycle after it reaches the
  binner and the lane pipeline's part of the RELEASE_DELAY minimum is unchanged.
- Otherwise the entry is written to the macro. The head reads the macro whenever it has an
  entry free after counting the reads in flight, so a full head streams one entry per cycle.
- The ready towards the conditioner is a flip-flop set from the next row count, so a full queue
  holds 1028 entries (132 at small size). A push is never accepted while all 1024 rows are used,
  even when a row is read in the same cycle, because the macro has no conflict handling and that
  write would hit the row being read.

An entry is 32 bits:

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Use
   * - 31
     - kind
     - sample or seal token
   * - 30:27
     - GSN bits 3:0
     - checked against the head's step count
   * - 26:19
     - input index
     - sample only
   * - 18:11
     - value
     - sample only
   * - 10:0
     - hits
     - hit count of a sample, masked count of a seal token

The head rebuilds the 16-bit GSN from its own step count, which starts at 0 after reset and
steps on every seal token it hands over, because every port seals each GSN exactly once and in
order. The pop follows the lanes' ready late in the cycle, so it only sets a flag, and the count
steps in the next cycle from a second register that holds the count plus one. In that cycle the
head takes its GSN from the second register. Eleven bits of hits are enough, because hits of step ``g`` are accepted only from
``T_start(g)`` to ``Tseal(g) - 1``, which spans at most 2046 cycles (``Tseal(g)`` is shown
below to be at most ``T_end(g) + 1023``).

Depth
~~~~~

We size the queue for the longest wait that the specification allows outside overload stage 3
and a full descriptor queue. Let ``F(s)`` be the cycle in which the last lane frees its partial
tables of step ``s``. The head sample of the next step in those tables is taken one cycle later.

- ``Tseal(s) <= T_end(s) + 1023`` for every step, because ``Tseal(s)`` is either
  ``T_end(s) + HIT_LATENCY`` of its own window or ``Tseal(s - 1)``, which is bounded the same way
  and ends earlier. This holds across window boundaries, for stragglers of the previous window
  and when HIT_LATENCY or STEP_PERIOD change between windows.
- The last seal token of ``s`` reaches the binner within ``ChPerPort + 8`` cycles of the timer
  seal, plus three cycles and the port's samples of every earlier step that the same timer seal
  covers, while the port's ingest FIFO holds no hit of ``s`` at the seal. The lane takes it one
  cycle later, starts the flush a cycle after that and frees the tables within
  ``ChPerPort + 4`` cycles, by ``Tseal(s) + 2 * ChPerPort + 14`` for the first step of a timer
  seal. We keep ``Δ = 2 * ChPerPort + 24``, which leaves 10 cycles for hits that still wait in
  the FIFO. Each further
  step of the same seal adds at most ``ChPerPort + 3`` cycles at the port and ends at least 72
  cycles later, so ``Δ`` holds per step when it is counted from ``T_end(s) + 1023``.
- A busy lane spends at most ``ChPerPort + 5`` cycles (69) per step in its flush and fewer in
  each sort pass, and the queue refills the tables of ``s + 2`` while the flush of ``s + 1`` runs.
  Every step lasts at least 72 cycles, so a chain of waits for earlier flushes or list buffers
  that starts at step ``j`` ends before ``T_end(j) + 1023 + Δ + 69 * (s - j)``, which is below
  ``T_end(s) + 1023 + Δ``. The same bound covers the lagging port's own entries of ``s``,
  because they wait only for ``F(s - 2)``.

So ``F(s) <= T_end(s) + 1023 + Δ``. A port seals step ``h`` at the earliest with a hit of
``h + 1``, accepted from ``T_end(h)``, so no entry of ``h`` enters the queue before ``T_end(h)``.
While the oldest queued step ``g`` waits for ``F(g - 2)``, the queue can only hold steps ``g`` to
``h`` with ``72 * (h - g + 2) <= 1023 + Δ``. Once the tables are free, step ``g`` leaves at one
entry per cycle, which is at least as fast as the conditioner fills the queue, so the count does
not grow while it drains. With ``ChPerPort`` samples and one seal token per step, the queue
holds at most ``N * (ChPerPort + 1)`` entries, where ``N = floor((1023 + Δ) / 72) - 1``.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 20 40

   * - Size
     - Δ
     - N
     - Entries
     - Queue
   * - full
     - 152
     - 15
     - 975
     - 2P 1024x32 and 4 head entries
   * - small
     - 40
     - 13
     - 117
     - 128 rows, behavioral model, and 4 head entries

With its two partial tables a port has room for 17 steps at full size, which is
``ceil(1023 / 72) + 2``. The count of 15 steps holds for any ``Δ`` up to 200, so the lane may
free its tables 48 cycles later than derived before the depth is short, and 53 entries stay
unused at the peak. An empty step costs one entry, so several steps sealed at once add only
their seal tokens, which the count above already includes. The count holds outside a queue hold
(see Overload below) for any RELEASE_DELAY, because it uses only ``HIT_LATENCY <= 1023`` and
``P >= 72``.

Reset
~~~~~

The synchronous reset clears the pointers, the row count, the head's valid entries, its step
count and the read in flight. The macro read enable is gated with ``rst_n``, and a read issued in
the cycle before the reset returns its data in the reset cycle, where the cleared in-flight flag
discards it. A one-cycle reset therefore cannot hand a stale row to the lanes. The macro itself
is not cleared, because after reset no row is read before it has been written.

Parameter changes
~~~~~~~~~~~~~~~~~

The queue has no parameters of its own and needs no drain when HIT_LATENCY or P change, but the
release schedule is affected. Before the queues, a port that ran ahead was held at ``hit_ready`` and
the lanes never carried more work than their two tables. With the queues, a window with HIT_LATENCY
1023 and one early port leaves up to 15 dense steps queued when it ends. If the next window has a
lower HIT_LATENCY, the timer seals the old window's last step together with the first steps of the
new one, and the lane then works through the backlog at up to ``ChPerPort + 5`` cycles per step
while each step lasts at least 72. Two dense steps sealed by one timer event fail the same way
without any queue. We considered holding a port whose queue runs further ahead than the next
window's RELEASE_DELAY covers, but that brings back the wait that the queue removes and still misses
the second case. The specification therefore takes the minimum RELEASE_DELAY from ``HL_eff``, the
largest HIT_LATENCY of the window and of the earlier windows less three cycles for each step in
between. The credit was set at three rather than four cycles per step to keep a cycle of margin
against the handoffs between the flush and the sort passes. With the registered flush sum a dense
flush takes 69 cycles, so a lane gains exactly three cycles per 72-cycle step and the credit has no
margin per step left. The margin is now the 11 cycles that the minimum leaves above the first step
of a timer seal, which the specification carries over to every later step of the seal. The
reference model checks the rule, and when it is broken every hit still ends exactly once and each
late step is counted in RELEASE_MISS.

Overload
~~~~~~~~

Only a lane held by overload stage 3 or a full descriptor queue fills a queue. We define the
queue hold by the queue's own state: it starts in the first cycle in which a lane stalls its
pool or the descriptor queue is full, and it ends in the first later cycle in which the queue is
empty while neither holds. POOL_STALL stops counting when the held step's high pass starts, but
the queue stays full through that pass, the low pass of the step two after it and the flush of
the step four after it, about 200 cycles, so a hold defined by POOL_STALL would end too early
for the checker. A full queue drops its ready, the conditioner holds its sample, the ingest FIFO
fills and ``hit_ready`` falls, as with the crossbar buffer before, but up to 15 steps later.
Nothing is dropped. Once the lane takes the head entry, the head reads the next entry from the
macro a cycle later, which frees a row, and the registered ready rises in the cycle after that.
The restart therefore takes two cycles more than the crossbar buffer did, and the specification
counts them in the tail of ``T_hold``. The table wait goes away, and the ``hit_ready`` bounds
become:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Longest run of ``hit_ready`` low
   * - no pool stall and no full descriptor queue
     - ``T_ready``, unchanged
   * - queue hold at full size, one parameter set with RELEASE_DELAY from its minimum up to
       ``22 * P``
     - 274
   * - queue hold at full size, any other case that COMMIT accepts
     - ``T_hold`` of the specification, at most 2675 (RELEASE_DELAY 4095 followed by steps of
       ``P = 72``)
   * - queue hold at small size
     - 52 for any traffic

We count a run from the step ``G`` whose flush holds the port's conditioner, not from the held
step. Earlier forms of ``T_hold`` counted from the held step and let the first step that the queue
passed on free the rest of the flush, so a port whose queued steps carry little more than their
seal tokens then had no bound. The queue can only be full while ``G - 15`` is still in it, so the
run ends with the step that gives ``G - 21`` its room, ``G - 37``, whatever the queued steps hold.
From the end of ``G - 37`` the lanes, the queue and the conditioner need a tail of at most
``4 * ChPerPort + 18`` cycles, counted stage by stage in the Overload section of the
specification.

The end of ``G - 37`` is bounded there by induction over the steps, which shows that every step
is released and complete within ``W_eff`` cycles of its ``T_end``. ``W_eff`` is the largest
RELEASE_DELAY of the windows involved or the RELEASE_DELAY minimum of their largest HIT_LATENCY,
whichever is larger. The bound takes no release on schedule and no count of the queued steps, so
it also holds after a drop of RELEASE_DELAY, with release misses and below the minimum. It needs
every shed step to be shorter than the shortest STEP_PERIOD in use, that is ``18 + caps`` below
that period for the caps of every window. COMMIT refuses any set whose cost reaches the period of
a set still allocated, or whose period a set still allocated reaches, so every accepted
combination gives it.
With one parameter set and ``RELEASE_DELAY <= 22 * P`` a run lasts at most the tail and the hold
causes no release miss. At small size the pool never fills, only a full descriptor queue holds
the lanes, and the bound reduces to a tail of ``4 * ChPerPort + 20`` cycles.

The top-level test ``hold_drop_late_end`` places the end of ``G - 37`` as late as a drop allows
and checks that port 0's longest run ends within the tail after it. The binner unit testbench
checks the two-cycle restart (``queue_full_pool_stall``).

The reference model's pool rule still holds. A step's ``n`` events enter the pool no earlier than
``2n`` cycles after its last port seal, because the queue adds no cycle on the path of the last
seal token and can only delay a flush. Port seals no longer move with another port's timer seal
outside a queue hold, so the model's other predictions are not affected either, as long as
RELEASE_DELAY keeps the ``HL_eff`` minimum and the descriptor queue cannot fill. The model
counts each step in the descriptor queue from its last port seal to its start and treats a
count of 32 like a pool that can fill.

Area
~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Item
     - Before
     - With queues
   * - intake macros
     - none
     - 4 x 2P 1024x32, 1.06 mm²
   * - intake flip-flops per port
     - about 100 (two 49-bit entries)
     - about 185 (four 32-bit entries, pointers, row count, step count)
   * - binner macros in total
     - 3.16 mm² (lanes 2.10, pools 1.06)
     - 4.21 mm²

The 1024x32 macro is the smallest two-port shape that holds 975 entries. Two 512x32 or two
1024x16 macros would take 0.30 and 0.31 mm² against 0.26 mm². We rejected these alternatives:

- Partial table rings indexed by step. Every lane would need 17 tables per port, about 4.9 mm²
  of macros and 17,000 touched flip-flops for the four lanes, because a table keeps 64 entries
  per port and step where the queue keeps only the samples.
- A queue per port in each lane. One port can map all its channels into one lane, so each of
  the 16 queues needs the full depth, about 4.2 mm².
- Seal tokens in a separate flip-flop queue. It would free 15 rows but not a smaller macro, and
  one in-order queue is simpler to check.

Pipeline and files
~~~~~~~~~~~~~~~~~~

Ports share no new resource. Each queue has its own macro, and the ports still meet only where
they met before, at the seal token that every lane must take in one cycle and at the flush that
reads all tables of one step. Per port the intake runs as follows:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - ``c``
     - The conditioner presents a sample and the queue takes it when rows are free. It goes
       into the head when the macro is empty and no read is in flight, and into the macro
       otherwise. In the same cycle the head may issue a read of the oldest row.
   * - ``c + 1``
     - A bypassed sample is at the crossbar. A macro read returns its data (about 7.5 ns clock
       to output at the slow corner), which is written into the reserved head entry with no
       logic in between, and into the output copy of the head through one multiplexer when the
       head was empty.
   * - ``c + 2``
     - The read entry is at the crossbar. The crossbar routes a sample to its lane and a seal
       token to all lanes as before, and the lane starts its three-cycle pile-up.

Files:

- ``rtl/bin/cb_sample_queue.sv`` holds the macro, the head, the bypass and the step count.
- ``rtl/bin/cb_bin_front.sv`` places one queue per port between the conditioner's stream and
  the crossbar.
- ``rtl/bin/cb_xbar.sv`` drops its input buffer and routes the head of each queue.
- ``rtl/bin/cb_bin_pkg.sv`` gets the entry type, the head depth and the macro rows per size.
- ``rtl/sva/cb_bin_queue_chk.sv`` asserts that no row is written and read in one cycle, that the
  queue never takes an entry while full, that entries leave in order and exactly once against a
  mirror queue, that the stored GSN bits match the step count, that the hits of an entry are
  below 2048, and that no macro read returns into the head in the first cycle after reset.
- ``rtl/sva/cb_binner_chk.sv`` drops the table wait assertion. It tracks the queue hold per port
  and asserts that the binner takes every sample outside a hold and that a queue outside a hold
  stays within ``N * (ChPerPort + 1)`` entries.

``cb_pool_lane``, the conditioner, the window timer, the descriptor queue and ``cb_ram_2p`` keep
their code. The 1024x32 mapping already exists for the event pools, and the 128x32 queue of the
small size uses the behavioral model.

Open points:

- ``T_hold`` is not bounded after a drop to a shorter STEP_PERIOD when a window's caps give
  ``18 + caps`` at or above the shortest period in use. Its shed steps can then fall behind the
  shorter steps that follow.
- The statement that the conditioners and lanes keep pace with the bounds on the step ends is
  argued from the stage lengths, not proved cycle by cycle.
- The three-cycle credit per step in ``HL_eff`` is derived from the stage lengths. Its margin is
  11 cycles in all and none per step. We measured the seal token, flush and descriptor cycles
  in simulation at both sizes for the credit tests' traffic (a port's last hit one cycle before
  its timer seal, up to three steps per seal), and they match ``4 * ChPerPort + 21 + j *
  (ChPerPort + 5)`` exactly. The conditioner starts a seal only after its hit pipeline has
  drained and the FIFO holds no hit of the step, which the earlier count of ``ChPerPort + 6``
  left out. A port whose FIFO still holds more than 10 hits of the step at its timer seal would
  queue the step after the minimum releases it. This follows from the RTL and has not been run.
- The depth count of 975 entries is not reached outside a hold. The release of the partial
  tables bounds the peak at 933 entries (``doc/verification.rst``), and the binner unit test
  ``queue_late_ports_peak`` reaches 922 with ports that seal at their latest. The top-level
  ``lane_hold_*`` tests run 8 dense steps.

Layout
------

The block is laid out in partitions, one flow run each. Every partition has a flat-port wrapper
``syn/cb_<unit>_flat.sv``, which is also the unit's lint top in ``make lint``, and a
configuration ``syn/config_<key>.mk``. The keys and instance paths are listed once in
``syn/units.txt``, which ``make pnr``, ``make sta`` and ``make area`` all read. Where a unit
appears more than once, index 0 is laid out.

.. list-table::
   :header-rows: 1

   * - Key
     - Contents
     - Cells after flow synthesis
     - Cells at floorplan
     - Cell area at floorplan
     - Core
   * - ingest
     - hit ingest of port 0
     - 6,831
     - 7,952
     - 0.185 mm²
     - 630 µm square
   * - cond
     - noise conditioner of port 0 with its history macro
     - 110,795
     - 59,377
     - 0.942 mm²
     - 1,420 µm square
   * - binner
     - binner front end with its 14 macros
     - 33,215
     - 31,094
     - 0.552 mm²
     - 1,640 by 1,765 µm
   * - lane
     - pooling lane 0 with its 13 macros
     -
     -
     -
     - 1,640 by 1,080 µm
   * - seq
     - step sequencer
     -
     -
     -
     - 500 µm square
   * - core
     - core slice 0 with its three macros
     -
     -
     -
     - 1,460 by 1,400 µm
   * - out
     - readout, trigger and record output
     - 19,657
     - 18,381
     - 0.256 mm²
     - 740 µm square
   * - regs
     - registers
     - 34,770
     - 30,358
     - 0.562 mm²
     - 1,100 µm square

The hit port is split at the interface between ingest and conditioner, and the binner at its
pooling lanes. The figures come from the flow's synthesis and floorplan steps of
``make pnr-<key>``. The lane, sequencer and core slice were not synthesized again for this
table. The cell counts after synthesis include the synthesis buffers, which the flow removes
before placement (59,000 of the conditioner's cells). The cell area at floorplan is taken after
buffer removal and tie insertion, without macros.

``cb_bin_front`` holds the window timer, the sample queues, the crossbar, the descriptor queue
and the binner's status outputs, and ``cb_time_binner`` only connects it to the four lanes. The
binner partition lays out ``u_binner.u_front``, and ``syn/cb_binner_flat.sv`` only maps its
interfaces to flat ports, so the partition holds the same netlist as the product.

The binner's 14 macros (four 1024x32 for the sample queues, eight 64x32 and two 64x22 for the
descriptor queue) take 1.56 mm². ``syn/macros_binner.tcl`` places them in two equal columns at the
left and right core edges. Each column holds, from the bottom, a sample queue at the core edge, a
back-to-back pair of 64x32, a 64x22, a second pair and a sample queue at the top edge, with channels
of about 113 um between them. The macros block Metal2 to Metal4, so every vertical route runs in
the logic strip between the columns, which is 914 um wide. The first layout, with one column of
sample queues and one of descriptor queue macros and a strip of about 230 um, failed global routing
with 122 overflowing edges, so the macros were balanced on a die of 2080 by 1640 um with a strip of
614 um. At 74% utilization after the clock tree, the incremental global routing of the repair after
global routing on that die found no free path for one net (GRT-0183), and the die is now 2380 by
1640 um. The 1,839 pins are placed on the top and bottom edges between x = 745 and 1635 um, at the
ends of the strip, on Metal2 and Metal4, because they do not fit on Metal2 alone at two tracks
apart. With the descriptor queue in flip-flops the
binner would have 123,159 cells after synthesis.

Sizing:

- Every die is sized for 47% utilization at floorplan (``2_1_floorplan.log``, after buffer
  removal and tie cells), or, with macros, for 47% standard cells in the area outside the
  macros and their halos. Placement adds port buffers, about 2,900 fanout buffers per 18,000
  cells (the library's maximum fanout is 8) and timing repair. In ``make pnr-out`` these took
  the readout and output from 63% at floorplan to 77% after global placement, and the placer
  raised its target density from 0.65 to 0.83 with 3.3% of its routing tiles overflowed. Sized
  for 47%, the same design ends global placement at 57% with a target density of 0.73 and 1.1%
  of the tiles overflowed.
- IHP SG13G2 has no flip-flop without a reset, so every flop is ``sg13g2_dfrbpq_1`` with its
  reset tied high, and the floorplan adds one tie cell per flop.

Routing:

- The detailed router starts on IHP SG13G2 with 0.4 to 1.4 violations per cell, mostly Metal2
  spacing and shorts, and clears them in later iterations. The reference metrics of the flow's
  own ihp-sg13g2 designs start the same way (ibex 26,748 violations after the first iteration
  and 0 after the fourteenth, jpeg 48,687 and 0 after the ninth), so a run is judged at its
  fourth or fifth iteration, by which it should be down by an order of magnitude. Our earlier
  runs were stopped after the first.
- ``syn/fastroute.tcl`` reserves 45% of Metal2 and 30% of Metal3 in global routing for pin
  access. The flow's own designs route with 5% on every layer, so the reservation is not what
  makes a run converge.
- Detailed routing has taken about an hour per 30,000 cells, which sets the size of a
  partition. The conditioner has 59,377 cells at floorplan and no interface inside to split
  at, so it is expected to take longer than two hours.

``make pnr-report`` prints, for every partition, the cells, core area and utilization of the
final report, the worst setup and hold slack at the slow and fast corners after extraction
(``syn/corner_slack.tcl``, which also records the clock period), and the violations and antenna
nets left after detailed routing. It fails on a partition whose run did not finish, whose final
timing was not extracted, whose clock is not the SDC's, whose report it cannot parse, or whose
layout is not met.

The conditioner's layout of 7742fd9 met timing with no DRC violations but kept one antenna
violation, on ``net26067``. That net (``place26068`` driving the select pins of four
``sg13g2_mux2_1`` and four placement buffers) ran on Metal2 for 207 µm from y = 848.6 to
1043.5 µm, between two Metal3 branches. The only gate on that trunk below Metal3 was the input of
``place26065`` (``sg13g2_buf_1``, 0.18 µm² of gate), so the cumulative Metal2 ratio was 228.8
against 200. The repair after detailed routing placed its five diodes next to the upper Via2,
about 87 µm above the pin, and the router tied each of them to the Metal3 branch with a stub of
its own. The ratio did not change with any of them, and the 30% ratio margin of
``syn/antenna_margin.tcl`` does not move a diode either.

``syn/eco_cond_antenna.tcl`` repairs this net on the routed database (``5_2_route.odb``) of that
run. It places one more diode in a free site under the trunk, routes the net again globally and
in detail, and then runs the flow's fill and final steps with extraction and
``syn/corner_slack.tcl``. The net name and the diode site hold for that layout only. The script is
not part of ``make pnr`` and runs through the flow's ``run`` target:

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config_cond.mk NUM_CORES=2 \
     WORK_HOME=<new flow work directory> ROUTED_DIR=<results folder of the finished run> \
     RUN_SCRIPT=$PWD/syn/eco_cond_antenna.tcl RUN_LOG_NAME_STEM=eco_cond_antenna run

Global routing moved the lower half of the trunk to Metal4 (y = 849 to 958 µm), and the Metal2
above it carries the new diode. Started on a stored route, the detailed router rips up and
reroutes the 19 clock nets that have a spacing rule (``CTS_NDR_0`` and ``CTS_NDR_1``), so the
script takes these rules off for detailed routing and puts them back afterwards. Their widths are
the defaults and no clock wire lies within 140 µm of the net, so only ``net26067`` changed shape.
On the conditioner's layout of 7742fd9 the repair gave:

.. list-table::
   :header-rows: 1

   * - Figure
     - Flow run
     - After the repair
   * - Antenna nets after detailed routing
     - 1 (Metal2 ratio 228.8 at ``place26065/A``)
     - 0
   * - Violations after detailed routing
     - 0
     - 0
   * - Setup slack, slow corner
     - +0.537 ns
     - +0.537 ns
   * - Hold slack, slow corner
     - +0.218 ns
     - +0.217 ns
   * - Setup slack, fast corner
     - +1.435 ns
     - +1.435 ns
   * - Hold slack, fast corner
     - +0.090 ns
     - +0.090 ns
   * - Standard cells
     - 86,130
     - 86,131

The slacks come from the script's extraction with the flow's RC rules and ``syn/corner_slack.tcl``,
and ``make crossing`` on the repaired work directory gives the same four figures.
``syn/flow_report.py layout`` reads that directory like a flow run, from the logs, metrics and
reports that the script writes in the flow's places, and reports the layout as met. The script
writes no GDS and leaves out the flow's IR drop analysis.

Timing history
--------------

The runs below were made on revisions before 18ece7a and no longer stand for the design. Every
partition is laid out again on one revision for the release.

The figures of the current ``make synth`` are in the README. An earlier synthesis missed setup by 2.51 ns in the neuron cores, from the compare-layer register
through the parameter store read and the reset subtraction into the decay unit, which led to the
per-lane threshold and decay registers described under Timing. Between syntheses without a change
to their RTL, the worst setup slack of the core slices moved between +1.38 ns and above +2.17 ns,
that of the registers between +0.84 ns and +1.54 ns, and core slice 0 grew from 88,382 to 89,780
cells. We did not analyse the cause.

The first layouts repaired hold to a 0.2 ns margin, and the routed tree and wires took up to
0.38 ns of it. The noise conditioner and the binner front end (1e92550), pooling lane 0 (02789ce)
and the registers (71cfa0f) missed hold. With the repair raised to 0.45 ns, the lane (65255dc)
missed setup by 0.30 ns in its flush path and the binner (9d31840) by 0.22 ns from ``eos``
through four delay cells to the window timer. With the lane's registered flush event and 0.6 ns
of setup slack kept in the repair, the lane (c75c5d1) and the binner (bb8de6b) met both corners.
The sequencer and hit ingest 0 met on 0cdee78 and again with the same figures on 43ca1d9,
readout and output on 71cfa0f and core slice 0 on 82bffa9.

The registers failed global routing on 1140 um and 1300 um dies, with the overflow near the edge
where their 3,479 ports leave the core, and were routed on a 1400 um die at a placement density
of 0.55. The noise conditioner with its settings queue (055cded) stopped in global routing with
106 overflowed edges on Metal3 and Metal5 after the hold repair had added 17,960 delay cells, so
its die was raised to 1600 um at the same density.

``make crossing`` on the layouts of that time timed 18 pairs and found 16 that fit. The pair
``cfg_ws_accept`` from the binner to the registers missed setup by 1.23 ns, and the registers on
67b593e missed setup by 0.12 ns from ``tbl_ack`` and hold by 0.05 ns at ``cfg_pq`` outputs. We
registered the window start pins and the table acknowledge for that reason. The binner then met
on 03d78ec (setup +0.05 ns, hold +0.04 ns), the registers met setup on b426548 (+0.02 ns) and
still missed hold at ``cfg_pq`` by 0.05 ns, and all five pairs between the two fit.
