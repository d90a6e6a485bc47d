"""Flow scheduler at full load and over several laps of the coarse wheel.

The model and bench are those of the other scheduler tests.
"""

import random

import cocotb

from sched_bench import (
    CHANNELS,
    CONSTANT,
    Flow,
    full_credit,
    GAP_MAX,
    ON_OFF,
    ONE,
    PACED,
    Profile,
    RAMP,
    RANDOM,
    setup,
)

TOPLEVEL = "jtg_sched_harness"
SOURCES = [
    "rtl/jtg_pkg.sv",
    "rtl/jtg_ram_1r1w.sv",
    "rtl/jtg_run_cycle.sv",
    "rtl/jtg_prefix_adder.sv",
    "rtl/sched/jtg_sched_pkg.sv",
    "rtl/sched/jtg_sched_links.sv",
    "rtl/sched/jtg_sched_purge.sv",
    "rtl/sched/jtg_sched_wheel.sv",
    "rtl/sched/jtg_sched_queue.sv",
    "rtl/sched/jtg_sched_hold.sv",
    "rtl/sched/jtg_sched_order.sv",
    "rtl/sched/jtg_sched_select.sv",
    "rtl/sched/jtg_sched_profile.sv",
    "rtl/sched/jtg_sched_slip.sv",
    "rtl/sched/jtg_sched_gap.sv",
    "rtl/sched/jtg_sched_fields.sv",
    "rtl/sched/jtg_sched_table.sv",
    "rtl/sched/jtg_sched_form.sv",
    "rtl/sched/jtg_sched_run.sv",
    "rtl/sched/jtg_sched_commit.sv",
    "rtl/sched/jtg_sched.sv",
    "dv/tests/unit/jtg_sched_harness.sv",
]
INCLUDES = ["rtl"]
PARAMETER_SETS = [
    dict(PORT=0, NUM_PORTS=2, FLOWS_PER_PORT=64),
    dict(PORT=1, NUM_PORTS=2, FLOWS_PER_PORT=512),
]
TIMEOUT_S = 3600
# the 512-flow set runs in make test-long only
LONG_SETS = [1]


@cocotb.test()
async def test_full_load(dut):
    """Every flow of the port with mixed gaps, long gaps and coarse start offsets."""
    rng = random.Random(1)
    profiles = {
        0: Profile(CONSTANT, 64, 2 * ONE),
        1: Profile(CONSTANT, 128, 700 * ONE + 12345),
        2: Profile(CONSTANT, 256, 1500 * ONE + (ONE // 3)),
        3: Profile(CONSTANT, 96, 20000 * ONE + 777),
        4: Profile(CONSTANT, 64, 65535 * ONE + ONE - 1),
        5: Profile(ON_OFF, 64, 40 * ONE, 3000 * ONE, 0, 4),
        6: Profile(RAMP, 160, 300 * ONE, 2600 * ONE, 50 * ONE, 0),
        7: Profile(RANDOM, 200, 900 * ONE, 4000 * ONE, 0, 0),
        8: Profile(PACED, 64),
        9: Profile(RAMP, 64, 5000 * ONE, 100 * ONE, ((-250 * ONE) & GAP_MAX), 0),
    }
    bench = await setup(dut, profiles)
    flows = bench.flows_per_port
    for index in range(flows):
        profile = rng.choice([1, 1, 2, 2, 3, 4, 5, 6, 7, 9])
        if index == 5:
            profile = 0
        if index == 9:
            profile = 8
        offset = rng.choice([rng.randrange(0, 1000), rng.randrange(1000, 1 << 18)])
        await bench.set_flow(Flow(index, channel=rng.randrange(CHANNELS), profile=profile,
                                  offset=offset, seq=rng.getrandbits(32), seed=rng.getrandbits(32)))
    await bench.start(full_credit())
    await bench.run(300000)
    dut._log.info("checked %d choices", bench.checked)
    await bench.stop()
    await bench.check_slips(range(0, flows, max(1, flows // 16)))


@cocotb.test()
async def test_coarse_laps(dut):
    """Long gaps lap the coarse wheel more than four times."""
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 65535 * ONE + 123), 1: Profile(CONSTANT, 64, 40000 * ONE)})
    for index in range(0, min(bench.flows_per_port, 64)):
        await bench.set_flow(Flow(index, channel=index % 8, profile=index % 2,
                                  offset=(index * 4099) % (1 << 18)))
    await bench.start(full_credit())
    await bench.run(5 * (1 << 18) + 1000)
    laps = max(start for _, _, _, start in bench.model.choices) >> 18
    assert laps >= 4, laps
    dut._log.info("checked %d choices", bench.checked)
