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

Release 1.0 is the RTL of revision 730ccdc. The RTL to be released next is
that of revision e6d1f61. On e6d1f61 the whole design misses the 384 MHz clock
at the ASAP7 slow corner by the timing report, by 122.4 ps on 49 endpoints of
the select stage of one port, and meets it by the synthesis estimate with
72.3 ps (`make synth`, see Synthesis and the known issues). Every unit of the
layout list routes with no DRC violation, meets setup, hold, recovery and
removal at both corners and is proved equal to its RTL (`make pnr`, `make
pnr-equiv`; the units whose logic is the same as in ac3a492, 85b93bf or
ca53fbd were laid out there), and the synthesis netlist of the smallest
configuration passes a top-level test from X (`make netlist-test`).

The CI steps (`make lint`, `make test`, `make elab`, `make formal`, `make
coverage` and `make mutants`) ran on de22b79, which has the RTL of e6d1f61
(see Running). Every unit and feature of the requirements is built and runs at
the top level, and no data corruption is known. A stale cell that wins a choice
with credit is dropped in its place, and the cycle after it chooses nothing, so
a cell due just then can go one cycle late (see the known issues).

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
| Emission rule: two-level timing wheel (1,024 fine and 1,024 coarse slots), wheel, holding and late queues per channel, choice two cycles ahead, each first-beat accept cycle equal to the model's | `test_sched`, `test_sched_links`, `test_top_constant_rate`, `test_top_back_to_back`, `test_top_profiles`, `test_top_full_ports`, `test_top_sched_hazards`, `test_top_start_writes`, `test_top_wheel_migration` |
| Profiles: constant, on/off bursts, linear ramp, uniform random, credit-paced, 48.24 ideal times, shadow tables applied at a programmed time, profile state kept across applies | `test_sched`, `test_top_profiles`, `test_top_profile_state` |
| Per-flow slip statistics | `test_sched`, top-level tests (slip table against the model) |
| Credits: counters, sideband, overflow, starvation, quiesce and resynchronize | `test_credit`, `test_top_credits`, `test_top_credit_recovery`, `test_top_starvation`, `test_top_profiles` |
| Time base: 32.32 increment, step adjust with epochs, corrections, programmed-time events | `test_timebase`, `test_control`, `test_top_latency`, `test_top_time_steps` |
| Receive verifier: framing by `tlast` with any idle cycles between beats, header, CRC, bit errors, latency with epoch correction | `test_builder_verifier`, `test_top_classes`, `test_top_rx_classes`, `test_top_rx_corners` |
| Sequence checker: window of 32, 64 or 128, merge in order of last beats with the misdelivery slow path | `test_checker`, `test_top_rx_corners`, `test_top_rx_misdelivery`, `test_top_rx_beyond_limit` |
| Statistics: per-flow counters, latency histogram, port counters, snapshot at a programmed time | `test_stats`, `test_top_snapshot`, `test_top_rx_snapshot`, `test_top_clear_snapshot`, `test_top_rx_corners` |
| Register file and indirect tables, transmit flow writes during a run, stale cells dropped without credit and purged from anywhere in their queue | `test_control`, `test_sched`, `test_sched_links`, `test_top_registers`, `test_top_register_pairs`, `test_top_table_paths`, `test_top_cov_flow_write`, `test_top_sched_hazards`, `test_top_stale_drops` |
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
test`. It fails unless lines and branches each reach 90 %, every cover point
of the test plan (Jasmine-TG test plan, section Cover points) is in the data
and hit, and every rule of `dv/coverage_exclusions.txt` matches a line that
carries a coverage point.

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

A clean-clone CI run on de22b79 (the RTL of e6d1f61) with an empty HOME, on
eight cores (`bash .ci/run`), took 2,483 s and passed 228 checks: lint 331 s
(1,351 s of processor time), the simulator's tests 797 s (3,446 s, 175 cases),
elaboration 13 s, formal 1,235 s (10,824 s), coverage beside them 2,045 s
(14,277 s, 44 cases) and mutants 100 s (525 s). A netlist synthesis and
simulation ran beside it on the same machine for part of that time. No run on
two cores was made.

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
a minimum and a maximum input or output delay. The only exception is the
top's `rst_ni`, whose path into the reset synchronizer is not timed. A unit's
`rst_ni` comes from the synchronizer's output register, so it keeps the port
delays and the recovery and removal of its asynchronous clears are timed.

The block is far larger than the 40,000 cells that one layout takes. Even the
smallest configuration (`NUM_PORTS` 2, `FLOWS_PER_PORT` 64, `WINDOW` 32)
synthesizes to 615,783 cells (`make netlist-test` on e6d1f61), so the block
is laid out unit by unit at that configuration, from the same settings and
constraints, and each unit's ports get the same budget as the top's ports. The scheduler
is laid out by its parts, and its own module holds only their instances.
`make pnr` fails unless every net is routed, the router leaves no DRC
violation and no setup, hold, recovery or removal slack is negative at either
corner.
`scripts/pnr_report.py` reads the figures from the flow's reports.

Six units have settings of their own, whose reasons are given in the design
manual (Jasmine-TG design, section Layout settings). The control unit, the
select stage and the scheduler's run unit take a die sized by their pins
(`syn/config.mk`). The wheel's register files are moved onto the track grid
and their pin edges kept free of vias from the layer above, and its cells are
placed at a lower density (`unit_flow_jtg_sched_wheel` in the Makefile). The
queue and the holding set repair hold a second time after the clock tree
(`unit_flow_jtg_sched_queue`, `unit_flow_jtg_sched_hold`).

Every row below is measured by `make pnr PNR_UNIT=unit` and `make pnr-equiv
PNR_UNIT=unit`, with the constraints that time the recovery and removal of
each unit's asynchronous clears. The rows of the queues, the order stage and
the select stage come from the RTL of e6d1f61, those of the wheel, the next
pointers, the commit stage, the purge unit, the flow table unit and the
formation from that of ac3a492, those of the slip unit, the formation arrays and
the run unit from that of 85b93bf, and the others from that of ca53fbd, whose
logic of those units is the same. Every unit meets every check at both
corners and its routed netlist is proved equal to its RTL. Cells exclude fill
and tap cells, and are counted after layout, with the clock tree and the
repair buffers. Clears counts the registers that `rst_ni` clears or sets
asynchronously.

| Unit | Cells | Clears | Area (um2) | WC setup (ps) | WC hold (ps) | WC recovery (ps) | WC removal (ps) | BC setup (ps) | BC hold (ps) | BC recovery (ps) | BC removal (ps) | DRC | Unrouted | Routed netlist equal to RTL |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `jtg_builder` | 11,348 | 369 | 1,632 | 424.5 | 42.6 | 1,619.0 | 85.2 | 963.1 | 16.2 | 1,745.1 | 89.3 | 0 | 0 | proved |
| `jtg_verifier` | 14,185 | 77 | 2,023 | 803.9 | 28.8 | 1,790.6 | 32.0 | 1,011.9 | 12.4 | 1,816.1 | 72.1 | 0 | 0 | proved |
| `jtg_checker` | 28,920 | 701 | 5,495 | 779.0 | 30.8 | 1,700.5 | 50.1 | 1,571.9 | 25.5 | 1,785.4 | 65.6 | 0 | 0 | proved |
| `jtg_slowpath` | 11,601 | 83 | 1,656 | 1,236.3 | 34.5 | 1,835.9 | 39.9 | 1,553.9 | 11.9 | 1,843.7 | 76.0 | 0 | 0 | proved |
| `jtg_stats` | 64,601 | 990 | 17,814 | 312.7 | 28.8 | 1,369.9 | 94.2 | 823.7 | 17.5 | 1,624.5 | 82.4 | 0 | 0 | proved |
| `jtg_control` | 22,463 | 2,241 | 2,866 | 1,413.6 | 28.1 | 1,489.0 | 74.1 | 1,613.7 | 16.4 | 1,680.2 | 84.2 | 0 | 0 | proved |
| `jtg_credit` | 7,355 | 682 | 886 | 713.6 | 45.8 | 1,547.6 | 106.8 | 892.4 | 12.4 | 1,697.2 | 110.0 | 0 | 0 | proved |
| `jtg_timebase` | 6,009 | 1,282 | 878 | 666.1 | 56.7 | 1,589.1 | 64.8 | 1,292.0 | 13.4 | 1,711.3 | 89.9 | 0 | 0 | proved |
| `jtg_sched_run` | 2,969 | 129 | 293 | 674.9 | 38.0 | 1,733.4 | 83.7 | 859.9 | 17.2 | 1,782.9 | 105.3 | 0 | 0 | proved |
| `jtg_sched_commit` | 26,937 | 13 | 3,899 | 461.3 | 37.4 | 1,849.7 | 52.5 | 768.4 | 18.7 | 1,858.1 | 71.6 | 0 | 0 | proved |
| `jtg_sched_form` | 29,136 | 660 | 5,627 | 151.8 | 38.1 | 1,631.9 | 43.7 | 618.8 | 18.3 | 1,754.8 | 66.2 | 0 | 0 | proved |
| `jtg_sched_table` | 6,708 | 268 | 762 | 172.8 | 69.5 | 1,783.2 | 110.0 | 638.1 | 15.8 | 1,809.6 | 111.2 | 0 | 0 | proved |
| `jtg_sched_profile` | 10,760 | 132 | 2,899 | 434.2 | 26.9 | 1,813.9 | 50.6 | 735.6 | 17.3 | 1,825.5 | 84.9 | 0 | 0 | proved |
| `jtg_sched_slip` | 2,820 | 5 | 789 | 1,360.9 | 76.0 | 1,859.6 | 70.8 | 1,482.5 | 14.3 | 1,845.1 | 92.1 | 0 | 0 | proved |
| `jtg_sched_queue` | 2,456 | 244 | 296 | 701.2 | 76.9 | 1,790.8 | 112.1 | 878.1 | 16.1 | 1,811.0 | 115.8 | 0 | 0 | proved |
| `jtg_sched_links` | 10,425 | 87 | 1,352 | 455.0 | 42.7 | 1,608.4 | 75.4 | 765.7 | 45.6 | 1,733.6 | 88.6 | 0 | 0 | proved |
| `jtg_sched_order` | 82,260 | 198 | 8,619 | 115.5 | 56.0 | 1,630.5 | 96.9 | 578.7 | 42.8 | 1,753.1 | 85.6 | 0 | 0 | proved |
| `jtg_sched_select` | 14,165 | 9 | 1,675 | 166.9 | 36.1 | 1,868.8 | 53.3 | 618.5 | 12.1 | 1,856.2 | 79.3 | 0 | 0 | proved |
| `jtg_sched_hold` | 3,442 | 6 | 381 | 1,367.7 | 72.3 | 1,856.7 | 73.4 | 1,605.1 | 16.4 | 1,843.7 | 95.0 | 0 | 0 | proved |
| `jtg_sched_fields` | 13,419 | 192 | 1,983 | 171.8 | 29.9 | 1,767.4 | 35.0 | 617.0 | 20.8 | 1,799.4 | 75.8 | 0 | 0 | proved |
| `jtg_sched_wheel` | 34,686 | 3,445 | 20,468 | 265.2 | 48.1 | 1,176.0 | 186.1 | 703.9 | 21.1 | 1,523.2 | 125.1 | 0 | 0 | proved |
| `jtg_sched_purge` | 13,206 | 114 | 1,926 | 532.6 | 31.4 | 1,809.9 | 33.7 | 807.8 | 40.7 | 1,835.7 | 72.0 | 0 | 0 | proved |

The random gap logic (`jtg_sched_gap`) has no register of its own and is
instantiated in the formation, so it is laid out as part of `jtg_sched_form`,
between the formation's registers, and has no row. The formation arrays
(`jtg_sched_fields`) are instantiated in the formation as well, so the
formation's row includes them, beside a row of their own. The run cycle copies
(`jtg_run_cycle`) are laid out in the units that hold them. The order stage and
the statistics are past the 40,000 cells of one layout and route clean. A path
that runs through logic on both sides of a unit boundary is timed in full only
by synthesis of the top (see the known issues).

## Measured results

The rows measured by `make test`, `make formal`, `make coverage` and `make
mutants` come from a run of `.ci/run` on a clean clone of de22b79 (the RTL of
e6d1f61) on eight cores, which passed 228 checks in 2,483 s, and the clock
from `make synth`.

| Target | Result | Measured by |
|---|---|---|
| First beat accepted 0 or 1 cycle after its ideal time, with credit and no collision | every accept cycle equal to the model's, zero slip for a flow at gap equal to its cell time | `make test` (`test_top_constant_rate`, `test_top_back_to_back`) |
| Over any 10,000 consecutive cells a flow is within one cell of its exact count | worst deviation one cell (+1) over every 10,000-cell window, with a span error under one cycle; 0 cells for constant rate at gap 2.7183, +1 for on/off bursts and for ramps held at their limit | `make test` (`test_top_rate`) |
| Every recorded slip matches the model | slip table equal to the model on every flow of every top-level transmit test | `make test` |
| Eight ports, back-to-back 64-byte cells, one cell in eight misdelivered, no overrun, no unclassified cell | met on the default configuration, with aligned bursts | `make test` (`test_top_rx_misdelivery`) |
| Every latency equal to the model's to the 2^-16 ns unit, including across a step | met | `make test` (`test_top_latency`, `test_top_rx_classes`) |
| A cell lagging its due by more than 2^31 cycles is still ordered and sent correctly | the scheduler's due compares proved exact for any two run cycles less than 2^47 apart, across 2^47 and 2^48 | `make formal` (`jtg_sched_compare`) |
| The slow path moves records in arrival order to their own bank, loses and duplicates none, and delivers each within its bound | full proof by k-induction at 2 ports and 2 flows a port | `make formal` (`jtg_slowpath`) |
| Every enabled flow is linked exactly once in the scheduler, none is lost or linked twice, and a due offer with credit is committed | bounded proof to 26 cycles at 4 flows, 2 channels and a 32-slot fine wheel, with flow writes held off until the scan runs; no purge behind a head falls within the bound | `make formal` (`jtg_sched_list`) |
| Line and branch coverage at least 90%, every cover point of the test plan hit, every exclusion used | 99.7% of lines (3,462 of 3,472), 99.2% of branches (1,289 of 1,300), 23 of 23 cover points, each of the 9 exclusion rules matching lines with coverage points | `make coverage` in `.ci/run` on de22b79, every case of its list (44 cases) |
| RTL mutants killed by the named test | 33 of 35 killed, 2 proved equivalent (`verifier.01`, `sched.05`), none waived or open | `make mutants` in `.ci/run` on de22b79, every row |
| Snapshot copy within 4,096 cycles | 177 cycles (2 ports, 256 flows) and 249 cycles (default), worst 1,959 at full load on one flow in the unit test | `make test` (`test_top_rx_snapshot`, `test_stats`) |
| 384 MHz (2,604 ps) at the ASAP7 slow corner, default configuration | missed: -122.4 ps by the timing report on 49 endpoints of the select stage of ports 4 and 5, met by the estimate with +72.3 ps (see Synthesis below and the known issues) | `make synth` on e6d1f61 |

### Synthesis

Synthesis maps the default configuration (8 ports, 512 flows a port, window
64, register-file macros) to the ASAP7 slow corner at 2,604 ps with the
constraints of `syn/jtg_top.sdc`. Two slack figures are reported. The timing
report takes an ideal clock and wires by fan-out. The estimate is the
synthesis tool's model of the layout (wires, clock tree and port buffers),
which it optimizes against. `make synth` and `make synth-unit` build the
buffer trees of every net to 16 or more data pins in synthesis, where
synthesis would otherwise leave them to layout and the timing report would
time them unbuffered, and aim at paths 5 % shorter than the period (tools
README, Settings). The synthesis before layout keeps the default settings.
`make synth-unit UNIT=x` synthesizes one unit as the top under the same
constraints, so its ports get the chip's input and output budgets of 30 % of
the cycle each.

| Unit | Cells | Macros | Area (um2) | Slack, timing report (ps) | Slack, estimate (ps) | Worst path of the timing report | Slack in the whole design, timing report (ps), by `make synth` on e6d1f61 | Measured by |
|---|---|---|---|---|---|---|---|---|
| `jtg_sched` | 367,120 | 130 | 84,380 | -70.9 | 71.5 | `u_queue.wheel_two_pick_o` (channel 0) to `u_select.sel_flow_o`, 46 levels | -122.4 | `make synth-unit UNIT=jtg_sched` on e6d1f61 |
| `jtg_builder` | 9,465 | 0 | 1,460 | 235.5 | 203.0 | `desc_i` to `staged_due_ok_q`, 32 levels | 279.8 | `make synth-unit UNIT=jtg_builder` on 154e2fd |
| `jtg_verifier` | 12,141 | 0 | 1,818 | 564.8 | 75.8 | `in_cell_q` to `crc_q`, 18 levels | 397.5 | `make synth-unit UNIT=jtg_verifier` on 154e2fd |
| `jtg_timebase` | 3,751 | 0 | 691 | 346.6 | 348.0 | `arm_i` to `g_event[1].u_event.low_reached_q`, 21 levels | 313.3 | `make synth-unit UNIT=jtg_timebase` on 154e2fd |
| `jtg_credit` | 23,572 | 0 | 3,024 | 392.9 | 416.2 | `port_idle_i` to `g_port[7].u_port.drain_q`, 24 levels | 441.3 | `make synth-unit UNIT=jtg_credit` on 154e2fd |
| `jtg_control` | 39,962 | 0 | 5,426 | 749.7 | 382.1 | `u_axil.read_addr_q` to `u_axil.rdata_q`, 24 levels | 515.3 | `make synth-unit UNIT=jtg_control` on 154e2fd |
| `jtg_checker` | 9,788 | 14 | 5,050 | 346.5 | 102.4 | `u_slow_queue.head_q` to `u_own_queue.stored_q`, 42 levels | 170.5 | `make synth-unit UNIT=jtg_checker` on 154e2fd |
| `jtg_slowpath` | 42,058 | 0 | 6,098 | 187.4 | 69.9 | `g_port[2].u_stage.read_pointer_q` to `bank_full_q`, 38 levels | 361.2 | `make synth-unit UNIT=jtg_slowpath` on 154e2fd |
| `jtg_stats` | 52,475 | 58 | 24,151 | 118.5 | 49.1 | `rx_event_i` to `u_ports.snap_q[8]`, 30 levels | 303.8 | `make synth-unit UNIT=jtg_stats` on 154e2fd |

The unit rows other than `jtg_sched` were measured on 154e2fd, whose RTL of
those units is that of e6d1f61. The
column of the whole design and the figures below come from `make synth`,
which writes the worst path ending in each unit to `build/synth/summary.txt`
and `build/synth/timing_units.rpt`, and the worst 20,000 failing endpoints to
`build/synth/failing.rpt`. On e6d1f61 it ran with two threads
(`SYNTH_THREADS=2`) in 18 minutes and needed 19.5 GB. With the default four threads it needs more
than 20 GB.

| Figure | Value | Measured by |
|---|---|---|
| Cells | 3,718,255, of which 560,546 registers | `make synth` on e6d1f61 |
| Macros | 1,616 | `make synth` on e6d1f61 |
| Area | 950,178 um2 | `make synth` on e6d1f61 |
| Worst slack, timing report | -122.4 ps, port 5, from the due of the cell in F1 (`u_form.f1_start_due_q`) through the order stage's compare of the popped head's next due and the select stage's search to the selection's due (`u_select.sel_due_o`), 43 levels | `make synth` on e6d1f61 |
| Worst slack, estimate | +72.3 ps, port 6, a holding entry's flow (`u_hold.flow_q`) through the select stage's search to the selection's due (`u_select.sel_due_o`) | `make synth` on e6d1f61 |
| Failing endpoints of the timing report | 49, bits of `u_select.sel_due_o` of ports 5 (48) and 4 (1) | `make synth` on e6d1f61 |

### Netlist simulation

The synthesis netlist of the whole top at the smallest configuration runs the
top-level test `BackToBack64` in the simulator in four states from X, with the
PDK's cell models (`make netlist-test`). Every top-level test checks in a
four-state run that the control outputs (every valid, ready and `irq_o`) are
known from reset on. On the RTL of e6d1f61 the netlist (615,783 cells)
passes, control outputs included, in 1,120 s of simulation for 23,486 ns of
simulated time.

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
