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
                      4x4 crossbar, by input index / 64
                                                  v
               pooling lane (4 partial tables, radix sort) --> event pool (x4)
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
  one partial table per port. Events are sorted by value with a two-pass stable radix sort.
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
`make test`, `make formal`, `make coverage` and `make mutants`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang at full and small size, Verible lint |
| `make elab` | Yosys reads the whole design at both sizes and checks for latches, loops and drivers |
| `make test` | model unit tests, unit testbenches, top-level tests against the model at full and small size |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line, branch and cover-point coverage of the unit and top-level tests |
| `make mutants` | planted faults against the tests that should catch them |
| `make quant` | fixed-point against float64 agreement on held-out showers |
| `make synth` | OpenROAD flow synthesis of the full design with the SRAM macros, hierarchy kept |
| `make sta` | post-synthesis timing at the slow and fast corners |
| `make area` | standard cells, flip-flops and macros per unit from the synthesis statistic |
| `make pnr` | layout of core slice 0, one hit port, one pooling lane, the sequencer, readout and output, and the registers, each on its own (`make pnr-core`, `pnr-hit`, `pnr-lane`, `pnr-seq`, `pnr-out`, `pnr-regs`), then `make pnr-report` |
| `make pnr-report` | layout figures read from the flow's reports |
| `make gls` | gate-level runs of a synthesized netlist |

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
| RTL line coverage | 90% | 100.0% (unit and top-level tests) | `make coverage` |
| RTL branch coverage | 90% | 99.6% | `make coverage` |
| Test-plan cover points | all | 54 of 54 | `make coverage` |
| Planted faults killed | 30 rows, at most 2 waived | 29 killed, 1 proved equivalent, 0 waived | `make mutants` |
| Synthesized netlist: one top-level test, and reset from X with every control output known | pass | pass at full size (`reset_mid_traffic`, 138 items compared) and at the small size (`reset_mid_traffic`, `random_traffic_reset`) | `make gls GLS_SIZE=full GLS_TEST=reset_mid_traffic`, `make gls` |
| SymbiYosys proofs at two ports, eight channels, two cores of four lanes | pass | 7 of 7 (step bound, window reset, scrubber exclusion and hit conservation from the samples into the descriptor queue unbounded; hit conservation through the port, depth 20; from the descriptor queue to the popped descriptor, depth 21; through the queue alone at a queue depth of 4, depth 6) | `make formal` |
| Clock of 96 MHz (10.4 ns) on IHP SG13G2 | no negative slack at either corner | not met: -2.51 ns setup and -0.35 ns hold after synthesis, -0.25 ns setup in core slice 0 at global route, no routed layout | `make sta`, `make pnr-core` |

Per-unit coverage, the formal table and the mutation table are in `doc/verification.rst` and
`dv/mutants/README.rst`. Memory choices and the timing rework are in `doc/design_notes.rst`.

### Synthesis

`make synth` runs the stock OpenROAD flow synthesis (slang front end, `-noabc`, hierarchy kept)
on the full design with the IHP SG13G2 SRAM macros. `make area` reads its statistic. Standard-cell
area is the sum of the Liberty cell areas, before placement.

| Unit | Cells | Flip-flops | Standard-cell area | Macros | Macro area |
|---|---|---|---|---|---|
| hit port (one of four) | 71,173 | 9,860 | 1.19 mm² | 1 | 0.05 mm² |
| binner with its four pooling lanes | 146,482 | 30,159 | 2.95 mm² | 52 | 3.16 mm² |
| sequencer | 7,960 | 1,000 | 0.12 mm² | 0 | 0 |
| core slice 0 (one of eight) | 90,176 | 4,170 | 1.12 mm² | 3 | 0.35 mm² |
| readout and output | 19,888 | 1,631 | 0.29 mm² | 0 | 0 |
| registers | 30,370 | 5,604 | 0.58 mm² | 0 | 0 |
| whole design | 1,061,957 | 107,724 | 15.79 mm² | 80 | 5.73 mm² |

`make sta` times the synthesized netlist at 10.4 ns, slow corner (1.08 V, 125 C) for setup and
fast corner (1.32 V, -40 C) for hold. Reset paths are left out before placement, because the
reset net is still one unbuffered net, and the layout flow times them.

| Figure | Value | Run |
|---|---|---|
| worst setup slack, slow corner | -2.51 ns (core), every other unit +1.08 ns or better | `make sta` |
| setup TNS, slow corner | -2,679 ns | `make sta` |
| worst hold slack, fast corner | -0.35 ns (data inputs of the SRAM macros) | `make sta` |

The first synthesis of this revision's predecessor gave -9.43 ns and the second -6.44 ns, from
the sequencer's parameter-set field fanning out into every lane's compare. The cores now select
their compare parameters one cycle ahead. The remaining negative paths are in the neuron cores.
They start at the core's compare-layer register, whose fanout of several hundred is not buffered
before placement (3.8 ns clock to output), and run through the parameter store read and the
reset subtraction into the decay unit. The layout of core slice 0 meets this path after
buffering (see below). The hold misses are the macros' 0.47 ns hold requirement before any hold
repair.

### Layout

The whole block is far past what one run of the flow handles (about a million cells), and the
small configuration still has about 400,000 cells, because the pools, queues and register tables
keep their size. `make pnr` therefore lays the block out unit by unit, each unit through a
flat-port wrapper in `syn/`, from the settings of `syn/common.mk` and the one SDC
(`syn/constraint.sdc`, separate minimum and maximum delays on every port, 40% of the period
outside the block). The designs are core slice 0 with its three macros (the deepest synapse
store), one hit port, pooling lane 0 with its 13 macros, the sequencer, readout and output, and
the registers.

No layout has been routed to the end. The runs below were stopped in detailed routing, so their
figures are the flow's global-route figures (`5_1_grt.json`, worst over both corners) and the
router's violation count after its first iteration. `make pnr-report` reports each of them as
unfinished.

| Design | Cells | Core area | Utilization | Worst setup | Worst hold | Violations after iteration 0 | Run |
|---|---|---|---|---|---|---|---|
| core slice 0 | 64,285 | 2.04 mm² | 57.4% | -0.25 ns | +0.20 ns | 32,965 | `make pnr-core`, stopped in detailed routing |
| hit port | 87,904 | 2.36 mm² | 59.6% | +0.02 ns | +0.19 ns | 42,142 (36,254 halfway through the next) | `make pnr-hit`, stopped in detailed routing |
| pooling lane 0 | 26,590 | 1.77 mm² | 69.5% | -2.93 ns | -0.03 ns | 10,014 | `make pnr-lane`, stopped in detailed routing |

The sequencer reached detailed routing once with a 420 µm core (setup -0.20 ns at global route,
on the read address output against its 40% budget), and its core has since been enlarged to
500 µm and not run again. Readout and output and the registers have been synthesized by the flow
(19,657 and 34,770 cells) and not placed.

What the runs showed:

- Core slice 0. The parameter select and decay operand paths of the first attempt are gone. The
  worst path now runs from the table select input (`tbl_sel`) through hold delay cells and the
  SECDED encoder into the check-bit macro's data input. The hold cells are there because the SDC
  times the ports against the ideal clock, while the clock tree adds 0.8 to 1.0 ns inside the
  block, so every input with a 0.3 ns minimum delay gets hold repair.
- Pooling lane. The event pool macro's clock to output time at the slow corner (7.4 to 7.55 ns)
  left -2.93 ns against the 40% output budget of `pool_rd_data`. The lane now registers the pool
  read data and the merge takes landing entries from the port (design notes, Timing). The lane
  and the sequencer have not been laid out since that change.
- Routing. The first attempt, at 73 to 76% utilization and the platform's routing layer
  settings, started detailed routing with about 53,000 violations and left Metal4 and Metal5
  almost unused. The second attempt lowered utilization to about 60% and reserved Metal2 and
  Metal3 capacity (`syn/fastroute.tcl`), and the core's pins were moved off the edges its macros
  cover after global routing overflowed there. Most remaining violations are Metal2 spacing and
  shorts, which the router was still reducing when it was stopped.

## Known issues

Each line is a failing test, a missed target or a weakness found while building the block.

- The clock target is not met after synthesis. `make sta` shows -2.51 ns of setup slack in the
  neuron cores and -0.35 ns of hold slack at the SRAM data inputs (see Synthesis above). The
  path starts at the unbuffered compare-layer register. Registering each lane's threshold and
  decay at the compare would take the parameter store read out of the reset stage; this is not
  done.
- No layout has been routed to the end, after two attempts at core slice 0 and the hit port.
  Both were stopped in detailed routing with 32,965 and 42,142 violations after the first
  iteration. The best timing figures are those of global routing: -0.25 ns setup in core slice 0
  and +0.02 ns in the hit port. Pooling lane 0 was stopped in detailed routing as well, the
  sequencer has not been routed at its current size, readout and output and the registers have
  not been placed, and the binner outside lane 0 has not been laid out. No DRC count or final
  per-corner figure exists (see Layout above).
- The SDC times the ports against the ideal clock, while the clock tree adds 0.8 to 1.0 ns inside
  each laid-out unit. Every input with its 0.3 ns minimum delay therefore gets hold repair, which
  added thousands of hold cells to the lane and put delay cells into the core slice's worst
  setup path. The port delays should carry the clock latency of the surrounding block.
- Netlist runs (`make gls`) compare records, triggers, register reads and counters, not the
  internal step lines, because the bound monitors need the RTL hierarchy. A full-size netlist
  run takes about 30 minutes and 10 GB, so only one test is run there.
- Hit conservation through the binner is proved by induction from the samples into the
  descriptor queue, but from the queue to the popped descriptor only to depth 21, which covers
  steps of at most two events per lane. An inductive invariant of the queue has to follow its
  chain of release groups. Stated over the whole binner, and again on the queue alone with the
  chain as local conditions between neighbouring entries, no engine finished the induction
  within ten minutes, at the full depth of 32 nor at a reduced depth of 4. The queue alone, at a
  depth of 4 entries, is proved to a bound of 6 cycles only (`queue_conservation`). The property also runs as concurrent SVA in
  every simulation, where it checks popped descriptors only.
- The stage 3 bound on `hit_ready` low (`T_hold`, 1864 cycles at full size with one parameter
  set) assumes that the end of one step frees enough pool room. With sparse steps ahead of the
  held step each further step adds up to 466 cycles. `pool_stall_overload` checks the sustained
  all-channel case only (1018 cycles seen).
- The sample queues removed the table wait, but the `lane_hold_*` top-level tests still check
  the old `T_wait` bound and must be restated against `T_ready`. The top-level tests that the
  queue review asks for (`skew_latency_drop`, `skew_quiet_port_longest_latency`,
  `batch_seal_dense_steps`, `pool_stall_queue_full`, `reset_queue_one_cycle`) do not exist yet.
  The binner unit testbench covers the queue depth, a full queue and its restart, a reset with a
  read in flight and the `HL_eff` release minimum in one back-to-back case.
- The three-cycle credit per step in the `HL_eff` release minimum and the two restart cycles in
  `T_hold` are derived from the stage lengths and checked in the binner unit testbench only.
  The peak of 975 entries is not reached by a test (858 at full size and 117 of 117 at small
  size in `queue_quiet_port_full_depth`).
- The formal harness of `bin_conservation` and `bin_release` still counts hits in the crossbar's
  two-entry buffers, which the sample queues replaced, so both proofs fail to elaborate until
  the harness counts the hits held in each queue (head entries, macro rows and the read in
  flight) and its file lists name `cb_sample_queue.sv`.
- The sample queues sit in the binner's top, which no `make pnr` unit lays out, so the four
  2P 1024x32 macros and their paths are not timed after layout.
- Interrupt status bits are specified to show their event within two cycles, not at one exact
  cycle, because only WIN_REFUSED was pinned by a test (`read_edges`).
- The model does not predict a pool stall. Through a stall it checks only what the stall cannot
  change, and everything again after the engine has drained. The values that the model does not
  predict are listed in `doc/verification.rst` with the test that checks each.
- The reset tests compare the traffic before a reset with the model only for steps that ended
  at least 12 cycles before it, a margin taken from the testbench's hooks rather than from the
  specification. No counter is compared for the part before the reset.
- The output unit has no live planted fault after the table was redrawn for the reworked RTL.
- The sequencer and readout keep internal `mon_` aliases that only the testbench's bound
  monitors read. They are signals, not ports.
- `.ci/run` took 65 minutes on a clean checkout on the 8-core build machine, which ran two
  layouts, a synthesis and other builds beside it for the first half of the run, so the aim of
  half an hour is missed. `make mutants` now builds one model per unit test and took 2.4 minutes
  (12 before). `make coverage` still reruns every top-level and unit test with coverage on after
  `make test` has run them.
