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
| `make pnr-core`, `make pnr-hit` | layout of core slice 0 and of one hit port, each on its own |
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
| RTL line coverage | 90% | 98.9% (unit and top-level tests) | `make coverage` |
| RTL branch coverage | 90% | 98.2% | `make coverage` |
| Test-plan cover points | all | 54 of 54 | `make coverage` |
| Planted faults killed | 30 rows, at most 2 waived | 29 killed, 1 proved equivalent, 0 waived | `make mutants` |
| SymbiYosys proofs at two ports, eight channels, two cores of four lanes | pass | 6 of 6 (step bound, window reset, scrubber exclusion and hit conservation from the samples into the descriptor queue unbounded; hit conservation through the port, depth 20; from the descriptor queue to the popped descriptor, depth 21) | `make formal` |
| Clock of 96 MHz (10.4 ns) on IHP SG13G2 | no negative slack at either corner | not met: -6.44 ns setup and -0.35 ns hold after synthesis, -0.52 ns setup in core slice 0 at global route | `make sta`, `make pnr-core` |

Per-unit coverage, the formal table and the mutation table are in `doc/verification.rst` and
`dv/mutants/README.rst`. Memory choices and the timing rework are in `doc/design_notes.rst`.

### Synthesis

`make synth` runs the stock OpenROAD flow synthesis (slang front end, `-noabc`, hierarchy kept)
on the full design with the IHP SG13G2 SRAM macros. `make area` reads its statistic. Standard-cell
area is the sum of the Liberty cell areas, before placement.

| Unit | Cells | Flip-flops | Standard-cell area | Macros | Macro area |
|---|---|---|---|---|---|
| hit port (one of four) | 71,173 | 9,860 | 1.19 mm² | 1 | 0.05 mm² |
| binner with its four pooling lanes | 146,011 | 30,159 | 2.95 mm² | 52 | 3.16 mm² |
| sequencer | 7,897 | 1,000 | 0.12 mm² | 0 | 0 |
| core slice 0 (one of eight) | 89,655 | 4,117 | 1.12 mm² | 3 | 0.35 mm² |
| readout and output | 19,888 | 1,631 | 0.29 mm² | 0 | 0 |
| registers | 30,826 | 5,604 | 0.58 mm² | 0 | 0 |
| whole design | 1,056,396 | 107,300 | 15.83 mm² | 80 | 5.73 mm² |

`make sta` times the synthesized netlist at 10.4 ns, slow corner (1.08 V, 125 C) for setup and
fast corner (1.32 V, -40 C) for hold. Reset paths are left out before placement, because the
reset net is still one unbuffered net, and the layout flow times them.

| Figure | Value | Run |
|---|---|---|
| worst setup slack, slow corner | -6.44 ns (core), every other unit +1.13 ns or better | `make sta` |
| setup TNS, slow corner | -2,872 ns | `make sta` |
| worst hold slack, fast corner | -0.35 ns (data inputs of the SRAM macros) | `make sta` |

The negative setup paths all start at the sequencer's event-bus fields (for example
`bus.fire_pq`, fanout 200 on one flip-flop across the module boundary, 8.1 ns) and continue
through chains of 30 buffers that technology mapping put inside the neuron core. Neither is
buffered across the hierarchy before placement. The hold misses are the macros' 0.47 ns hold
requirement before any hold repair. The layout of core slice 0 below shows the core after
placement, buffering and hold repair.

### Layout

`make pnr-core` and `make pnr-hit` take core slice 0 (448 weight rows, two 512x64 and one
512x16 macros) and one hit port through the stock OpenROAD flow, each on its own through a
flat-port wrapper in `syn/`, with the one SDC (`syn/constraint.sdc`, separate minimum and maximum
delays on every port, 40% of the period outside the block) and the slow and fast corners. The
whole block is far above the flow's size for one run, and its small configuration synthesized to
393,141 cells before the pooling lanes moved to macros, so neither has been laid out. The binner has not been laid
out either.

The runs of this revision were still in detailed routing when these figures were taken, so they
are the flow's global-route figures (`5_1_grt.json`), with estimated wires. The routed figures,
the DRC count and the per-corner slack that `make pnr-report` prints do not exist yet.

| Design | Cells | Core area | Utilization | Worst setup slack | Worst hold slack | Run |
|---|---|---|---|---|---|---|
| core slice 0 | 65,050 | 1.63 mm² | 72.6% | -0.52 ns | +0.13 ns | `make pnr-core`, global route |
| hit port | 87,786 | 1.85 mm² | 76.2% | -0.02 ns | +0.20 ns | `make pnr-hit`, global route |

The core's worst path runs from a parameter input (`cfg_pq`, given 4.16 ns of input delay by
the SDC) through the decay unit's operand multiplexer and 16 by 8 multiply into its product
register. In the block the parameters come from registers, but the decay stage still needs a
pipeline register after the multiplexer to have margin.

## Known issues

Each line is a failing test, a missed target or a weakness found while building the block.

- The clock target is not met after synthesis. `make sta` shows -6.44 ns of setup slack in the
  neuron cores and -0.35 ns of hold slack at the SRAM data inputs (see Synthesis above). A first
  synthesis of this revision's predecessor gave -9.43 ns, dominated by the unbuffered init level.
  The remaining paths are the sequencer's event-bus fields that fan out to every core lane, which
  should get a registered copy per core, and buffer chains that the layout flow rebuilds.
- No layout has finished. Core slice 0 and the hit port were in detailed routing when this
  revision landed, with -0.52 ns and -0.02 ns of setup slack at global route. The binner and the
  whole block have not been placed, and no DRC or per-corner figure exists.
- `make gls` has not passed a top-level test on a netlist. The Verilator build of the
  small-configuration netlist (148 MB once flattened) had not finished after 30 minutes, and the
  small configuration is not small after synthesis, because the event pools, the descriptor and
  parameter queues and the register tables keep their full size (393,141 cells before the pooling
  lanes moved to macros). The Icarus reset check of `dv/gls/run_gls.py` (`reset_from_x`) passes on
  the full-size netlist of `make synth`: started from X, it leaves reset with `hit_ready`,
  `trigger`, `m_axis_tvalid`, `m_axis_tlast`, `pready`, `pslverr` and `irq` known and reads the
  ID register.
- Hit conservation through the binner is proved by induction from the samples into the
  descriptor queue, but from the queue to the popped descriptor only to depth 21, which covers
  steps of at most two events per lane. An inductive invariant of the queue has to follow its
  chain of release groups over 32 entries, and no engine finished that proof within ten minutes.
  The property also runs as concurrent SVA in every simulation, where it checks popped
  descriptors only.
- The stage 3 bound on `hit_ready` low (`T_hold`, 1862 cycles at full size with one parameter
  set) assumes that the end of one step frees enough pool room. With sparse steps ahead of the
  held step each further step adds up to 466 cycles. `pool_stall_overload` checks the sustained
  all-channel case only (1018 cycles seen).
- A pooling lane keeps two partial tables per port, so a port whose hits seal steps early waits
  for the timer seal of another port two steps back, with no pool stall. `hit_ready` can then
  stay low for `T_wait = HIT_LATENCY - 3P + 3 * ChPerPort - 1` cycles with one parameter set
  (203 at HIT_LATENCY 300 and P 96, 71 at the default HIT_LATENCY and P 72, 998 at the largest
  HIT_LATENCY of 1023 and P 72, each reached exactly by a `lane_hold_*` test). Three tables per
  port would remove the wait at the default HIT_LATENCY for every allowed P, at about 0.7 mm² of
  macros; this is not done. How `T_wait` adds to `T_ready` and `T_hold` is derived by reasoning,
  and each cause was driven alone only.
- Interrupt status bits are specified to show their event within two cycles, not at one exact
  cycle, because only WIN_REFUSED was pinned by a test (`read_edges`).
- The model does not predict a pool stall. Through a stall it checks only what the stall cannot
  change, and everything again after the engine has drained. The values that the model does not
  predict are listed in `doc/verification.rst` with the test that checks each.
- The reset tests compare the traffic before a reset with the model only for steps that ended
  at least 12 cycles before it, a margin taken from the testbench's hooks rather than from the
  specification. No counter is compared for the part before the reset.
- The descriptor queue's two FIFOs are still flip-flops, about 1.1 mm² (`doc/design_notes.rst`).
- The output unit has no live planted fault after the table was redrawn for the reworked RTL.
- The sequencer and readout keep internal `mon_` aliases that only the testbench's bound
  monitors read. They are signals, not ports.
- `.ci/run` took 48 minutes on the 8-core build machine while a synthesis and two layouts ran
  beside it (lint, elab, test and formal 17, `make coverage` 19 and `make mutants` 12 minutes), so
  the aim of about ten minutes for lint, elab and test and half an hour for the whole run is
  missed. `make coverage` reruns every top-level and unit test with coverage on.
