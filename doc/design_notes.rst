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
