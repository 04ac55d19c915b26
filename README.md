# Cobourg-SNN

Cobourg-SNN is an event-driven spiking-neural-network trigger engine for the front-end ASIC of a
segmented scintillator detector. It takes hits from four 64-channel front-end groups, checks and
cleans them, bins them into 1 us timesteps and runs a three-layer quantized LIF network (128, 64
and 16 neurons) on every step. Every window ends in one 64-bit decision record on AXI4-Stream and,
where the decision says so, a trigger pulse at a fixed, programmed latency. The RTL is hand-written
SystemVerilog for one 96 MHz clock on IHP SG13G2.

```
 hit port 0..3 --> ingest --> noise conditioner --+   (one per port, 64 channels each)
                                                  v
                      sample queue per port (1024 entries)
                                                  v
                      4x4 crossbar, by input index / 64
                                                  v
               pooling lane (partial tables per port, radix sort) --> event pool (x4)
 window_start, window_tag, eos --> window timer    |   step descriptors, release schedule
                                                  v
             step sequencer <-- 4-way merge of the lanes, descending value
                  | event bus (one event per cycle, broadcast)
                  v
 synapse memory x8 (SECDED, scrubber) --> neuron core x8 (16 lanes) --> spike router --+
                  ^                                                                    |
                  +---------------------- layer 2 and readout events <-----------------+
                  | readout row (core 4)
                  v
          readout and decision --> trigger and record --> trigger, AXI4-Stream
 APB4 --> registers (shadows, commit, parameter queue, counters, tables) --> irq
```

## Features

- Four valid/ready hit ports at one hit per cycle each, with parity, range, timestamp and
  duplicate checks and a counter per rejection reason.
- Five-bit window tag, taken from the `window_tag` input with `window_start`, so windows shorter
  than the hit latency and a reset of the engine alone are handled.
- Per-channel pedestal and threshold, pile-up summing with saturation, rate counters over a
  sliding 64-step window, automatic masking with hysteresis and timed release, stuck-channel
  detection.
- Any channel to any input (at most four per input) through a 4x4 crossbar and pooling lanes with
  two partial tables per port. Events are sorted by value with a two-pass stable radix sort.
- A sample queue per port ahead of the crossbar, so a port whose hits seal steps early is never
  held because another port is quiet or late. `hit_ready` falls only for the conditioner's own
  bound outside overload.
- Release schedule at `T_end + RELEASE_DELAY`, an eight-step backlog, and a deterministic shed
  mode that caps input, layer 1 and layer 2 events and marks the window degraded.
- Eight neuron cores of 16 lanes: 8x8 multipliers for layer 1, adders for spike layers,
  convergent rounding and saturation, subtract or zero reset, IF mode, scalar or per-neuron decay
  and threshold, optional layer 2 recurrence, membrane store with parity.
- Weight SRAM per core with SECDED (72,64) per half row and a background scrubber.
- Membrane and spike-count readouts with argmax, first-to-threshold, threshold-then-argmax and
  binary-logit rules, early first-to-threshold decisions, windows closed by `eos`.
- Trigger at a fixed latency after the decision step, record FIFO and AXI4-Stream manager.
- APB4 registers with shadowed per-window parameters, an explicit COMMIT, a four-entry parameter
  queue, counters, interrupts and indirect table access. The C header is `sw/cb_snn_regs.h`.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL by unit, `cb_snn.f` (design) and `cb_snn_sva.f` (bound checkers) |
| `dv/model/` | bit-exact NumPy model, float64 model, shower generator, training |
| `dv/tb/`, `dv/run_top.py` | top-level testbench and its runner |
| `dv/unit/`, `dv/run_unit.py` | unit testbenches and their runner |
| `dv/formal/` | SymbiYosys proofs at the small configuration |
| `dv/mutants/` | planted-fault table and its runner |
| `dv/gls/` | gate-level runs of the synthesized netlist |
| `dv/tests/cases/` | test inputs written by the project |
| `doc/` | specification, design notes, verification plan, design review |
| `syn/` | elaboration scripts, OpenROAD flow configurations, constraints, layout wrappers, report script |
| `sw/` | register header |

## Running

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`, `make elab`,
`make test`, `make coverage`, `make formal` and `make mutants`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang at full and small size, Verible lint, and the layout wrappers in `syn/` |
| `make elab` | Yosys reads the whole design at both sizes and checks for latches, loops and drivers |
| `make test` | model unit tests, then every unit testbench and every top-level test against the model at full and small size, each run once with coverage and the bound checkers on, leaving the coverage data and a record of its sources in `build/cov` |
| `make coverage` | merges the coverage data of the last `make test` and checks line, branch and cover-point coverage. It runs no test and fails when that data is missing, incomplete or from other sources |
| `make formal` | SymbiYosys proofs |
| `make mutants` | planted faults against the tests that should catch them, `JOBS` rows side by side |
| `make quant` | fixed-point against float64 agreement on held-out showers |
| `make synth` | OpenROAD flow synthesis of the full design with the SRAM macros, hierarchy kept |
| `make sta` | post-synthesis timing at the slow and fast corners |
| `make area` | standard cells, flip-flops and macros per unit from the synthesis statistic |
| `make pnr` | layout of every partition listed in `syn/units.txt`, each on its own (`make pnr-ingest`, `pnr-cond`, `pnr-binner`, `pnr-lane`, `pnr-seq`, `pnr-core`, `pnr-out`, `pnr-regs`), then `make pnr-report` |
| `make pnr-report` | final layout figures read from the flow's reports. It fails on a run that did not finish or a report it cannot read |
| `make gls` | gate-level runs of a synthesized netlist |

`.ci/run` took 30 minutes on a clean checkout on an 8-core machine that ran two layouts and a
full synthesis beside it.

The tools are those of the rtl-flow machine image: Verilator 5.052, slang, Verible, Yosys with
`read_slang`, SymbiYosys, Icarus Verilog, the OpenROAD flow scripts and the IHP SG13G2 PDK.
Python needs NumPy and pytest.

## Measured results

Figures come from the runs named in the last column (the top-level test name is given where a
target is measured by one test of `make test`). Targets are the requirements' figures.

| Target | Required | Measured | Run |
|---|---|---|---|
| Step with 48 inputs, 16 layer 1 and 8 layer 2 spikes | 96 cycles | 90 cycles | `make test` (`step_budget_nominal`) |
| Fully dense step (256, 128, 64) | 512 cycles | 466 cycles | `make test` (`dense_step_no_shed`) |
| One dense step amid nominal traffic | no shedding | 0 shed steps | `make test` (`dense_step_no_shed`) |
| Eight channels stuck firing every step | masked within 64 steps | 32 steps, 49 across 16-step windows with stuck detection off | `make test` (`stuck_eight_masked`, `occupancy_short_windows`) |
| First-to-threshold decision to trigger pin | 12 cycles after its step | 3 cycles | `make test` (`trig_latency_zero`) |
| Fixed-point against float64 decisions | 97% of windows | 99.33% (298 of 300) | `make quant` |
| RTL line coverage | 90% | 100.0% (998 of 998, unit and top-level tests) | `make test`, `make coverage` |
| RTL branch coverage | 90% | 99.7% (890 of 893) | `make test`, `make coverage` |
| Test-plan cover points | all | 54 of 54 | `make test`, `make coverage` |
| Planted faults killed | 30 rows, at most 2 waived | 31 killed, 1 proved equivalent, 0 waived (32 rows) | `make mutants` |
| Synthesized netlist: one top-level test, and reset from X with every control output known | pass | pass at the small size on this revision (`reset_mid_traffic`, `random_traffic_reset`, reset from X in Icarus). The full-size run (`reset_mid_traffic`) passed on the previous revision and was not repeated | `make gls`, `make gls GLS_SIZE=full GLS_TEST=reset_mid_traffic` |
| SymbiYosys proofs at two ports, eight channels, two cores of four lanes | pass | 7 of 7 (step bound, window reset, scrubber exclusion and hit conservation from the samples through the sample queues into the descriptor queue unbounded; hit conservation through the port, depth 20; from the descriptor queue to the popped descriptor, depth 21; through the descriptor queue alone at 4 entries, depth 6) | `make formal` |
| Clock of 96 MHz (10.4 ns) on IHP SG13G2, after synthesis | no negative slack at either corner | setup +0.97 ns at the slow corner with TNS 0, hold +0.02 ns at the fast corner at every flop and output. Hold at the SRAM inputs (-0.35 ns) is left to the layouts | `make synth`, `make sta` |
| Clock of 96 MHz after layout, every partition | no negative slack at either corner, no DRC violation | not met: no partition finished with final figures. The registers finished detailed routing with no violation and were in antenna repair at landing, readout and output was in detailed routing, core slice 0 reached the clock tree with +0.57 ns setup and +0.20 ns hold | `make pnr` |

Per-unit coverage, the formal table and the mutation table are in `doc/verification.rst` and
`dv/mutants/README.rst`. Memory choices, the sample queues and the timing rework are in
`doc/design_notes.rst`.

### Synthesis

`make synth` runs the stock OpenROAD flow synthesis (slang front end, `-noabc`, hierarchy kept)
on the full design with the IHP SG13G2 SRAM macros. `make area` reads its statistic per layout
partition. Standard-cell area is the sum of the Liberty cell areas, before placement, and the
buffers are counted in the cells.

| Partition | Cells | Buffers | Flip-flops | Standard-cell area | Macros | Macro area |
|---|---|---|---|---|---|---|
| hit ingest 0 (one of four) | 7,603 | 1,365 | 1,957 | 0.19 mm² | 0 | 0 |
| noise conditioner 0 (one of four) | 64,171 | 16,267 | 7,903 | 1.01 mm² | 1 | 0.05 mm² |
| binner without its lanes | 29,548 | 3,898 | 5,609 | 0.55 mm² | 14 | 1.56 mm² |
| pooling lane 0 (one of four) | 19,223 | 2,779 | 3,427 | 0.34 mm² | 13 | 0.79 mm² |
| sequencer | 7,705 | 971 | 1,004 | 0.12 mm² | 0 | 0 |
| core slice 0 (one of eight) | 89,831 | 42,163 | 4,534 | 1.15 mm² | 3 | 0.35 mm² |
| readout and output | 20,744 | 2,616 | 2,063 | 0.31 mm² | 0 | 0 |
| registers | 29,949 | 4,229 | 5,604 | 0.58 mm² | 0 | 0 |
| whole design | 1,023,858 | 316,875 | 100,202 | 15.13 mm² | 94 | 7.29 mm² |

The sample queues added four 2P 1024x32 macros (1.06 mm²). The descriptor queue's two FIFOs moved
from about 11,800 flip-flops into ten 2P 64x32 and 64x22 macros (0.50 mm²). The previous revision
had 1,061,957 cells, 107,724 flip-flops, 15.79 mm² of cells and 80 macros with 5.73 mm².

`make sta` times the synthesized netlist at 10.4 ns, slow corner (1.08 V, 125 C) for setup and
fast corner (1.32 V, -40 C) for hold. Reset paths are left out before placement, because the
reset net is still one unbuffered net, and the layout flow times them. Hold at the SRAM macro
inputs, which need about 0.47 ns, is reported apart, because only the clock tree and hold repair
of a layout can meet it.

| Figure | Value | Run |
|---|---|---|
| worst setup slack, slow corner | +0.97 ns (registers), every other partition +2.17 ns or better | `make sta` |
| setup TNS, slow corner | 0 | `make sta` |
| worst hold slack at flops and outputs, fast corner | +0.02 ns | `make sta` |
| worst hold slack at SRAM macro inputs, fast corner | -0.35 ns, left to layout | `make sta` |

The previous revision gave -2.51 ns in the neuron cores, from the compare-layer register
(fanout of several hundred) through the parameter store read and the reset subtraction into the
decay unit. Each lane now registers its threshold and decay at the compare, and every group of
four lanes has its own copies of the slot and layer selects. The pooling lanes register the
event pool's read data (7.5 ns clock to output at the slow corner), and the sequencer's merge
takes an entry from the port in the cycle it lands, so the step time is unchanged. The readout
registers the step's parameter set ahead of the decision and splits the decision over two
cycles inside the unchanged trigger and record timing.

### Layout

The whole block is far past what one run of the flow handles (about a million cells), and the
small configuration still has about 400,000 cells, because the pools, queues and register tables
keep their size. `make pnr` therefore lays the block out in the eight partitions of
`syn/units.txt`, each through a flat-port wrapper in `syn/` that is also its lint top, from the
settings of `syn/common.mk` and the one SDC (`syn/constraint.sdc`). Every port has separate
minimum and maximum delays, 40% of the period is left outside the partition, and the port delays
carry the 0.9 ns clock tree latency of the surrounding block. Dies are sized for about 47%
utilization at floorplan, because placement adds port and fanout buffers (the readout and output
partition went from 63% to 77% at the earlier size). Detailed routing starts with tens of
thousands of violations on IHP SG13G2, as the flow's own designs for this platform do, and
removes most of them from its third to fifth iteration.

| Partition | Cells | Core | Utilization | Setup slow / fast | Hold slow / fast | DRC | Antenna nets | Run |
|---|---|---|---|---|---|---|---|---|
| registers | 44,633 at global routing | 1.21 mm² | 61.3% at global routing | +0.18 ns at global routing, worst over both corners | +0.20 ns at global routing, worst over both corners | 0 after detailed routing, then antenna repair | 2 left in the third antenna repair | `make pnr-regs`, detailed routing finished with no violation, in antenna repair when this revision landed |
| readout and output | 27,194 after the clock tree | 0.55 mm² | 66.8% after the clock tree | +0.93 ns after the clock tree | +0.20 ns after the clock tree | unfinished | unfinished | `make pnr-out`, in detailed routing when this revision landed (8,552 violations in its third iteration) |
| core slice 0 | 64,188 after the clock tree | 2.46 mm² | 48.0% after the clock tree | +0.57 ns after the clock tree | +0.20 ns after the clock tree | not routed | not routed | `make pnr-core`, stopped in global routing to free the slot, because it could not finish routing before this revision landed |
| hit ingest 0, noise conditioner 0, binner without lanes, pooling lane 0, sequencer | | | | | | | | not run on this revision (`make pnr-ingest`, `pnr-cond`, `pnr-binner`, `pnr-lane`, `pnr-seq`) |

`make pnr-report` reports only the finished runs and fails on the others. The figures at global
routing come from the flow's `5_1_grt.json` and those after the clock tree from `4_1_cts.json`.
5,558 of the registers' cells, 4,114 of the core slice's and 2,168 of readout and output's are
hold buffers. In readout and output the worst hold paths end at outputs at the fast corner,
where the tree inside the partition (0.51 ns) is shorter than the 0.9 ns that the port
constraints assume. Where the core slice's hold buffers sit was not analysed.

## Known issues

Each line is a failing test, a missed target or a weakness found while building the block.

- Not every partition is laid out. The registers finished detailed routing with no violation
  (22,518 violations after the first iteration, none after the sixth) and were still in the
  flow's antenna repair when this revision landed, so no final per-corner figure exists. Readout
  and output was in detailed routing, and core slice 0 was stopped in global routing after its
  clock tree (+0.57 ns setup, +0.20 ns hold), because it could not have finished routing before
  the landing. The hit ingest, noise conditioner, binner, pooling lane and sequencer partitions
  were not run on this revision. The noise conditioner has 59,377 cells at floorplan and no
  interface inside to split at, so it is expected to take over two hours to route. The binner
  partition's die was sized for the descriptor queue's ten macros before the four sample queue
  macros were added, and it has not been placed since. Release 1.0 waits for every partition.
- The port constraints carry one clock tree latency (0.9 ns) at both corners. At the fast corner
  the tree inside a unit is shorter (0.51 ns in readout and output), so the flow still adds hold
  buffers behind the outputs there (2,168 in the readout and output layout).
- The SDC gives every port the same 40% budget outside the unit. The path from the descriptor
  queue's head through the sequencer's pop to the pool read address and enable of the lanes is
  combinational across three units in one cycle and has no budget of its own. It is timed only
  in the full-design `make sta`, and no layout of the sequencer, the lanes or the binner was run
  in this revision.
- The full-size netlist run (`make gls GLS_SIZE=full`) was last made on the previous revision
  and not repeated after the neuron core, sequencer merge, binner, readout and output RTL
  changed. It takes about 30 minutes and 10 GB, so only one test is run there. Netlist runs
  compare records, triggers, register reads and counters, not the internal step lines, because
  the bound monitors need the RTL hierarchy.
- Hit conservation through the binner is proved by induction from the samples through the
  sample queues into the descriptor queue, but from the descriptor queue to the popped
  descriptor only to depth 21, which covers steps of at most two events per lane. No engine
  finished the induction of the descriptor queue within ten minutes, over the whole binner nor on
  the queue alone with its release groups as local conditions between neighbouring entries, at
  the full depth of 32 nor at a reduced depth of 4. The queue alone, at 4 entries, is proved to
  depth 6 only (`queue_conservation`). The bounded `bin_release` proof does not reach a sample
  queue's macro rows, so only the unbounded `bin_conservation` covers them. The property also
  runs as concurrent SVA in every simulation.
- The stage 3 bound on `hit_ready` low (`T_hold`, 1864 cycles at full size with one parameter
  set, 3691 across a parameter change) assumes that the end of one step frees enough pool room.
  With sparse steps ahead of the held step each further step adds up to 466 cycles.
  `pool_stall_queue_full` reaches 259 cycles. `pool_stall_overload` no longer drops `hit_ready`,
  because the sample queues absorb its holds.
- The three-cycle credit per step in the `HL_eff` release minimum and the two restart cycles in
  `T_hold` are derived from the stage lengths. The queue peak of 975 entries is not reached by a
  test (858 at full size and 117 of 117 at small size in the binner unit test
  `queue_quiet_port_full_depth`).
- `skew_latency_drop_below` runs below the `HL_eff` minimum and checks RELEASE_MISS only within
  the model's range (38 seen, 0 to 40 allowed), because the specification forces no miss for that
  traffic. It never requires a miss.
- One dense port can fill its lane's pool at `HL_eff` minimums of about 18 P, which the
  specification's overload text ("sustained overload on all channels") does not anticipate. The
  review case at RELEASE_DELAY 1308 with 64 dense channels was therefore run with 48 channels and
  a silent layer 1.
- The `hit_ready` checks of the top-level tests take `k` of `T_ready` as the largest GSN gap among
  the port's last 24 passing hits, an upper bound, because the ingest FIFO head is not visible at
  the pins.
- Interrupt status bits are specified to show their event within two cycles, not at one exact
  cycle, because only WIN_REFUSED was pinned by a test (`read_edges`).
- The model does not predict a pool stall or a release below the `HL_eff` minimum. Through either
  it checks only what they cannot change, and everything again after the engine has drained. The
  values that the model does not predict are listed in `doc/verification.rst` with the test that
  checks each.
- The reset tests compare the traffic before a reset with the model only for steps that ended
  at least 12 cycles before it, a margin taken from the testbench's hooks rather than from the
  specification. No counter is compared for the part before the reset.
- No assertion checks that the readout's parameter-set index is stable before the decision row
  at the top level, and none that a neuron table access never holds a core's parameter store in
  a compare cycle (table accesses come only while paused).
- No planted fault lies in `cb_decay_unit.sv`, `cb_sample_queue.sv`, `cb_xbar.sv`,
  `cb_desc_queue.sv`, `cb_argmax.sv` or `cb_trigger_queue.sv`, which changed in this revision.
  The table is only added to by later draws over all units.
- The sequencer and readout keep internal `mon_` aliases that only the testbench's bound
  monitors read. They are signals, not ports.
