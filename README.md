# Jasmine-TG

Jasmine-TG is a cell-fabric traffic generator and analyzer. It sends cells from
4,096 tagged flows on eight 256-bit AXI4-Stream link ports, designed for a
384 MHz clock, paced by
per-flow profiles under credit flow control, and classifies every arriving cell at
line rate as in order, reordered, duplicate or beyond the window, with per-flow
loss, payload bit errors and latency against a 64-bit time base in units of
2^-16 ns. Software programs it through a 32-bit AXI4-Lite port.

The ports, registers, cell format and every rule the testbench checks are
specified in [doc/interface.rst](doc/interface.rst). The register header for
software is [sw/jtg_regs.h](sw/jtg_regs.h).

## Status

The block is not released, because it does not meet the 384 MHz clock. One
port's flow scheduler misses it by the timing report in the wheel's scan, and
so does the whole design (`make synth-unit UNIT=jtg_sched`, `make synth`).
Every unit and feature of the requirements is built and runs at the top level,
and no data corruption or hang is known.

## Block diagram

```
               AXI4-Lite                                 credit sideband
                   |                                            |
             +-----v------+       +-----------+         +-------v--------+
             |  control   |------>| time base |         | credit manager |
             | registers, |       | time word,|         | NUM_PORTS x 8  |
             |  tables    |       | events    |         |   counters     |
             +--+------+--+       +-----+-----+         +-------+--------+
                |      |                |                       |
   per port     |      |                v                       v
   +------------v--+   |   +-------------------+   +-------------------------+
   | flow scheduler|---+-->|   cell builder    |-->| tx AXI4-Stream 256 bit  |
   | flow table,   |       | header, PRBS31,   |   +-------------------------+
   | 2-level wheel,|       | CRC-32, stamp     |
   | queues, order,|       +-------------------+
   | select, commit|
   | stages        |
   +---------------+
   per port
   +-------------------------+   +-------------------+   +------------------+
   | rx AXI4-Stream 256 bit  |-->| receive verifier  |-->| sequence checker |
   +-------------------------+   | framing, CRC, bit |   | bank, window RAM |
                                 | errors, latency   |   +--------+---------+
                                 +---------+---------+            |
                     misdelivered records  |   +-----------+      v
                                           +-->| slow path |-->+--------------+
                                               +-----------+   | statistics   |
                                                               | bank,        |
                                                               | histogram,   |
                                                               | snapshot     |
                                                               +--------------+
```

## Features

| Feature | Checked by |
|---|---|
| Cell format: header with CRC-16 check, PRBS31 payload, zlib CRC-32 trailer, 64 to 256 bytes | `test_builder_verifier`, every top-level test |
| Emission rule: two-level timing wheel (1,024 fine and 1,024 coarse slots), wheel, holding and late queues per channel, choice two cycles ahead, each first-beat accept cycle equal to the model's | `test_sched`, `test_top_constant_rate`, `test_top_back_to_back`, `test_top_profiles`, `test_top_full_ports`, `test_top_sched_hazards`, `test_top_start_writes` |
| Profiles: constant, on/off bursts, linear ramp, uniform random, credit-paced, 48.24 ideal times, shadow tables applied at a programmed time, profile state kept across applies | `test_sched`, `test_top_profiles`, `test_top_profile_state` |
| Per-flow slip statistics | `test_sched`, top-level tests (slip table against the model) |
| Credits: counters, sideband, overflow, starvation, quiesce and resynchronize | `test_credit`, `test_top_credits`, `test_top_credit_recovery`, `test_top_starvation`, `test_top_profiles` |
| Time base: 32.32 increment, step adjust with epochs, corrections, programmed-time events | `test_timebase`, `test_control`, `test_top_latency`, `test_top_time_steps` |
| Receive verifier: framing, header, CRC, bit errors, latency with epoch correction | `test_builder_verifier`, `test_top_classes`, `test_top_rx_classes` |
| Sequence checker: window of 32, 64 or 128, arrival-order merge with the misdelivery slow path | `test_checker`, `test_top_rx_corners`, `test_top_rx_misdelivery`, `test_top_rx_beyond_limit` |
| Statistics: per-flow counters, latency histogram, port counters, snapshot at a programmed time | `test_stats`, `test_top_snapshot`, `test_top_rx_snapshot` |
| Register file and indirect tables | `test_control`, `test_top_registers`, `test_top_register_pairs`, `test_top_table_paths` |
| Sticky errors, error mask and `irq_o` | `test_control`, `test_top_errors`, `test_top_rx_late_merge` |
| Reset in mid-traffic and during the initialization sweep, first cycle of every port after reset and after the sweep | `test_top_reset` |

## Running

Everything runs from the repository root. Python packages are in
`requirements.txt`. The tools the flow calls and their versions are listed in
[tools/README.rst](tools/README.rst).

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped configuration |
| `make elab` | synthesis lint that refuses latches, loops, undriven and multiply driven nets |
| `make test` | every cocotb test on Verilator and on the simulator, with a random start state, but the long sets (`SIM=`, `TESTS=`, `SEED=`, `LONG=`) |
| `make test-long` | the long parameter sets, which CI leaves out, on both simulators |
| `make formal` | SymbiYosys proofs of [formal/](formal/README.rst) |
| `make coverage` | the first parameter set of each test module on Verilator with line, branch and cover-point coverage |
| `make mutants MUTANT_UNITS="..."` | the RTL mutants of [dv/mutants.tsv](dv/mutants.tsv), deliberate test bugs applied to copies of `rtl/`, with the equivalence proofs of `formal/mutants/`, `MUTANT_JOBS` at a time (the core count by default) |
| `make synth` | synthesis of the default configuration, ASAP7 slow corner, 384 MHz |
| `make synth-unit UNIT=unit` | synthesis of one unit as the top, same corner, clock and port budgets |
| `make synth-sched` | synthesis of one port's flow scheduler alone, same corner and clock, with the worst slack by unit |
| `make pnr PNR_UNIT=unit` | synthesis and layout of one unit at the smallest configuration, and its figures (see Layout) |
| `make pnr-equiv PNR_UNIT=unit` | the routed netlist of that unit proved equal to its RTL (after `make pnr`) |
| `make netlist-test` | the synthesis netlist of the whole top at the smallest configuration runs `BackToBack64` in the simulator from X |
| `bash .ci/run` | the CI run: install, lint, test, elab, formal, coverage, mutants |

`make test` runs every parameter set on both simulators except the long ones,
which `make test-long` runs (`LONG=` gives them to `make test` as well). A
test module lists its long sets in `LONG_SETS`, never its first set, so every
module keeps a case in CI. The long sets are the 512-flow sets of `test_sched`
and `test_sched_long`. `make coverage` runs the first set of each test module
on Verilator, in builds that carry the same assertions as those of `make
test`.

The CI run gives the simulator every set except the long ones, runs `make
coverage` once, and takes the simulator's results as the baseline of the
mutants. On six cores or more it starts coverage after lint, beside the
simulator's tests, elaboration and formal. Coverage builds its Verilator
designs three at a time beside its cases, the largest design first
(`COV_PREBUILD`), and its models compile their fast C++ files at `-O1`
(`COV_OPT`) and their slow files unoptimized. Its workers take the unit cases
first, while those builds run, and then the top-level cases, each longest
first by their time limits. On fewer cores every step runs alone. The mutants
run on the simulator after coverage has ended, those of the top-level and long
tests first. Every check and every case of the serial run is kept. `make
formal` runs as many proof tasks at a time as there are cores, and limits each
process of a task by its processor time, so a loaded machine does not stop a
proof. Each step prints its wall and processor time.

A clean-clone CI run with an empty HOME, limited to four cores of this
machine, took 3,177 s and passed 194 checks: lint 222 s (747 s of processor
time), the simulator's tests 682 s (2,545 s), elaboration 7 s, formal 617 s
(2,249 s), coverage 1,461 s (5,724 s, 41 cases) and mutants 177 s (555 s)
(`bash .ci/run`).

## Parameters

| Parameter | Values | Default |
|---|---|---|
| `NUM_PORTS` | 2, 4, 8 | 8 |
| `FLOWS_PER_PORT` | 64 to 512 | 512 |
| `WINDOW` | 32, 64, 128 | 64 |

## Layout

The layout is the stock OpenROAD flow scripts under the router, on the
synthesis netlist, with ASAP7 and its register-file macros (`fakeregfile`),
at 384 MHz, timed at the slow (WC) and fast (BC) corners. Its settings are
`syn/config.mk` and its constraints `syn/jtg_top.sdc`, which gives every port
a minimum and a maximum input or output delay.

The block is far larger than the 40,000 cells that one layout takes. Even the
smallest configuration (`NUM_PORTS` 2, `FLOWS_PER_PORT` 64, `WINDOW` 32)
synthesizes to 501,531 cells (`make netlist-test`), so the block is laid out
unit by unit at that configuration, from the same settings and constraints,
and each unit's ports get the same budget as the top's ports. The scheduler
(150,931 cells by `make pnr-synth PNR_UNIT=jtg_sched`) is laid out by its
parts. `make pnr` fails unless every net is routed, the router leaves no DRC
violation and no setup or hold slack is negative at either corner.
`scripts/pnr_report.py` reads the figures from the flow's reports.

Five units have settings of their own, whose reasons are given in the design
manual (Jasmine-TG design, section Layout settings). The control unit and the
select stage take a die sized by their pins (`syn/config.mk`). The wheel's
register files are moved onto the track grid and their pin edges kept free of
vias from the layer above (`unit_flow_jtg_sched_wheel` in the Makefile). The
queue and the holding set repair hold a second time after the clock tree
(`unit_flow_jtg_sched_queue`, `unit_flow_jtg_sched_hold`).

Every row below is measured by `make pnr PNR_UNIT=unit` and `make pnr-equiv
PNR_UNIT=unit` on the RTL of revision `RELEASE_REV`. Cells exclude fill and
tap cells, and are counted after layout, with the clock tree and the repair
buffers.

| Unit | Cells | Area (um2) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | Unrouted | Routed netlist equal to RTL |
|---|---|---|---|---|---|---|---|---|---|
| `jtg_builder` | 10,837 | 1,526 | 202.9 | 38.2 | 928.5 | 14.9 | 0 | 0 | proved |
| `jtg_verifier` | 14,391 | 2,048 | 809.0 | 32.0 | 1,011.7 | 11.7 | 0 | 0 | proved |
| `jtg_checker` | 26,907 | 5,150 | 653.5 | 27.0 | 1,596.4 | 28.6 | 0 | 0 | proved |
| `jtg_slowpath` | 11,506 | 1,647 | 1,172.4 | 30.4 | 1,526.4 | 14.1 | 0 | 0 | proved |
| `jtg_stats` | 64,118 | 17,817 | 378.0 | 29.2 | 955.4 | 17.8 | 0 | 0 | proved |
| `jtg_control` | 22,605 | 2,886 | 1,393.7 | 44.7 | 1,594.7 | 31.8 | 0 | 0 | proved |
| `jtg_credit` | 7,306 | 880 | 716.5 | 35.2 | 895.1 | 12.1 | 0 | 0 | proved |
| `jtg_timebase` | 6,128 | 888 | 669.1 | 55.0 | 1,307.4 | 12.4 | 0 | 0 | proved |
| `jtg_sched_form` | 23,356 | 4,865 | 142.7 | 29.4 | 596.4 | 21.6 | 0 | 0 | proved |
| `jtg_sched_profile` | 10,702 | 2,889 | 403.6 | 44.8 | 727.8 | 39.1 | 0 | 0 | proved |
| `jtg_sched_slip` | 1,534 | 645 | 516.3 | 42.0 | 1,433.4 | 16.2 | 0 | 0 | proved |
| `jtg_sched_queue` | 2,197 | 270 | 808.1 | 70.0 | 929.2 | 17.7 | 0 | 0 | proved |
| `jtg_sched_links` | 10,230 | 1,169 | 588.3 | 128.2 | 819.9 | 49.0 | 0 | 0 | proved |
| `jtg_sched_order` | 63,658 | 6,963 | 241.0 | 50.2 | 1,074.5 | 36.1 | 0 | 0 | proved |
| `jtg_sched_select` | 8,889 | 995 | 219.5 | 71.8 | 649.3 | 16.1 | 0 | 0 | proved |
| `jtg_sched_hold` | 2,949 | 336 | 1,468.3 | 68.5 | 1,650.9 | 17.1 | 0 | 0 | proved |
| `jtg_sched_fields` | 14,374 | 2,046 | 60.0 | 41.2 | 554.1 | 40.6 | 0 | 0 | proved |
| `jtg_sched_wheel` | 32,464 | 19,924 | 228.4 | 54.6 | 680.7 | 25.8 | 0 | 0 | proved |

The random gap logic (`jtg_sched_gap`) has no register of its own and is
instantiated in the formation, so it is laid out as part of `jtg_sched_form`,
between the formation's registers, and has no row. The formation arrays
(`jtg_sched_fields`) are instantiated in the formation as well, so the
formation's row includes them, beside a row of their own. The commit stage,
the due store and the cell store sit in the scheduler's own module and are in
no row. The order stage (50,519 cells by `make pnr-synth
PNR_UNIT=jtg_sched_order`) is past the 40,000 cells of one layout and routes
clean. A path that runs through logic on both sides of a unit boundary is
timed in full only by synthesis of the top (see the known issues).

## Measured results

| Target | Result | Measured by |
|---|---|---|
| First beat accepted 0 or 1 cycle after its ideal time, with credit and no collision | every accept cycle equal to the model's, zero slip for a flow at gap equal to its cell time | `make test` (`test_top_constant_rate`, `test_top_back_to_back`) |
| Over any 10,000 consecutive cells a flow is within one cell of its exact count | worst deviation one cell (+1) over every 10,000-cell window, with a span error under one cycle; 0 cells for constant rate at gap 2.7183, +1 for on/off bursts and for ramps held at their limit | `make test` (`test_top_rate`) |
| Every recorded slip matches the model | slip table equal to the model on every flow of every top-level transmit test | `make test` |
| Eight ports, back-to-back 64-byte cells, one cell in eight misdelivered, no overrun, no unclassified cell | met on the default configuration, with aligned bursts | `make test` (`test_top_rx_misdelivery`) |
| Every latency equal to the model's to the 2^-16 ns unit, including across a step | met | `make test` (`test_top_latency`, `test_top_rx_classes`) |
| A cell lagging its due by more than 2^31 cycles is still ordered and sent correctly | the scheduler's due compares proved exact for any two run cycles less than 2^47 apart, across 2^47 and 2^48 | `make formal` (`jtg_sched_compare`) |
| The slow path moves records in arrival order to their own bank, loses and duplicates none, and delivers each within its bound | full proof by k-induction at 2 ports and 2 flows a port | `make formal` (`jtg_slowpath`) |
| Every enabled flow is linked exactly once in the scheduler, none is lost or linked twice, and a due offer with credit is committed | bounded proof to 26 cycles at 4 flows, 2 channels and a 32-slot fine wheel, with flow writes held off until the scan runs | `make formal` (`jtg_sched_list`) |
| Line and branch coverage at least 90%, every cover point of the test plan hit | 99.9% of lines (2,940 of 2,944), 99.2% of branches (1,090 of 1,099), 23 of 23 cover points | `make coverage` in `.ci/run`, every case of its list |
| RTL mutants killed by the named test | 29 of 32 killed, 2 proved equivalent (`verifier.01`, `sched.05`), 1 waived as equivalent (`sched.08`), none open | `make mutants` in `.ci/run`, every row |
| Snapshot copy within 4,096 cycles | about 180 cycles (2 ports, 256 flows) and 250 cycles (default), worst 2,126 at full load on one flow in the unit test | `make test` (`test_top_rx_snapshot`, `test_stats`) |
| 384 MHz (2,604 ps) at the ASAP7 slow corner, default configuration | not met: the flow scheduler misses (see Synthesis below), every other unit meets by the synthesis estimate | `make synth`, `make synth-unit` |

### Synthesis

Synthesis maps the default configuration (8 ports, 512 flows a port, window
64, register-file macros) to the ASAP7 slow corner at 2,604 ps with the
constraints of `syn/jtg_top.sdc`. Two slack figures are reported. The timing
report takes an ideal clock and wires by fan-out, before any repair. The
estimate is the synthesis tool's model of the layout (wires, clock tree and
port buffers), which it optimizes against, so a met unit shows a small
positive estimate. `make synth-unit UNIT=x` synthesizes one unit as the top
under the same constraints, so its ports get the chip's input and output
budgets of 30 % of the cycle each.

| Unit | Cells | Macros | Area (um2) | Slack, timing report (ps) | Slack, estimate (ps) | Worst path of the timing report | Slack in the whole design, timing report (ps), by `make synth` | Measured by |
|---|---|---|---|---|---|---|---|---|
| `jtg_sched` | 307,607 | 126 | 75,497 | -840.9 | 33 | `run_cycle_q` through the wheel's scan to a scan copy's `read_bank_q`, 25 cells (see the known issues) | -2,386.7, in the same scan | `make synth-unit UNIT=jtg_sched` |
| `jtg_builder` | 9,337 | 0 | 1,420 | -93.3 | 3.9 | input `tx_corr_i` to the stamp sum `stamp_time_q`, 40 cells | -1,023.1, from the scheduler's run cycle register to the slip `slip_q` | `make synth-unit UNIT=jtg_builder` |
| `jtg_verifier` | 12,277 | 0 | 1,832 | 454.6 | 75.3 | `in_cell_q` to `crc_q` | 523.4 | `make synth-unit UNIT=jtg_verifier` |
| `jtg_timebase` | 3,744 | 0 | 691 | 315.3 | 458.8 | input `arm_i` to an event's `low_reached_q` | 394.1 | `make synth-unit UNIT=jtg_timebase` |
| `jtg_credit` | 23,597 | 0 | 3,024 | 107.9 | 274.6 | input `port_idle_i` to a port's drain counter `drain_q`, 29 cells | 450.0 | `make synth-unit UNIT=jtg_credit` |
| `jtg_control` | 39,747 | 0 | 5,414 | 982.4 | 646.3 | input `stats_table_rsp_i` to the table read data | 222.2 | `make synth-unit UNIT=jtg_control` |
| `jtg_checker` | 8,930 | 14 | 4,865 | 328.7 | 101.6 | slow-path queue head to the write address of the own-port queue | 23.3 | `make synth-unit UNIT=jtg_checker` |
| `jtg_slowpath` | 42,431 | 0 | 6,146 | 126.7 | 128.0 | stage read pointer to `move_record_q` | 464.2 | `make synth-unit UNIT=jtg_slowpath` |
| `jtg_stats` | 52,642 | 58 | 24,120 | 193.2 | 19.4 | input `rx_event_i` to a port counter's snapshot `snap_q` | 114.9 | `make synth-unit UNIT=jtg_stats` |

The builder's miss in the timing report of its unit is on an input that flops
of the time base drive in the chip, so its 30 % budget is a unit-level
artefact, and the estimate meets it. The whole-design column and the table
below come from one `make synth`.

The whole design is measured by `make synth`, which writes the worst path
ending in each unit to `build/synth/summary.txt` and
`build/synth/timing_units.rpt`, and the worst 20,000 failing endpoints to
`build/synth/failing.rpt`.

| Figure | Value | Measured by |
|---|---|---|
| Cells | 3,194,485, of which 524,375 flip-flops | `make synth` |
| Macros | 1,584 | `make synth` |
| Area | 877,842 um2 | `make synth` |
| Worst slack, timing report | -2,386.7 ps, a scheduler's run cycle register through the wheel's scan to `scan_live_q`, 18 levels | `make synth` |
| Worst slack, estimate | -42.2 ps, ending at a link store write (`link_next_o`) | `make synth` |
| Failing endpoints outside the scheduler | the builder only (95 endpoints, worst -1,023.1 ps), on paths from the scheduler's run cycle register to the slip `slip_q` | `make synth` |

### Netlist simulation

The synthesis netlist of the whole top at the smallest configuration runs the
top-level test `BackToBack64` in the simulator in four states from X, with the
PDK's cell models (`make netlist-test`). Every top-level test checks in a
four-state run that the control outputs (every valid, ready and `irq_o`) are
known from reset on. The netlist (501,531 cells) passes, control outputs
included, in a simulation of 37 minutes.

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
