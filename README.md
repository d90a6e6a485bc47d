# Jasmine-TG

Jasmine-TG is a cell-fabric traffic generator and analyzer. It sends cells from
4,096 tagged flows on eight 256-bit AXI4-Stream link ports at 384 MHz, paced by
per-flow profiles under credit flow control, and classifies every arriving cell at
line rate as in order, reordered, duplicate or beyond the window, with per-flow
loss, payload bit errors and latency against a 64-bit time base in units of
2^-16 ns. Software programs it through a 32-bit AXI4-Lite port.

The ports, registers, cell format and every rule the testbench checks are
specified in [doc/interface.rst](doc/interface.rst). The register header for
software is [sw/jtg_regs.h](sw/jtg_regs.h).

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
   | queues, choice|       +-------------------+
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
| Emission rule: two-level timing wheel (1,024 fine and 1,024 coarse slots), wheel, holding and late queues per channel, choice two cycles ahead, each first-beat accept cycle equal to the model's | `test_sched`, `test_top_constant_rate`, `test_top_back_to_back`, `test_top_profiles` |
| Profiles: constant, on/off bursts, linear ramp, uniform random, credit-paced, 48.24 ideal times, shadow tables applied at a programmed time | `test_sched`, `test_top_profiles` |
| Per-flow slip statistics | `test_sched`, top-level tests (slip table against the model) |
| Credits: counters, sideband, overflow, starvation, quiesce and resynchronize | `test_credit`, `test_top_credits`, `test_top_profiles` |
| Time base: 32.32 increment, step adjust with epochs, corrections, programmed-time events | `test_timebase`, `test_control`, `test_top_latency` |
| Receive verifier: framing, header, CRC, bit errors, latency with epoch correction | `test_builder_verifier`, `test_top_classes`, `test_top_rx_classes` |
| Sequence checker: window of 32, 64 or 128, arrival-order merge with the misdelivery slow path | `test_checker`, `test_top_rx_corners`, `test_top_rx_misdelivery` |
| Statistics: per-flow counters, latency histogram, port counters, snapshot at a programmed time | `test_stats`, `test_top_snapshot`, `test_top_rx_snapshot` |
| Register file and indirect tables | `test_control`, `test_top_registers` |

## Running

Everything runs from the repository root. Python packages are in
`requirements.txt`. The tools the flow calls and their versions are listed in
[tools/README.rst](tools/README.rst).

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped configuration |
| `make elab` | synthesis lint that refuses latches, loops, undriven and multiply driven nets |
| `make test` | every cocotb test on Verilator and on the simulator, with a random start state (`SIM=`, `TESTS=`, `SEED=`) |
| `make formal` | SymbiYosys proofs of [formal/](formal/README.rst) |
| `make coverage` | the tests on Verilator with line, branch and cover-point coverage |
| `make mutants MUTANT_UNITS="..."` | the RTL mutants of [dv/mutants.tsv](dv/mutants.tsv), deliberate test bugs applied to copies of `rtl/` |
| `make synth` | synthesis of the default configuration, ASAP7 slow corner, 384 MHz |
| `make synth-sched` | synthesis of one port's flow scheduler alone, same corner and clock, with the worst slack by unit |
| `bash .ci/run` | the CI run: install, lint, test, elab, formal, coverage, mutants |

The CI run gives Verilator the first parameter set of each test module and the
simulator every set. `make test` alone runs every set on both.

Parameters are `NUM_PORTS` (2, 4, 8), `FLOWS_PER_PORT` (64 to 512) and `WINDOW`
(32, 64, 128). The default is 8, 512 and 64.

## Measured results

| Target | Result | Measured by |
|---|---|---|
| First beat accepted 0 or 1 cycle after its ideal time, with credit and no collision | every accept cycle equal to the model's, zero slip for a flow at gap equal to its cell time | `make test` (`test_top_constant_rate`, `test_top_back_to_back`) |
| Every recorded slip matches the model | slip table equal to the model on every flow of every top-level transmit test | `make test` |
| Eight ports, back-to-back 64-byte cells, one cell in eight misdelivered, no overrun, no unclassified cell | met on the default configuration, with aligned bursts | `make test` (`test_top_rx_misdelivery`) |
| Every latency equal to the model's to the 2^-16 ns unit, including across a step | met | `make test` (`test_top_latency`, `test_top_rx_classes`) |
| A cell lagging its due by more than 2^31 cycles is still ordered and sent correctly | the scheduler's due compares proved exact for any two run cycles less than 2^47 apart, across 2^47 and 2^48 | `make formal` (`jtg_sched_compare`) |
| RTL mutants killed by the named test | 24 of 29 killed, 2 waived as equivalent, 3 open (see known issues) | `make mutants` (22 kills), then the same script on the two rows whose tests were extended |
| Snapshot copy within 4,096 cycles | about 180 cycles (2 ports, 256 flows) and 250 cycles (default), worst 2,126 at full load on one flow in the unit test | `make test` (`test_top_rx_snapshot`, `test_stats`) |

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
