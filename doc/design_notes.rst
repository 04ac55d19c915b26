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

At the sequencer's pool read ports, logic on both sides of the unit boundary shares one cycle:

- ``pool_rd_data`` enters the merge compare, the winner select and the binned-hit adder. The
  lane drives it from a flip-flop, so only wire delay is spent outside the sequencer.
- ``pool_rd_en`` and ``pool_rd_addr`` are combinational from ``desc_valid`` and ``desc_head``
  in the pop cycle, so the descriptor queue's head read, the sequencer's select and the pool
  macro's address setup share one cycle. Registering them would add a cycle to every step.
