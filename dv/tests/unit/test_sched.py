"""Flow scheduler of one port against a model of the emission rule.

The model follows the specification's emission rule with a builder stand-in
that presents a chosen cell at max(due, c + 2) once the port is free, with
tready always high. The testbench drives credit and builder readiness from
the model, so every choice of the scheduler is compared in the cycle it is
taken.
"""

import cocotb

from sched_bench import (
    ceil_ideal,
    CHANNELS,
    CONSTANT,
    Flow,
    full_credit,
    GAP_MAX,
    MASK32,
    ON_OFF,
    ONE,
    PACED,
    Profile,
    RAMP,
    RANDOM,
    setup,
    TABLE_PROFILE,
)

TOPLEVEL = "jtg_sched_harness"
SOURCES = [
    "rtl/jtg_pkg.sv",
    "rtl/jtg_ram_1r1w.sv",
    "rtl/sched/jtg_sched_pkg.sv",
    "rtl/sched/jtg_sched_links.sv",
    "rtl/sched/jtg_sched_wheel.sv",
    "rtl/sched/jtg_sched_queue.sv",
    "rtl/sched/jtg_sched_choice.sv",
    "rtl/sched/jtg_sched_profile.sv",
    "rtl/sched/jtg_sched_slip.sv",
    "rtl/sched/jtg_sched_gap.sv",
    "rtl/sched/jtg_sched_form.sv",
    "rtl/sched/jtg_sched.sv",
    "dv/tests/unit/jtg_sched_harness.sv",
    "formal/jtg_sched_list_props.sv",
]
INCLUDES = ["rtl", "formal"]
PARAMETER_SETS = [
    dict(PORT=0, NUM_PORTS=2, FLOWS_PER_PORT=64),
    dict(PORT=1, NUM_PORTS=2, FLOWS_PER_PORT=512),
]
TIMEOUT_S = 3600
# the 512-flow set runs in make test-long only
LONG_SETS = [1]


@cocotb.test()
async def test_back_to_back(dut):
    """One flow at gap = cell time and a credit-paced flow each leave back to back."""
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 2 * ONE), 1: Profile(PACED, 256)})
    await bench.set_flow(Flow(3, channel=2, profile=0, offset=100, seq=7))
    await bench.start(full_credit())
    await bench.run(600)
    starts = [start for _, flow, _, start in bench.model.choices if flow == 3]
    assert len(starts) > 200 and all(b - a == 2 for a, b in zip(starts, starts[1:]))
    await bench.stop()
    await bench.set_flow(Flow(3, enable=False))
    await bench.set_flow(Flow(5, channel=6, profile=1, offset=50))
    await bench.start(full_credit())
    await bench.run(600)
    starts = [start for _, flow, _, start in bench.model.choices if flow == 5]
    assert len(starts) >= 50 and all(b - a == 8 for a, b in zip(starts, starts[1:]))
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_one_slot_no_credit(dut):
    """A whole port's flows due in one slot on a channel without credit, then credit returned."""
    bench = await setup(dut)
    flows = bench.flows_per_port
    for index in range(flows):
        channel = 3 if index % 4 else index % CHANNELS
        await bench.set_flow(Flow(index, channel=channel, offset=2048))
    credit = full_credit()
    credit[3] = 0
    await bench.start(credit)
    bench.add_credit(2600, 3, 40)
    bench.add_credit(3200, 3, 4000)
    await bench.run(5000)
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_late_queue_grows(dut):
    """64 flows at line rate with credit withheld for 124 cycles: the late queue takes every flow."""
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 128 * ONE)})
    for index in range(64):
        await bench.set_flow(Flow(index, channel=5, offset=10 + 2 * index))
    credit = full_credit()
    await bench.start(credit)
    await bench.run(400)
    bench.model.credit[5] = 0
    bench.add_credit(524, 5, 4000)
    await bench.run(3000)
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_start_offsets_spread(dut):
    """Flows with start offsets 2000 + i/8 on channel i % 8."""
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 1024 * ONE)})
    for index in range(bench.flows_per_port):
        await bench.set_flow(Flow(index, channel=index % 8, offset=2000 + index // 8))
    await bench.start(full_credit())
    await bench.run(8000)
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_restart(dut):
    """A stop then a second start: every flow starts again from its offset."""
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 300 * ONE + 5)})
    for index in range(0, bench.flows_per_port, 3):
        await bench.set_flow(Flow(index, channel=index % 5, offset=100 + 7 * index))
    await bench.start(full_credit())
    await bench.run(2500)
    await bench.stop()
    first = len(bench.model.choices)
    await bench.start(full_credit())
    await bench.run(2500)
    assert len(bench.model.choices) > first


@cocotb.test()
async def test_reconfigure(dut):
    """Flows rewritten or disabled while their cells wait in a starved queue, and a flow enabled.

    The slip table of the rewritten flows is read at the end, so a write's clear of its counters
    must happen once.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 400 * ONE + 77), 1: Profile(CONSTANT, 128, 100 * ONE),
                              2: Profile(CONSTANT, 64, 50 * ONE), 3: Profile(ON_OFF, 96, 30 * ONE, 500 * ONE, 0, 3)})
    for index in range(16):
        await bench.set_flow(Flow(index, channel=2, profile=0, offset=100 + 3 * index, seq=1000 * index))
    for index in range(16, 24):
        await bench.set_flow(Flow(index, channel=4, profile=2, offset=40 + index))
    credit = full_credit()
    credit[2] = 0
    await bench.start(credit)
    for index in range(4):
        bench.actions[600 + 20 * index].append(
            bench.write_live(Flow(index, channel=1, profile=1, offset=5, seq=77 + index, tag=900 + index)))
    for index in (4, 5):
        bench.actions[700 + 20 * index].append(bench.write_live(Flow(index, enable=False, channel=2)))
    bench.actions[720].append(bench.write_live(Flow(6, channel=2, profile=3, offset=0, seq=5)))
    bench.add_credit(900, 2, 4000)
    bench.actions[1300].append(bench.write_live(Flow(30, channel=6, profile=3, offset=40, seq=3)))
    bench.actions[1500].append(bench.write_live(Flow(31, channel=6, profile=1, offset=2000, seq=9)))
    await bench.run(6000)
    assert bench.drops_expected == [] and bench.model.flows[30].linked
    drops = dut.drops_o.value.to_unsigned()
    assert drops == 7, drops
    dut._log.info("checked %d choices", bench.checked)
    await bench.stop()
    await bench.check_slips([0, 1, 2, 3, 6, 7, 16, 30, 31])


@cocotb.test()
async def test_apply(dut):
    """A profile apply changes the gap of cells formed after it, and the shadow keeps a later write."""
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 90 * ONE), 1: Profile(RAMP, 64, 200 * ONE, 20 * ONE,
                                                                               (-3 * ONE) & GAP_MAX, 0)})
    for index in range(0, 32):
        await bench.set_flow(Flow(index, channel=index % 3, profile=index % 2, offset=10 + 5 * index))
    await bench.start(full_credit())
    await bench.run(1000)
    bench.actions[bench.cycle + 5].append(bench.profile_live(0, Profile(CONSTANT, 128, 33 * ONE + 5)))
    bench.actions[bench.cycle + 37].append(bench.apply_live())
    await bench.run(1500)
    await bench.stop()
    data, error = await bench.table(TABLE_PROFILE, 0, write=False)
    assert not error and (data >> 32) & MASK32 == (33 * ONE + 5) & MASK32
    await bench.set_profile(5, Profile(CONSTANT, 200, 7 * ONE))
    data, error = await bench.table(TABLE_PROFILE, 64 + 5, write=False)
    assert not error and (data >> 16) & 0x1FF == 0
    data, error = await bench.table(TABLE_PROFILE, 5, write=False)
    assert not error and (data >> 16) & 0x1FF == 200
    _, error = await bench.table(TABLE_PROFILE, 64 + 5, [0], write=True)
    assert error


@cocotb.test()
async def test_profile_mix(dut):
    """Every profile kind on one oversubscribed port, with credit trickling back on every channel."""
    profiles = {
        0: Profile(RAMP, 64, 40 * ONE, 6 * ONE + ONE // 2, (-(5 * ONE // 4)) & GAP_MAX, 0),
        1: Profile(RAMP, 100, 8 * ONE, 30 * ONE, 3 * ONE // 8, 0),
        2: Profile(RAMP, 64, 50 * ONE, 20 * ONE, 3 * ONE, 0),
        3: Profile(ON_OFF, 128, 4 * ONE, 90 * ONE + ONE // 2, 0, 5),
        4: Profile(ON_OFF, 64, 4 * ONE, 33 * ONE, 0, 0),
        5: Profile(RANDOM, 160, 12 * ONE, 40 * ONE, 0, 0),
        6: Profile(PACED, 96),
    }
    bench = await setup(dut, profiles)
    for index, (channel, profile, offset) in enumerate(
            [(0, 0, 0), (1, 1, 5), (2, 2, 9), (3, 3, 13), (3, 4, 17), (4, 5, 21), (0, 6, 3)]):
        await bench.set_flow(Flow(index, channel=channel, profile=profile, offset=offset))
    await bench.start([8] * CHANNELS)
    for cycle in range(100, 3000, 60):
        for channel in range(CHANNELS):
            bench.add_credit(cycle + 7 * channel, channel, 4)
    await bench.run(3000)
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_ramp_limits(dut):
    """Ramps that start beyond their limit reach it at the second gap, from either side and with no step."""
    ramps = {
        0: (RAMP, 64, 50 * ONE, 20 * ONE, 3 * ONE),
        1: (RAMP, 64, 10 * ONE, 25 * ONE, (-2 * ONE) & GAP_MAX),
        2: (RAMP, 64, 30 * ONE, 12 * ONE, 0),
        3: (RAMP, 64, 12 * ONE, 30 * ONE, 0),
        4: (RAMP, 64, 40 * ONE, 6 * ONE + ONE // 2, (-(5 * ONE // 4)) & GAP_MAX),
        5: (RAMP, 64, 9 * ONE, ONE // 2, (-(1 << 39)) & GAP_MAX),
    }
    second = {0: 20, 1: 25, 2: 12, 3: 12, 4: 38.75, 5: 0.5}
    bench = await setup(dut, {index: Profile(*fields, 0) for index, fields in ramps.items()})
    for index in ramps:
        await bench.set_flow(Flow(index, channel=index, profile=index, offset=20 + 3 * index))
    await bench.start(full_credit())
    await bench.run(400)
    for index, (_, _, first, _, _) in ramps.items():
        dues = [due for _, flow, due, _ in bench.model.choices if flow == index][:3]
        ideal = (20 + 3 * index) * ONE
        expected = [ceil_ideal(ideal), ceil_ideal(ideal + first), ceil_ideal(ideal + first + int(second[index] * ONE))]
        assert dues == expected, (index, dues, expected)
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_enables_between_commits(dut):
    """Flows at gap 7.0 on one channel with flows enabled between their commits fill five holding entries."""
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 7 * ONE), 1: Profile(CONSTANT, 64, 4000 * ONE)})
    for index in range(4):
        await bench.set_flow(Flow(index, channel=0, profile=0, offset=12 + 2 * index))
    await bench.start(full_credit())
    # five cells are in the holding set at the end of cycle 18
    writes = [(10, 8), (13, 7)]
    for flow, (cycle, offset) in enumerate(writes, start=8):
        bench.actions[cycle].append(bench.write_live(Flow(flow, channel=0, profile=1, offset=offset)))
    await bench.run(300)
    firsts = {flow for _, flow, _, _ in bench.model.choices if flow >= 8}
    assert firsts == set(range(8, 8 + len(writes))), sorted(firsts)
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_reenable_after_drop(dut):
    """Flows disabled while queued are enabled again one and two cycles after their cells are dropped."""
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 100 * ONE)})
    await bench.set_flow(Flow(4, channel=1, offset=200))
    await bench.set_flow(Flow(5, channel=2, offset=210))
    await bench.start(full_credit())
    bench.actions[250].append(bench.write_live(Flow(4, enable=False, channel=1)))
    bench.actions[260].append(bench.write_live(Flow(5, enable=False, channel=2)))
    # dropped in 298 and 308, enables performed in 299 and 310
    bench.actions[298].append(bench.write_live(Flow(4, channel=1, offset=10, seq=50)))
    bench.actions[309].append(bench.write_live(Flow(5, channel=2, offset=10, seq=60)))
    await bench.run(700)
    assert bench.drops_expected == []
    for flow in (4, 5):
        later = [due for c, index, due, _ in bench.model.choices if index == flow and c > 300]
        assert len(later) >= 3, (flow, later)
    assert dut.drops_o.value.to_unsigned() == 2
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_merge_while_refill(dut):
    """A slot list merges into a wheel queue of three cells in the cycle after its head is popped."""
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 4000 * ONE)})
    for index in (4, 5, 6):
        await bench.set_flow(Flow(index, channel=1, offset=100))
    # slot 103 merges in cycle 99, while the second of the queue popped in 98 is refilled
    await bench.set_flow(Flow(7, channel=1, offset=103))
    await bench.start(full_credit())
    await bench.run(200)
    chosen = [(c, flow) for c, flow, _, _ in bench.model.choices if c < 120]
    assert chosen == [(98, 4), (100, 5), (102, 6), (104, 7)], chosen
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_late_pop_and_move(dut):
    """A late queue of one cell is popped in the cycle another cell of its channel moves in."""
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 5 * ONE), 1: Profile(CONSTANT, 64, 4000 * ONE)})
    await bench.set_flow(Flow(8, channel=3, profile=0, offset=100))
    await bench.set_flow(Flow(9, channel=3, profile=0, offset=101))
    # the choice of flow 10 in 102 keeps the cell due 105 in the late queue in 103
    await bench.set_flow(Flow(10, channel=4, profile=1, offset=104))
    await bench.start(full_credit())
    await bench.run(200)
    chosen = [(c, flow) for c, flow, _, _ in bench.model.choices if c < 107]
    assert chosen == [(98, 8), (100, 9), (102, 10), (104, 8), (106, 9)], chosen
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_last_pop_meets_merge(dut):
    """The last cell of a wheel queue is popped in the cycle a two-cell slot list merges into it."""
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 4000 * ONE)})
    await bench.set_flow(Flow(12, channel=2, offset=100))
    for index in (13, 14):
        await bench.set_flow(Flow(index, channel=2, offset=102))
    await bench.start(full_credit())
    await bench.run(200)
    chosen = [(c, flow) for c, flow, _, _ in bench.model.choices if c < 110]
    assert chosen == [(98, 12), (100, 13), (102, 14)], chosen
    dut._log.info("checked %d choices", bench.checked)
