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

## Repository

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
| `make lint` | Verilator `-Wall` and slang at full and small size, Verible lint, the layout wrappers in `syn/`, and the port budgets of `syn/constraint.sdc` at every connection between partitions and every path through one |
| `make elab` | Yosys reads the whole design at both sizes and checks for latches, loops and drivers |
| `make test` | model unit tests, then every unit testbench and every top-level test against the model at full and small size, each run once with coverage and the bound checkers on, leaving the coverage data and a record of its sources in `build/cov` |
| `make coverage` | merges the coverage data of the last `make test` and checks line, branch and cover-point coverage. It runs no test and fails when that data is missing, incomplete or from other sources |
| `make formal` | SymbiYosys proofs |
| `make mutants` | planted faults against the tests that should catch them, `JOBS` rows side by side |
| `make quant` | fixed-point against float64 agreement on held-out showers |
| `make synth` | OpenROAD flow synthesis of the full design with the SRAM macros, hierarchy kept |
| `make sta` | post-synthesis timing at the slow and fast corners |
| `make area` | standard cells, flip-flops and macros per unit from the synthesis statistic |
| `make pnr` | layout of every partition listed in `syn/units.txt`, each on its own (`make pnr-ingest`, `pnr-cond`, `pnr-binner`, `pnr-lane`, `pnr-seq`, `pnr-rocore`, `pnr-core`, `pnr-out`, `pnr-regs`), then `make pnr-report` and `make crossing` on the nine layouts |
| `make pnr-report` | final layout figures read from the flow's reports. It fails on a run that did not finish or logged an error in detailed routing or the final report, a report it cannot read, a layout with a DRC violation, an antenna net or a negative slack at either corner, a clock period other than the SDC's, and a port without its own minimum and maximum delay in the final SDC |
| `make crossing LAYOUTS="<partition>=<flow directory> ..."` | times every connection between two partitions, derived from the RTL, at both corners from the finished layouts given, with paths through a partition followed into the next. It fails on a negative slack and while a partition on a connection has no finished layout or a driver is in no layout |
| `make gls` | gate-level runs of a synthesized netlist |

`.ci/run` passed in 60 minutes on a clean clone of dfc7330, with an empty HOME and `JOBS=8` on
an 8-core machine beside two layouts. It ran 202 model tests, 181 full-size and 114 small-size
top-level tests, 19,594 unit checks, 7 proofs and two cover runs, and 69 planted faults. The
commits after dfc7330 change documents only.

The tools are those of the rtl-flow machine image: Verilator 5.052, slang, Verible, Yosys with
`read_slang`, SymbiYosys, Icarus Verilog, the OpenROAD flow scripts and the IHP SG13G2 PDK.
Python needs NumPy and pytest.

## Measured results

Release 1.0 is not declared. It needs every partition of `syn/units.txt` laid out and met on one
revision, every connection between partitions timed with `make crossing` and met, and
`make synth`, `make sta` and `make gls` run on the RTL of that revision.

The synthesis and netlist figures below are of 1ab3b4e. Since then the hit ingest, the noise
conditioner, the sample queue and the window timer were restructured for layout timing with the
same behaviour at every port, and `make synth`, `make sta` and `make gls` were not run again on
that RTL. Each layout figure names the revision it was run on. The test figures are from the
`.ci/run` above.

| Target | Required | Measured | Run |
|---|---|---|---|
| Step with 48 inputs, 16 layer 1 and 8 layer 2 spikes | 96 cycles | 90 cycles | `make test` (`step_budget_nominal`) |
| Fully dense step (256, 128, 64) | 512 cycles | 466 cycles | `make test` (`dense_step_no_shed`) |
| One dense step amid nominal traffic | no shedding | 0 shed steps | `make test` (`dense_step_no_shed`) |
| Eight channels stuck firing every step | masked within 64 steps | 32 steps, 49 across 16-step windows with stuck detection off | `make test` (`stuck_eight_masked`, `occupancy_short_windows`) |
| First-to-threshold decision to trigger pin | 12 cycles after its step | 3 cycles | `make test` (`trig_latency_zero`) |
| Fixed-point against float64 decisions | 97% of windows | 99.33% (298 of 300) | `make quant` |
| RTL line and branch coverage | 90% each | line 100.0% (1025 of 1025), branch 99.8% (930 of 932) | `make test`, `make coverage` |
| Test-plan cover points | all | 87 of 87 | `make test`, `make coverage` |
| Planted faults | 30 rows, at most 2 waived | 68 killed, 1 proved equivalent, 0 waived (69 rows) | `make mutants` |
| Synthesized netlist: one top-level test, and reset from X with every control output known | pass | pass at small size on 1ab3b4e (`reset_mid_traffic` and `random_traffic_reset`, no mismatch). At full size `reset_mid_traffic` passed on an earlier RTL and was not run on 1ab3b4e, because it cannot share the machine with the layouts | `make gls`, `make gls GLS_SIZE=full GLS_TEST=reset_mid_traffic` |
| SymbiYosys proofs at two ports, eight channels, two cores of four lanes | pass | 7 of 7 and two cover runs | `make formal` |
| Clock of 96 MHz (10.4 ns) after synthesis | no negative slack at either corner | not met. Setup +1.78 ns at the slow corner with TNS 0 and every flip-flop input meets hold, but hold misses by up to 0.08 ns at 36 flop-driven outputs and by 0.35 ns at SRAM inputs, both left to layout (see Synthesis), on 1ab3b4e | `make synth`, `make sta` |
| Clock of 96 MHz after layout, every partition | no negative slack at either corner, no DRC violation | not met. Hit ingest 0 met on 9459034, and the sequencer, the readout core, core slice 0 and the registers met on 1ab3b4e, whose RTL and settings they still have. Pooling lane 0 misses hold at the fast corner by 0.09 ns. The noise conditioner, the binner front end and readout and output have no finished layout of their current revision (see Layout) | `make pnr`, `make pnr-report` |
| Boundary timing between partitions | every connection meets setup and hold | not met for want of layouts. On the layouts of 1ab3b4e, 61 of 157 connections were timed and met (worst setup +1.65 ns, worst hold +0.95 ns), five had no timing path and the rest lacked a layout. It was not run on the later layouts, whose partitions share no connection (see Boundary timing) | `make crossing` |

Per-unit coverage and the formal table are in `doc/verification.rst`, the fault table in
`dv/mutants/README.rst`, and the memory choices, timing rework and earlier layout runs in
`doc/design_notes.rst`.

### Synthesis

`make synth` runs the stock OpenROAD flow synthesis (slang front end, `-noabc`, hierarchy kept)
on the full design with the SRAM macros, and `make area` splits its statistic by partition. The
figures are from 1ab3b4e, whose RTL is that of the layouts of 1ab3b4e below. Standard-cell
area is the Liberty cell area before placement.

| Partition | Cells | Buffers | Flip-flops | Standard-cell area | Macros | Macro area |
|---|---|---|---|---|---|---|
| hit ingest 0 (one of four) | 7,603 | 1,365 | 1,957 | 0.19 mm² | 0 | 0 |
| noise conditioner 0 (one of four) | 64,545 | 15,782 | 8,236 | 1.03 mm² | 1 | 0.05 mm² |
| binner front end (`cb_bin_front`) | 28,656 | 3,558 | 5,616 | 0.54 mm² | 14 | 1.56 mm² |
| pooling lane 0 (one of four) | 18,949 | 2,793 | 3,458 | 0.34 mm² | 13 | 0.79 mm² |
| sequencer | 7,705 | 971 | 1,004 | 0.12 mm² | 0 | 0 |
| readout core slice (core 4) | 54,521 | 13,440 | 4,146 | 0.73 mm² | 3 | 0.35 mm² |
| core slice 0 (one of seven) | 89,170 | 41,708 | 4,536 | 1.16 mm² | 3 | 0.35 mm² |
| readout and output | 20,780 | 2,638 | 2,063 | 0.31 mm² | 0 | 0 |
| registers | 31,533 | 4,282 | 5,713 | 0.59 mm² | 0 | 0 |
| whole design | 1,031,237 | 316,948 | 101,790 | 15.28 mm² | 94 | 7.29 mm² |

`make sta` on that netlist gives a worst setup slack of +1.78 ns at the slow corner (core slice 0,
TNS 0). At the fast corner hold misses at 36 outputs that a flip-flop drives with no cell
between (`prdata` -0.08 ns, `pready`, `pslverr`, `trigger` and `irq` -0.02 to -0.01 ns), because
the common port budget wants every output to change no earlier than 0.1 ns after the edge.
Every flip-flop input meets hold. Hold at SRAM inputs is -0.35 ns. Both are left to
the hold repair of the layouts, which `make sta` cannot show, so the post-synthesis target is not
met as written.

### Layout

The whole design has about a million cells, far more than one flow run handles, so `make pnr`
lays it out unit by unit in the nine partitions of `syn/units.txt`, one flow run each, and then
runs `make pnr-report` and `make crossing` on the nine layouts. A unit that the block repeats
(hit ingest, noise conditioner, pooling lane, core slice) is laid out once, at index 0, and the
readout core (core 4) has its own partition. Each partition has a flat-port wrapper and a
`config_<key>.mk` in `syn/`, and all share `syn/common.mk` and `syn/constraint.sdc`. Both sides
of a boundary are timed against the same port times: the driver delivers by 40% of the period
after the clock edge at the flops (0.9 ns tree latency) and changes no earlier than 0.1 ns after
it, except on a path that crosses a partition in one cycle, where the port has a crossing time.
`make crossing` fails on a connection whose two ends differ in the SDC. The runs take from about
15 minutes (hit ingest) to more than three hours (noise conditioner) each at `FLOW_JOBS=4`, and
`make pnr` fails when a run stops or a layout misses.

| Partition | Cells | Core | Utilization | Setup slow / fast | Hold slow / fast | DRC | Antenna nets | Run |
|---|---|---|---|---|---|---|---|---|
| hit ingest 0 | 12,076 | 0.39 mm² | 61.2% | +0.68 / +1.81 ns | +0.48 / +0.01 ns | 0 | 0 | `make pnr-ingest` on 9459034, met |
| noise conditioner 0 | - | - | - | - | - | - | - | `make pnr-cond` on 9459034, stopped in detailed routing for time (see below) |
| binner front end | - | - | - | - | - | - | - | `make pnr-binner` on dcf5f9d, stopped in detailed routing for time (see below) |
| pooling lane 0 | 30,426 | 2.09 mm² | 61.9% | +0.20 / +1.01 ns | +0.49 / -0.09 ns | 0 | 0 | `make pnr-lane` on dcf5f9d, not met |
| sequencer | 11,146 | 0.25 mm² | 62.5% | +0.02 / +1.11 ns | +0.55 / +0.02 ns | 0 | 0 | `make pnr-seq` on 1ab3b4e, met |
| readout core slice (core 4) | 61,994 | 2.46 mm² | 48.0% | +0.22 / +3.04 ns | +0.65 / +0.02 ns | 0 | 0 | `make pnr-rocore` on 1ab3b4e, met |
| core slice 0 | 69,332 | 2.46 mm² | 51.7% | +0.09 / +2.93 ns | +0.52 / +0.03 ns | 0 | 0 | `make pnr-core` on 1ab3b4e, met |
| readout and output | - | - | - | - | - | - | - | `make pnr-out` on 58e37b7, stopped in detailed routing for time (see below) |
| registers | 54,702 | 1.85 mm² | 48.1% | +0.09 / +0.08 ns | +0.62 / +0.01 ns | 0 | 0 | `make pnr-regs` on 1ab3b4e, met |

Slack is after extraction, DRC and antenna nets are those left after detailed routing
(`make pnr-report`). The partitions were laid out two at a time on copies of the revision named.
The RTL, wrapper, configuration and constraints of the sequencer, the readout core, core
slice 0 and the registers have not changed since 1ab3b4e, and their layouts were not run again.
Those of hit ingest 0, the noise conditioner, the binner, the pooling lane and readout and output
changed after 1ab3b4e and were laid out again as far as the table shows.

- The noise conditioner's run on 9459034 ended global routing with setup -0.01 ns and hold
  +0.45 ns (flow estimate) and no antenna violation, but detailed routing took about
  30 minutes per iteration and still had 15,254 violations after its second optimization
  iteration, so the run was stopped. Its last finished layout, of 7742fd9, met timing and kept
  one antenna net. `syn/eco_cond_antenna.tcl` repairs that net on that layout only and is not
  part of `make pnr`.
- The binner front end's run on dcf5f9d ended global routing at -0.37 ns of setup at the slow
  corner (flow estimate, hold met) and was stopped in detailed routing to leave the machine to
  readout and output. The misses are flip-flop to output paths (`timer_win_base_gsn`,
  `lane_data`, `desc_backlog`), because the clock tree of the 2380 um die reaches the flops
  1.84 ns after the edge at the slow corner, 0.94 ns later than the tree latency that the port
  budget assumes. It has no finished layout.
- Pooling lane 0 misses hold at the fast corner at `done_data`, by 0.09 ns on dcf5f9d and by
  0.06 ns on e353f5e, the same floorplan without the extra output repair. The short path runs from
  the done queue's read pointer through the select of its output multiplexer, where the hold
  repair inserts no delay cell, and the repair of outputs with 0.3 ns more did not change that.
- Readout and output has no finished layout. Its run on 58e37b7 ended global routing with
  `m_axis_tdata` at -0.07 ns of setup at the slow corner and +0.17 ns of hold at the fast corner
  (flow estimate), both on the path from the record FIFO's read pointer through its output
  multiplexer, and was stopped in detailed routing with 8,387 violations, because it could not
  finish in the time left. An earlier run on 12b9ae3 was stopped in detailed routing as well.

### Boundary timing

`make crossing` derives every connection between two partitions from the RTL (158 at full size)
and times each from the finished layouts of both sides, setup and hold at both corners. A
connection is met when the driver's latest and earliest arrival at its output fit the latest
and earliest arrival that the receiver's input allows. The check fails while a partition of
such a connection has no finished layout, so it cannot pass before every partition is laid
out.

On the finished layouts of 1ab3b4e (`make crossing` with hit ingest 0, the sequencer, the
readout core, core slice 0 and the registers, when the RTL had 157 connections) 61 connections
fit, none fails, 5 have no timing
path and 91 are not timed for want of a layout. The five without a path are `cfg_glob` and
`cfg_init_busy` from the registers into the sequencer's layout, `fire_phase` into both core
layouts, which do not read it, and `ev_carry` into the readout core's layout, whose path was not
analysed. The worst slack of each partition pair at either corner:

| Driver to receiver | Connections timed | Worst setup | Worst hold |
|---|---|---|---|
| core slice 0 to registers | 7 of 7 | +1.98 ns (`tbl_ack`) | +0.95 ns (`tbl_rdata`) |
| core slice 0 to sequencer | 1 of 1 | +1.82 ns (`spk_bits`) | +1.06 ns (`spk_bits`) |
| hit ingest 0 to registers | 5 of 5 | +6.59 ns (`rej_duplicate`) | +1.12 ns (`rej_range`) |
| registers to core slice 0 | 9 of 9 | +1.65 ns (`tbl_index`) | +1.00 ns (`tbl_wdata`) |
| registers to hit ingest 0 | 1 of 1 | +6.65 ns (`cfg_init_busy`) | +1.25 ns (`cfg_init_busy`) |
| registers to readout core | 9 of 9 | +1.72 ns (`tbl_index`) | +0.98 ns (`tbl_wdata`) |
| registers to sequencer | 2 of 4 | +2.48 ns (`cfg_pq`) | +1.28 ns (`cfg_pq`) |
| readout core to registers | 7 of 7 | +2.08 ns (`tbl_ack`) | +1.03 ns (`tbl_rdata`) |
| readout core to sequencer | 1 of 1 | +1.77 ns (`spk_bits`) | +1.05 ns (`spk_bits`) |
| sequencer to core slice 0 | 8 of 9 | +2.35 ns (`fire_pq`) | +1.05 ns (`ev_value`) |
| sequencer to registers | 7 of 7 | +4.01 ns (`seq_busy`) | +1.03 ns (`spikes_dropped`) |
| sequencer to readout core | 7 of 9 | +3.23 ns (`ev_phase`) | +0.96 ns (`fire_valid`) |


These figures are of the layouts of 1ab3b4e. Hit ingest 0 of 9459034 and pooling lane 0 of
dcf5f9d were not run through `make crossing`, because no layout of a partition they connect to
was at hand beside them.

## Known issues

Each item is a missed target or a weakness of the block or its checks. No test is listed as
failing (`KNOWN_ISSUES` in `dv/run_top.py` is empty).

- Pooling lane 0 misses hold at the fast corner by 0.09 ns at `done_data` (best 0.06 ns on
  e353f5e), on a short path through the select of the done queue's output multiplexer that the
  hold repair does not delay (see Layout). Driving `done_data` from a register would remove it.
- The binner front end has no finished layout. Its best run ended global routing at -0.37 ns of
  setup at the slow corner on flip-flop to output paths, because its clock tree takes 1.84 ns
  there, 0.94 ns more than the port budget assumes. The registered seal count and window end
  flags took it from -0.60 to +0.41 ns at the clock tree stage, and the wider die removed the
  router error of the repair after global routing. A shorter tree or output registers on
  `timer_win_base_gsn`, `lane_data` and `desc_backlog` are still needed.
- The noise conditioner has no finished layout of 9459034, because its detailed routing took
  about 30 minutes per iteration and had 15,254 violations after the second optimization
  iteration. After global routing it had setup -0.01 ns and hold +0.45 ns (flow estimate).
- Readout and output has no finished layout. After global routing `m_axis_tdata` had -0.07 ns
  of setup and +0.17 ns of hold (flow estimate), with no room between them for delay cells on
  the path through the record FIFO's output multiplexer.
- `make synth`, `make sta` and `make gls` were not run on the RTL after 1ab3b4e, because
  synthesis cannot share the machine with the layouts, and the full-size netlist run was not run
  on 1ab3b4e either. Post-synthesis hold at flop-driven outputs misses under the common port
  budget and is left to the layouts.
- Hold after routing falls about 0.25 ns below the estimate of the repair after global routing
  at flop-to-output paths, because at the fast corner the extracted clock tree reaches the
  launching flops earlier than estimated. The conditioner, binner, lane, core and registers
  repair hold to 0.45 ns with a buffer limit of 40%, and the binner, lane and registers keep
  0.6 ns of setup slack in that repair. The registers, the lane, the binner and readout and
  output repair their outputs with 0.3 ns more than the SDC asks (`syn/repair_output_hold.tcl`).
- The port constraints carry one tree latency (0.9 ns) at both corners, but a unit's own tree is
  shorter at the fast corner (0.51 ns in readout and output) and can be longer at the slow corner
  (1.84 ns in the binner), so an output driven from a flip-flop needs delay cells to change no
  earlier than 0.1 ns after the edge at the fast corner and loses the difference from its setup
  budget at the slow corner. Four flip-flop outputs with a crossing time of 0.2 change from
  0.4 ns before the edge instead (`syn/constraint.sdc`).
- The readout core's layout wrapper (`syn/cb_core_ro_flat.sv`) repeats the core wrapper with the
  readout row added. One wrapper would tie the readout row off in the other cores, and
  `make crossing` requires every wrapper port to be on a connection, so merging them needs the
  check to accept tied outputs as well.
- The pop path from the descriptor queue head through the sequencer to the pool read crosses
  three partitions in one cycle, and only the full-design `make sta` times it as one path.
- Netlist runs compare records, triggers, register reads and counters but not the internal step lines,
  because the bound monitors need the RTL hierarchy. At full size only `reset_mid_traffic` is
  run, because the build takes about 25 minutes and 7 GB and a pass is limited to 900 s.
- `queue_conservation` follows one picked entry at two lanes with free release times, so
  conservation of the sums through the descriptor queue is argued and release timing is not
  covered. Its 199 s run could time out (1200 s) on a much slower machine. Conservation through
  the port assumes at most 2046 hits per step into the conditioner, which is not proved.
- That every stage keeps pace with the `T_hold` bound (274 cycles at full size with one
  parameter set, 2675 after a drop of RELEASE_DELAY, 52 at small size) is argued, not proved
  cycle by cycle. The tests reach 89 of 274, 2522 of 2675 and 20 of 52, the last with a length
  that depends on how fast the lanes pass a release on.
- The three-cycle credit per step of the `HL_eff` minimum and the `T_hold` tail are counted from
  the RTL. A dense flush takes 69 cycles of a 72-cycle step at full size, which leaves only the
  11 cycles that the minimum keeps above the first step.
- The sample queue depth of 975 cannot be reached outside a hold (the peak is 933).
  `queue_late_ports_peak` reaches 922 and requires more than 910, a figure that a faster lane
  within the specification could miss.
- The release minimum covers 10 waiting hits in a port's ingest FIFO at `Tseal(g)`, not 16,
  because 16 would put the default RELEASE_DELAY (384) below the minimum for the default
  HIT_LATENCY. A port held above `P - 5` hits per step up to its seal can queue a step after its
  release (seven steps two cycles late in `dense_port_fifo_at_seal`), and the model checks such
  steps in part.
- `hit_ready` cannot stay low for long in `pool_stall_overload`, because its sample queues
  cannot fill at `P = 186`, so its `T_hold` check cannot fail. `batch_seal_dense_steps` and `lane_hold_short_period` meet their
  bounds with no margin at small size, and the tests that must drop `hit_ready` require only a
  run longer than one seal. The checks take `k` of `T_ready` as an upper bound, because the
  ingest FIFO head is not visible at the pins.
- `skew_latency_drop_below` reads the specification's `n + 3` pass lengths as exact when it
  requires 32 release misses at full size and 8 at small size. The model's RELEASE_MISS range
  there starts at 0.
- The review case at RELEASE_DELAY 1308 was run with 48 dense channels and a silent layer 1,
  because a fully dense port fills its lane's pool there (`doc/interface.rst`, Overload, item 3).
- The model does not predict a pool stall, a full descriptor queue, a release below the
  `HL_eff` minimum or the scrubber's events. Through the first three it checks only what they
  cannot change, and its COMMIT decisions there are not exact, so no test commits near an
  entry's free cycle in such a region. `doc/verification.rst` lists the test that checks each
  value the model skips.
- `random_config` starts every seed at `RELEASE_DELAY = 22 * P` with dense traffic, where the
  model checks in part, and compares the `irq` pin only at IRQ_STATUS reads and on its falls.
  Its table rounds issue table commands only while paused, it has no reset and no flipped bits,
  and its plan of hits against the conditioner's seal bound assumes that `hit_ready` stays high.
- At full size the minimum RELEASE_DELAY of 288 allows at most 10 pending triggers, so
  `trigger_queue_depth` fills the 14-entry trigger queue only at the small size.
- Several cover points rest on models in the cover module that are derived from the pins. The
  stuck clear is taken to apply at the port's first seal update in a later cycle, which holds
  while the conditioner trails its seals by fewer than four updates, and a full record FIFO is
  covered only through its drops, because its fill level is not on the pins.
- Three details of the specification were amended to the design. The window start, record,
  trigger and step budget counters show an event from `t + 2`, not `t + 3`, because they share
  the port register of their status bits. A numeric shadow write is range-checked on the whole word. A neuron
  table access takes three wait states, because its write is a read-modify-write.
- The binner bench's pool scoreboard reads signals inside `cb_time_binner`, so renaming the
  lane's reservation counter or the done queue handshake breaks the bench.
- `membrane_flip_windows` holds the first PARITY_ERRORS cycle only to `(set - 3, set + 3]`,
  because two APB reads cannot be one cycle apart. `commit_caps_mixed_periods` sheds only the
  tail of one window and the first three steps of the next at an accepted boundary.
- The reset tests compare a step before a reset only once its write-back is done
  (`E <= r - 6`).
- The fault runner's width cast does not build on an enum target. Only the stick operator meets
  one and it casts its constant, but a later draw could pick one for another operator. Draws
  depend on the slang version, because the target types come from slang's AST.
- The sequencer and readout keep internal `mon_` aliases that only the bound monitors read.
- `weight_halves_counted` and `weight_halves_all_layers` cannot tell a count per core from a count
  per half row in every small-size case, because a small core has its four lanes in half 0.
  `mask_change_fifo_full` shows from the pins only that step `s + 1` hits waited in the ingest
  FIFO during a seal, not at the small size that the seal was that of step `s`.
- No planted fault makes STEP_MAX late, because it already reads the registered step report, and
  m67 turns a TBL_CMD of 0x101 into a read, not a write. `read_setup_in_reset` cannot tell the
  values of a read's first access cycle from those of the cycle after it, because no write or
  input can change a register in the first cycle after a reset.
- The event bus carries `fire_phase` to the cores, which do not read it, so that connection has
  no timing path in `make crossing`.
