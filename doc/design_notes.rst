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
   * - membranes, neuron parameters, channel tables, descriptor and parameter queues, FIFOs
     - 
     - small or wide and shallow
     - flip-flops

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
  update, and pool write are separate cycles, and the pass still takes one cycle per event, so
  the lane pipeline keeps its ``3 * ChPerPort + 13`` cycles and the 68-cycle dense sort.
- Partial hit counts are 14 bits, enough for four channels of 11 bits each.

The occupancy history stays in the 1P 64x64 macro. In flip-flops it synthesized to 0.36 mm² per
port against 0.05 mm² for the macro, and its read-modify-write already spans two seal updates
that are 64 rows apart, so no forwarding is needed. Two 2P 64x32 macros would take twice the
area of the 1P macro for no gain.

The descriptor queue's step-info FIFO (64 by 100 bits) and descriptor FIFO (32 by about 200
bits) are still flip-flops, about 1.1 mm². A macro needs a registered read, which must be
absorbed before the release cycle so that push and release timing do not change. This is the
next area item.

Timing
------

Every path was reworked for 10.4 ns at the slow corner (1.08 V, 125 C) without a change of the
step time, the trigger latency or any other cycle at the ports, except where noted.

- Hit port. The GSN and duplicate compares run one stage ahead, against every value the open
  step can take next, so the open-step loop only selects registered results. The ingest FIFO
  head is a register. The lowest pending channel is found with a log-depth prefix instead of a
  64-bit borrow chain.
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
  selecting them, so the multipliers start from flip-flops.
- Registers. The setup cycle registers the decoded select, and a read spends one wait state in
  the read multiplexer. Writes keep zero wait states.
- Init level. ``init_busy`` reaches every unit, so it is driven from a flip-flop. Each neuron
  core registers its own copy, and the window timer derives its own from the cycle count.

Known risks for layout: the event pool's macro output (about 7.5 ns clock to output at the slow
corner) feeds the sequencer's lane entries directly, which leaves about 2.4 ns before wires.
Registering it needs one more cycle, which can only be absorbed by fetching the next
descriptor's first entries before it is popped.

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
     - window timer, crossbar and descriptor queue with its ten macros
     - 32,449
     - 29,321
     - 0.523 mm²
     - 1,440 by 1,240 µm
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

The hit port is split at the interface between ingest and conditioner, and the pooling lanes are
laid out apart from the rest of the binner. The figures come from the flow's synthesis and
floorplan steps of ``make pnr-<key>``. The lane, sequencer and core slice were not synthesized
again for this table. The cell counts after synthesis include the synthesis buffers, which the
flow removes before placement (59,000 of the conditioner's cells). The cell area at floorplan is
taken after buffer removal and tie insertion, without macros.

The binner figures are for the descriptor queue in two-port macros. With the queue in
flip-flops the binner has 123,159 cells after synthesis and does not fit its die. Until a
placement script is given, the flow's macro placer places the descriptor macros, so a fixed
placement needs one line in ``syn/config_binner.mk``.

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
timing was not extracted, whose clock is not the SDC's, or whose report it cannot parse.
