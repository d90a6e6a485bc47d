"""Flow scheduler of one port against a model of the emission rule.

The model follows the specification's emission rule with a builder stand-in
that presents a chosen cell at max(due, c + 2) once the port is free, with
tready always high. The testbench drives credit and builder readiness from
the model, so every choice of the scheduler is compared in the cycle it is
taken.
"""

import cocotb
from cocotb.triggers import FallingEdge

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
    TABLE_FLOW,
    TABLE_PROFILE,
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
    bench.set_credit(400, 5, 0)
    await bench.run(400)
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
async def test_migration_appends_at_line_rate(dut):
    """Successors placed at line rate into a migrating block, some of them due eight cycles later.

    Groups of eight flows share a profile and start 2000 + group. The next cells of groups 0 to 50
    fall late in the block of run cycles 2816 to 3071 and reach it one every two cycles while it
    migrates. Those of groups 51 to 63 are due 8 to 22 cycles after placement in the same block,
    and at 512 flows the first of them, flow 415 due in 2838, is due exactly eight cycles after it.
    """
    profiles = {group: Profile(CONSTANT, 64, 1000 * ONE - 3 * group * ONE // 4) for group in range(51)}
    profiles.update({group: Profile(CONSTANT, 64, (22 + 15 * group) * ONE) for group in range(51, 64)})
    bench = await setup(dut, profiles)
    flows = bench.flows_per_port
    for index in range(flows):
        await bench.set_flow(Flow(index, channel=index % 8, profile=index // 8, offset=2000 + index // 8))
    await bench.start([4000] * CHANNELS)
    await bench.run(4000)
    if flows == 512:
        assert (415, 2838) in [(index, due) for _, index, due, _ in bench.model.choices]
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_migration_long_list(dut):
    """Half the flows start in one far block and the other half append to it at line rate while
    its coarse list is walked, so the walk takes the appends behind the list and then ends."""
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 900 * ONE), 1: Profile(CONSTANT, 64, 1000 * ONE)})
    flows = bench.flows_per_port
    for index in range(flows):
        if index % 2:
            await bench.set_flow(Flow(index, channel=index % 8, profile=0, offset=2000 + index // 8))
        else:
            await bench.set_flow(Flow(index, channel=index % 8, profile=1, offset=2900 + index // 8))
    await bench.start([4000] * CHANNELS)
    await bench.run(4000)
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_direct_appends_behind_walk(dut):
    """Two direct appends in consecutive cycles, each into a slot whose walked cell lands in its
    placement cycle.

    The coarse list of the block of run cycles 2048 to 2303 holds flow 1 (due 2178) and flow 2 (due
    2100). Its migration is triggered in 1274, and the walker holds flow 2, the list's tail, in 1278,
    whose cell is written in 1280. Flow 3's successor (due 2178) is placed in 1279, when flow 1's
    cell is written, and flow 4, enabled in 1277, in 1280 (due 2100, the channel of flow 2). Both
    are direct appends and must keep the walked cells ahead of them in their slots.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 3000 * ONE), 1: Profile(CONSTANT, 64, 899 * ONE)})
    await bench.set_flow(Flow(1, channel=6, offset=2178))
    await bench.set_flow(Flow(2, channel=3, offset=2100))
    await bench.set_flow(Flow(3, channel=5, profile=1, offset=1279))
    bench.actions[1276].append(bench.write_live(Flow(4, channel=3, offset=821)))
    await bench.start(full_credit())
    await bench.run(2400)
    assert bench.model.performed == [(1277, 4)], bench.model.performed
    chosen = sorted((due, index) for _, index, due, _ in bench.model.choices if 2000 < due < 2300)
    assert chosen == [(2100, 2), (2100, 4), (2178, 1), (2178, 3)], chosen
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_migration_third_round(dut):
    """Every flow at one gap of 1100.5 from offsets 2000 + i/8, over three rounds at line rate."""
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 1100 * ONE + ONE // 2)})
    flows = bench.flows_per_port
    for index in range(flows):
        await bench.set_flow(Flow(index, channel=index % 8, offset=2000 + index // 8))
    await bench.start([4000] * CHANNELS)
    await bench.run(6000)
    rounds = sum(1 for _, index, _, _ in bench.model.choices if index == flows - 1)
    assert rounds >= 3, rounds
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
    # the queue keeps its head, so every rewritten cell behind it leaves by a purge soon after its write
    performed = dict((flow, c) for c, flow in bench.model.performed)
    purged = {index: c for c, index, _, _, _ in bench.model.purged}
    assert sorted(purged) == [0, 1, 2, 3, 5, 6], bench.model.purged
    assert all(c - performed[index] <= 8 for index, c in purged.items()), (performed, purged)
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
    # the drops of disabled flows place no replacement
    bench.expect_stage(298, commit=1, flow=4)
    bench.expect_stage(299, forming=0)
    bench.expect_stage(308, commit=1, flow=5)
    bench.expect_stage(309, forming=0)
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
    bench.expect_stage(98, valid=1, flow=4, wheel=1 << 1, commit=1)
    bench.expect_stage(99, merge=1 << 1, commit=0)
    for cycle, flow in ((100, 5), (102, 6), (104, 7)):
        bench.expect_stage(cycle, valid=1, flow=flow, wheel=1 << 1, late=0, commit=1)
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
    # in 104 the late head is committed while the cell due 106 moves in behind it
    bench.expect_stage(104, valid=1, flow=8, due=105, late=1 << 3, commit=1, move=1 << 3)
    bench.expect_stage(106, valid=1, flow=9, due=106, late=1 << 3, commit=1)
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
    # the order stage of 98 takes the merge head as the wheel item of channel 2
    bench.expect_stage(98, valid=1, flow=12, wheel=1 << 2, commit=1, merge=1 << 2)
    bench.expect_stage(99, eligible_next=lambda bits: bits >> 2 & 1 == 1)
    bench.expect_stage(100, valid=1, flow=13, due=102, wheel=1 << 2, commit=1)
    await bench.run(200)
    chosen = [(c, flow) for c, flow, _, _ in bench.model.choices if c < 110]
    assert chosen == [(98, 12), (100, 13), (102, 14)], chosen
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_writes_during_start(dut):
    """Flow writes performed while the run start places flows, before, in and after each flow's turn.

    With n the start cycle (run cycle -(F + 16)), flow f is formed in n + 2 + f. Flow 10 is
    rewritten in n + 13, the cycle its start cell is formed, and flow 20 is enabled in n + 22,
    its own turn. Flow 31 is enabled in n + 34, after its turn, and its first cell is placed in
    run cycle -12, after the start. The disable of flow 40, requested in n + 38, waits for that
    enable and is performed in run cycle -13, so flow 40 is placed and its cell dropped.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 400 * ONE)})
    flows = bench.flows_per_port
    for index, offset in ((0, 100), (1, 101), (2, 102), (3, 103), (10, 120), (40, 130)):
        await bench.set_flow(Flow(index, channel=index % CHANNELS, offset=offset))
    first = -(flows + 16)
    requests = [(first + 12, Flow(10, channel=6, offset=7, seq=500)),
                (first + 21, Flow(20, channel=4, offset=150)),
                (first + 33, Flow(31, channel=5, offset=0, seq=31)),
                (first + 38, Flow(40, enable=False, channel=0))]
    for cycle, flow in requests:
        bench.actions[cycle].append(bench.write_live(flow))
    await bench.start(full_credit())
    await bench.run(1000)
    performed = [(first + 13, 10), (first + 22, 20), (first + 34, 31), (-13, 40)]
    assert bench.model.performed == performed, bench.model.performed
    chosen = {}
    for c, flow, due, _ in bench.model.choices:
        chosen.setdefault(flow, (c, due))
    assert chosen[31] == (-12, first + 36), chosen[31]
    assert chosen[20] == (148, 150) and chosen[10] == (120, 120), (chosen[20], chosen[10])
    assert 40 not in chosen
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 2
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_burst_across_kinds(dut):
    """Applies take a burst flow to constant rate and back with a lower N, and a ramp flow likewise.

    Flow 0 is at burst position 3 of N = 4 when profile 0 turns constant, keeps that position, and
    takes B and starts over when the profile returns to bursts with N = 2. The ramp of flow 1
    starts from the new ramp's A after its constant-rate cell.
    """
    on_off = Profile(ON_OFF, 64, 100 * ONE, 1000 * ONE, 0, 4)
    ramp = Profile(RAMP, 64, 80 * ONE, 200 * ONE, 10 * ONE, 0)
    bench = await setup(dut, {0: on_off, 1: ramp})
    await bench.set_flow(Flow(0, channel=0, profile=0, offset=10))
    await bench.set_flow(Flow(1, channel=1, profile=1, offset=20))
    await bench.start(full_credit())
    # cells 3 of both flows are formed in 189 and 209, cells 4 in 289 and 309
    bench.actions[120].append(bench.profile_live(0, Profile(CONSTANT, 64, 150 * ONE)))
    bench.actions[125].append(bench.profile_live(1, Profile(CONSTANT, 64, 120 * ONE)))
    bench.actions[150].append(bench.apply_live())
    bench.actions[230].append(bench.profile_live(0, on_off._replace(n=2)))
    bench.actions[235].append(bench.profile_live(1, ramp._replace(a=60 * ONE)))
    bench.actions[260].append(bench.apply_live())
    await bench.run(2700)
    dues = {flow: [due for _, index, due, _ in bench.model.choices if index == flow] for flow in (0, 1)}
    assert dues[0][:8] == [10, 110, 210, 310, 460, 1460, 1560, 2560], dues[0]
    assert dues[1][:7] == [20, 100, 190, 290, 410, 470, 540], dues[1]
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_write_in_formation_cycle(dut):
    """Cells formed in the cycle of a write to their flow are dropped, and a write in a drop cycle is not.

    Flow 2 is chosen in 98 and rewritten in 99, when its next cell is formed. That cell is
    dropped in 198, its replacement is formed in 199 and a second write in 199 makes it stale too.
    Flow 3 is dropped in 348 and written again in that cycle, so its replacement is kept. Flow 4
    is enabled in 401, the disabled flow 7 is dropped in 402 and takes that formation slot, and
    flow 4 is written again in 404, when its first cell is formed. Flow 5 is written in 673, the
    cycle its cell is chosen, so that cell is dropped.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 100 * ONE)})
    await bench.set_flow(Flow(2, channel=2, offset=100))
    await bench.set_flow(Flow(3, channel=3, offset=250))
    await bench.set_flow(Flow(5, channel=5, offset=675))
    await bench.set_flow(Flow(7, channel=7, offset=404))
    await bench.start(full_credit())
    bench.actions[98].append(bench.write_live(Flow(2, channel=2, offset=1, seq=20)))
    bench.actions[198].append(bench.write_live(Flow(2, channel=2, offset=2, seq=40)))
    bench.actions[260].append(bench.write_live(Flow(3, channel=3, offset=3, seq=60)))
    bench.actions[347].append(bench.write_live(Flow(3, channel=3, offset=4, seq=80)))
    bench.actions[380].append(bench.write_live(Flow(7, enable=False, channel=7)))
    bench.actions[400].append(bench.write_live(Flow(4, channel=4, offset=20, seq=100)))
    bench.actions[403].append(bench.write_live(Flow(4, channel=4, offset=30, seq=120)))
    bench.actions[672].append(bench.write_live(Flow(5, channel=5, offset=5, seq=140)))
    # the replacement of the drop in 348 is in F1 in 349, where the select stage takes it
    bench.expect_stage(348, commit=1, flow=3)
    bench.expect_stage(349, forming=1, forming_drop=1, forming_flow=3)
    bench.expect_stage(350, valid=1, flow=3, due=350, commit=1)
    await bench.run(800)
    performed = [(99, 2), (199, 2), (261, 3), (348, 3), (381, 7), (401, 4), (404, 4), (673, 5)]
    assert bench.model.performed == performed, bench.model.performed
    chosen = {flow: [(c, due) for c, index, due, _ in bench.model.choices if index == flow][:2] for flow in (2, 3, 4, 5)}
    assert chosen == {2: [(98, 100), (202, 200)], 3: [(248, 250), (350, 350)], 4: [(423, 423), (521, 523)],
                      5: [(675, 675), (773, 775)]}, chosen
    assert 7 not in [index for _, index, _, _ in bench.model.choices]
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 6
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_write_at_placed_choice(dut):
    """A write performed in the cycle a replacement is placed and chosen drops that replacement.

    Flow 6 is written in 451 and its cell due 500 is dropped in 498. The replacement, formed in 499
    from that entry, is placed in 500 and moves to the late queue at once. The second write is
    performed in 500, the cycle of its placement and choice, although the replacement writes its
    flow state back then, so the replacement is dropped and a cell of the second entry (64 bytes,
    sequence 2075) is chosen in 502. Flow 8 is written in 250, the cycle its first beat is
    accepted and its successor is placed. That cell is counted before the slip counters are
    zeroed, and they count the replacement of the successor, sent two cycles late, and three
    cells on time.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 100 * ONE), 1: Profile(CONSTANT, 128, 100 * ONE)})
    await bench.set_flow(Flow(6, channel=6, offset=500))
    await bench.set_flow(Flow(8, channel=0, offset=250))
    await bench.start(full_credit())
    bench.actions[249].append(bench.write_live(Flow(8, channel=0, seq=30)))
    bench.actions[450].append(bench.write_live(Flow(6, channel=6, profile=1, seq=1075)))
    bench.actions[499].append(bench.write_live(Flow(6, channel=6, profile=0, seq=2075)))
    await bench.run(700)
    assert bench.model.performed == [(250, 8), (451, 6), (500, 6)], bench.model.performed
    chosen = [(c, due) for c, index, due, _ in bench.model.choices if index == 6][:2]
    assert chosen == [(502, 500), (598, 600)], chosen
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 3
    assert bench.model.slips[8] == [1, 2, 2, 4], bench.model.slips[8]
    await bench.check_slips([8])
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_enable_due_before_zero(dut):
    """A flow enabled just after the run start's turn gets a fine slot before run cycle 0.

    Flow 20 is enabled in run cycle -15 with offset 10, so its first cell is due in -3 and placed
    in -12, eight cycles ahead of its due, in a fine slot. The scan reads that slot in -9 and the
    cell is chosen in -5.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 100 * ONE)})
    await bench.set_flow(Flow(1, channel=1, offset=40))
    bench.actions[-16].append(bench.write_live(Flow(20, channel=2, offset=10, seq=7)))
    await bench.start(full_credit())
    await bench.run(300)
    assert bench.model.performed == [(-15, 20)], bench.model.performed
    chosen = [(c, due) for c, index, due, _ in bench.model.choices if index == 20][:2]
    assert chosen == [(-5, -3), (95, 97)], chosen
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_stale_without_credit(dut):
    """A flow moved off a channel without credit is dropped there and runs on its new channel.

    Flow 9 waits on channel 2, whose counter is 0, with its cell due 100. The write moving it to
    channel 5 is performed in 201, so the cell is dropped without credit in 204, and the
    replacement keeps due 100 and leaves on channel 5, followed by the flow's cells at gap 10.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 10 * ONE)})
    await bench.set_flow(Flow(9, channel=2, offset=100))
    credit = full_credit()
    credit[2] = 0
    credit[5] = 100
    await bench.start(credit)
    bench.actions[200].append(bench.write_live(Flow(9, channel=5, offset=100, seq=40)))
    await bench.run(600)
    assert bench.model.performed == [(201, 9)], bench.model.performed
    assert bench.model.dropped == [(204, 9, 2)], bench.model.dropped
    chosen = [(c, due) for c, index, due, _ in bench.model.choices if index == 9]
    assert chosen[0] == (206, 100), chosen[:3]
    assert len(chosen) >= 40 and chosen[-1][1] >= 550, (len(chosen), chosen[-1])
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 1
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_stale_drop_order(dut):
    """Stale offers without credit wait for a cycle without a credited offer, and drop by due and channel.

    Flows 10, 11, 12, 13 and 14 are due in 300, 300, 300, 302 and 310 on channels 3, 2, 0, 1 and 3,
    and channels 2 and 3 have no credit. Flows 10, 11 and 14 are rewritten during a quiesce that
    lasts from 280 to 419, while the credited cells of flows 12 and 13 offer, so nothing is dropped
    before it ends. Flow 12 is chosen in 420, and in 421 flow 14's cell, second behind flow 10's and
    the purge candidate since its write, is purged. Flow 13 is chosen in 422, in the cycle after the
    purge, and flow 14's replacement in 424. In 426 no channel with credit offers, so flow 11's cell
    (channel 2) is dropped ahead of flow 10's (channel 3, same due), which follows in 430, the
    first drop cycle without a credited offer two cycles after. Each replacement is chosen on its
    new channel two cycles after its drop.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 1000 * ONE)})
    for flow, channel, offset in ((10, 3, 300), (11, 2, 300), (12, 0, 300), (13, 1, 302), (14, 3, 310)):
        await bench.set_flow(Flow(flow, channel=channel, offset=offset))
    credit = full_credit()
    credit[2] = 0
    credit[3] = 0
    await bench.start(credit)
    bench.actions[350].append(bench.write_live(Flow(10, channel=4, offset=300, seq=10)))
    bench.actions[360].append(bench.write_live(Flow(11, channel=6, offset=300, seq=20)))
    bench.actions[370].append(bench.write_live(Flow(14, channel=5, offset=310, seq=30)))
    await bench.run(800, quiesce=lambda c: 280 <= c < 420)
    assert bench.model.performed == [(351, 10), (361, 11), (371, 14)], bench.model.performed
    assert bench.model.dropped == [(421, 14, 3), (426, 11, 2), (430, 10, 3)], bench.model.dropped
    assert [(c, index, place) for c, index, _, _, place in bench.model.purged] == [(421, 14, 1)]
    first = [(c, index, due) for c, index, due, _ in bench.model.choices if c < 440]
    assert first == [(420, 12, 300), (422, 13, 302), (424, 14, 310), (428, 11, 300), (432, 10, 300)], first
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 3
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_stale_late_without_credit(dut):
    """Stale cells in a late queue and at a wheel head of a channel without credit.

    Channel 1 has one credit, which flow 20 spends in 98, so its successor due 106 waits in the
    late queue. Flow 22, due 110, heads channel 1's wheel queue and is rewritten first (performed
    in 202). It is not its channel's offer while flow 20's earlier cell waits, but it is the purge
    candidate of 204 and is purged in 205, and its replacement on channel 6 is chosen in 207. Flow
    20 is rewritten in 301, and its late head is the candidate of 303. Flow 24's cell due 306 is
    chosen in 304, so the purge follows in 305. Its replacement and the cells after it, due from
    106 on with credit on channel 5, then keep every choice until the flow has caught up. Flow 24
    spends channel 4's one credit in 148 and is rewritten in 149, while its successor is formed,
    so that successor is placed stale and dropped from the late queue in 154.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 6 * ONE), 1: Profile(CONSTANT, 64, 1000 * ONE)})
    await bench.set_flow(Flow(20, channel=1, offset=100))
    await bench.set_flow(Flow(22, channel=1, profile=1, offset=110))
    await bench.set_flow(Flow(24, channel=4, offset=150))
    credit = full_credit()
    credit[1] = 1
    credit[4] = 1
    await bench.start(credit)
    bench.actions[148].append(bench.write_live(Flow(24, channel=3, offset=150, seq=30)))
    bench.actions[201].append(bench.write_live(Flow(22, channel=6, profile=1, offset=110, seq=50)))
    bench.actions[300].append(bench.write_live(Flow(20, channel=5, offset=100, seq=70)))
    await bench.run(700)
    assert bench.model.performed == [(149, 24), (202, 22), (301, 20)], bench.model.performed
    assert bench.model.dropped == [(154, 24, 4), (205, 22, 1), (305, 20, 1)], bench.model.dropped
    purged = [(c, index, queue, place) for c, index, _, queue, place in bench.model.purged]
    assert purged == [(205, 22, "wheel", 0), (305, 20, "late", 0)], purged
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 3
    for flow, dropped in ((20, 305), (22, 205), (24, 154)):
        assert any(c > dropped and index == flow for c, index, _, _ in bench.model.choices), flow
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_stop_waits_for_port(dut):
    """A stop keeps the run active while the port is busy, and ignores a start until it has flushed.

    The port reports busy for 280 cycles after the stop fires. RUNNING stays set and FLUSHING clear
    meanwhile, and a start in that time and one during the flush are ignored. The flush starts two
    cycles after the port is idle again and lasts seven cycles, and a start after it is taken.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 128, 10 * ONE)})
    await bench.set_flow(Flow(1, channel=0, offset=100))
    await bench.start(full_credit())
    await bench.run(300)
    stop = bench.cycle
    idle = stop + 281
    bench.busy_until = idle
    await bench.step(stop=True)
    bench.model.stop()

    def pulse(value):
        def action(c):
            dut.start_i.value = value
        return action

    for cycle in (stop + 100, idle + 4):
        bench.actions[cycle].append(pulse(1))
        bench.actions[cycle + 1].append(pulse(0))
    seen = []
    while bench.cycle < idle + 12:
        c = bench.cycle
        await bench.step()
        seen.append((c, int(dut.running_o.value), int(dut.flushing_o.value)))
    states = {c: (running, flushing) for c, running, flushing in seen}
    assert all(states[c] == (1, 0) for c in range(stop + 1, idle + 2)), seen[:4]
    assert all(states[c] == (1, 1) for c in range(idle + 2, idle + 9)), [states[c] for c in range(idle, idle + 10)]
    assert all(states[c] == (0, 0) for c in range(idle + 9, idle + 12))
    bench.busy_until = None
    await FallingEdge(dut.clk_i)
    dut.stop_i.value = 0
    bench.drive_idle()
    await bench.start(full_credit())
    await bench.run(300)
    assert any(c > 0 and index == 1 for c, index, _, _ in bench.model.choices[-20:])


@cocotb.test()
async def test_flow_read_meets_write_back(dut):
    """Flow table reads during a run return the entry, also when performed with a write-back of their flow.

    Four flows at gaps of 7, 9, 10.5 and 12 cycles, one of them with 128-byte cells, are read in
    turn. Most reads are issued in the cycle after their flow's commit, so they are performed in
    the cycle in which F2 writes back the formation of that commit, unless another commit takes
    the read port then. Every response is checked and the reads that met their flow's write-back
    are counted.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 7 * ONE), 1: Profile(CONSTANT, 128, 9 * ONE),
                              2: Profile(CONSTANT, 64, 10 * ONE + ONE // 2), 3: Profile(CONSTANT, 64, 12 * ONE)})
    flows = [Flow(3, channel=0, profile=0, offset=40, seq=100, seed=0x1234),
             Flow(17, channel=1, profile=3, offset=41, tag=0x11, seed=0x433BB9AB),
             Flow(40, channel=2, profile=2, offset=45, seq=7, seed=12345),
             Flow(9, channel=1, profile=1, offset=50, tag=0x2A, seq=0xFFFFFFF0)]
    by_index = {flow.index: flow for flow in flows}
    for flow in flows:
        await bench.set_flow(flow)
    await bench.start(full_credit())
    form = dut.u_sched.u_form
    total = 300
    reads = []
    state = {"busy": False, "last": 0, "turn": 0, "met": 0}

    def request(flow):
        def action(c):
            dut.table_valid_i.value = 1
            dut.table_id_i.value = TABLE_FLOW
            dut.table_write_i.value = 0
            dut.table_index_i.value = flow.index
            bench.checks[c].append(watch(flow, None))

        return action

    def watch(flow, performed):
        def check(c):
            if form.u_table.read_go_o.value:
                if form.u_flow.write_i.value and form.u_flow.write_addr_i.value.to_unsigned() == flow.index:
                    state["met"] += 1
                bench.checks[c + 1].append(watch(flow, c))
                return
            if not dut.table_done_o.value:
                bench.checks[c + 1].append(watch(flow, performed))
                return
            data = dut.table_data_o.value.to_unsigned()
            words = [(data >> (32 * position)) & MASK32 for position in range(6)]
            formed = sum(1 for chosen, index, _, _ in bench.model.choices
                         if index == flow.index and chosen + 2 <= performed)
            want = flow.words() + [(flow.initial_seq + 1 + formed) & MASK32, 1]
            assert words == want, f"cycle {c}: read of flow {flow.index} in {performed}: {words}, expected {want}"
            reads.append(performed)
            state["busy"] = False

        return check

    # the flow chosen in this cycle, else the next in turn after a quiet stretch
    def issue(c):
        if len(reads) + state["busy"] < total:
            bench.checks[c + 1].append(issue)
        if state["busy"] or len(reads) >= total:
            return
        chosen = [index for cycle, index, _, _ in bench.model.choices[-1:] if cycle == c]
        if chosen or c - state["last"] >= 11:
            if chosen:
                flow = by_index[chosen[0]]
            else:
                flow = flows[state["turn"] % len(flows)]
                state["turn"] += 1
            bench.actions[c + 1].append(request(flow))
            state["busy"] = True
            state["last"] = c

    bench.checks[60].append(issue)
    await bench.run(2500)
    assert len(reads) == total, len(reads)
    assert state["met"] >= 40, state["met"]
    dut._log.info("%d reads, %d with a write-back of their flow, checked %d choices", len(reads), state["met"],
                  bench.checked)


@cocotb.test()
async def test_ramp_apply_changes_step(dut):
    """An apply that turns a rising ramp into a falling one steps the next gap with the new STEP and B.

    The flow ramps from 20 by 2 to 40 and has formed seven cells, the last in run cycle 219 with
    gap 32. The apply in 228 makes the profile a ramp with A 25, B 10 and STEP -3, and the cell
    formed in 249 takes 32 - 3 = 29. The ramp then falls to B and stays there.
    """
    bench = await setup(dut, {0: Profile(RAMP, 64, 20 * ONE, 40 * ONE, 2 * ONE)})
    await bench.set_flow(Flow(5, channel=3, offset=100))
    await bench.start(full_credit())
    bench.actions[150].append(bench.profile_live(0, Profile(RAMP, 64, 25 * ONE, 10 * ONE, (-3 * ONE) & GAP_MAX)))
    bench.actions[228].append(bench.apply_live())
    await bench.run(700)
    chosen = [(c, due) for c, index, due, _ in bench.model.choices if index == 5]
    assert chosen[6] == (248, 250), chosen[:8]
    gaps = [b - a for (_, a), (_, b) in zip(chosen, chosen[1:])][:16]
    assert gaps == [20, 22, 24, 26, 28, 30, 32, 29, 26, 23, 20, 17, 14, 11, 10, 10], gaps
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_stale_rewritten_at_drop(dut):
    """A second write performed in the cycle of a drop without credit is taken by the replacement.

    Flow 11 waits on channel 2 without credit. The write moving it to channel 6 is performed in
    201 and the cell is dropped in 204, the cycle in which a second write (sequence 90) is
    performed. The drop's clear of the stale bit wins, so the replacement, formed from the second
    entry, is chosen and not dropped again.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 50 * ONE)})
    await bench.set_flow(Flow(11, channel=2, offset=100))
    credit = full_credit()
    credit[2] = 0
    await bench.start(credit)
    bench.actions[200].append(bench.write_live(Flow(11, channel=6, offset=100, seq=70)))
    bench.actions[203].append(bench.write_live(Flow(11, channel=6, offset=100, seq=90)))
    await bench.run(400)
    assert bench.model.performed == [(201, 11), (204, 11)], bench.model.performed
    assert bench.model.dropped == [(204, 11, 2)], bench.model.dropped
    chosen = [(c, due) for c, index, due, _ in bench.model.choices if index == 11]
    assert chosen[0] == (206, 100), chosen[:3]
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 1
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_stale_drops_yield(dut):
    """Stale cells without credit are purged beside a flow with credit, and no purge delays its choices.

    Flow 40 runs at line rate on channel 5 from cycle 150, while the cells of flows 0 to 15, due
    100 to 115, wait on channel 3 without credit and are moved to channel 4 one by one. Each stale
    cell, the head of the queue as well, is purged within four cycles of its write, in the cycle
    after a choice of flow 40. The port then chooses a cell every two cycles until flow 40 is
    disabled in 401. Every replacement is overdue and goes ahead of flow 40, whose cells therefore
    leave two cycles late for each replacement chosen before them.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 2 * ONE), 1: Profile(CONSTANT, 64, 1000 * ONE)})
    await bench.set_flow(Flow(40, channel=5, offset=150))
    for index in range(16):
        await bench.set_flow(Flow(index, channel=3, profile=1, offset=100 + index))
    credit = full_credit()
    credit[3] = 0
    await bench.start(credit)
    for index in range(16):
        bench.actions[160 + 6 * index].append(
            bench.write_live(Flow(index, channel=4, profile=1, offset=100 + index, seq=100 + index)))
    bench.actions[400].append(bench.write_live(Flow(40, enable=False, channel=5)))
    await bench.run(800)
    performed = dict((flow, c) for c, flow in bench.model.performed)
    assert performed[40] == 401, bench.model.performed
    sent = [(c, due, start) for c, index, due, start in bench.model.choices if index == 40]
    replaced = [c for c, index, _, _ in bench.model.choices if index < 16]
    assert len(sent) > 100 and all(start - due == 2 * sum(1 for other in replaced if other < c)
                                   for c, due, start in sent), sent[:4]
    purged = {index: c for c, index, _, _, _ in bench.model.purged}
    assert sorted(purged) == list(range(16)), bench.model.purged
    assert all(c - performed[index] <= 4 for index, c in purged.items()), (performed, purged)
    choices = [c for c, _, _, _ in bench.model.choices if c <= 400]
    assert all(b - a == 2 for a, b in zip(choices, choices[1:])) and choices[0] == 148, choices
    for index in range(16):
        assert any(flow == index and c < 401 for c, flow, _, _ in bench.model.choices), index
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 17


@cocotb.test()
async def test_ramp_applies_between_cells(dut):
    """Ramps whose STEP and B change through one or several applies between two of their cells.

    Eight flows share a rising ramp and are formed three cycles apart, so each apply falls on a
    different cycle of each flow's formation. The applies give the ramp a negative STEP and a low
    B, then two applies four cycles apart a steeper rise and a high B, then a B below the current
    gaps with a small rise, a STEP of -2^39 and a STEP near 2^39 that pass 0 and 2^40, and a
    constant profile and back, which starts the ramp again from its A. Two more applies four
    cycles apart make the profile constant and then a new ramp, which restarts only the flows
    that form a cell between them. Flow 2 is rewritten in mid-ramp, so its queued cell is dropped
    and the replacement takes A.
    """
    rising = Profile(RAMP, 64, 30 * ONE, 60 * ONE, 3 * ONE // 2)
    bench = await setup(dut, {0: rising})
    for index in range(8):
        await bench.set_flow(Flow(index, channel=index, offset=100 + 3 * index))
    await bench.start(full_credit())
    changes = [
        (280, 300, Profile(RAMP, 64, 25 * ONE, 12 * ONE, (-5 * ONE // 2) & GAP_MAX)),
        (480, 500, Profile(RAMP, 64, 70 * ONE, 90 * ONE, 7 * ONE + 3)),
        (501, 504, Profile(RAMP, 64, 9 * ONE, 100 * ONE + ONE // 3, 11 * ONE)),
        (780, 800, Profile(RAMP, 64, 20 * ONE, 35 * ONE, ONE // 4)),
        (980, 1000, Profile(RAMP, 64, 20 * ONE, 16 * ONE, (-(1 << 39)) & GAP_MAX)),
        (1180, 1200, Profile(RAMP, 64, 20 * ONE, 50 * ONE, (1 << 39) - 1)),
        (1380, 1400, Profile(CONSTANT, 64, 23 * ONE)),
        (1480, 1500, rising),
        (1580, 1600, Profile(CONSTANT, 64, 31 * ONE)),
        (1601, 1604, Profile(RAMP, 64, 45 * ONE, 25 * ONE, (-ONE) & GAP_MAX)),
    ]
    for written, applied, profile in changes:
        bench.actions[written].append(bench.profile_live(0, profile))
        bench.actions[applied].append(bench.apply_live())
    bench.actions[700].append(bench.write_live(Flow(2, channel=2, offset=5, seq=500)))
    await bench.run(2200)
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 1
    assert any(1600 <= c <= 1603 for c, _, _, _ in bench.model.choices)
    for index in range(8):
        chosen = [due for _, flow, due, _ in bench.model.choices if flow == index]
        assert len(chosen) >= 30, (index, len(chosen))
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_purge_behind_head(dut):
    """Stale cells behind a starved head are purged three cycles after their writes, and the
    choice of the cycle after a purge is made among the cells that remain.

    Flows 5, 6 and 7 wait on channel 2 without credit, due 100, 101 and 102. Flow 7, the third
    cell, is rewritten in 200, classified in 202 and purged in 203, a cycle without a credited
    offer. Flow 6, the second, is rewritten in 300 and purged in 303. In 304 channel 2 still offers
    flow 5's cell, and flow 8, due 306 on channel 0 with credit, is chosen and leaves at its due.
    Flow 5 keeps its place at the head.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 1000 * ONE)})
    for index, offset in ((5, 100), (6, 101), (7, 102)):
        await bench.set_flow(Flow(index, channel=2, offset=offset))
    await bench.set_flow(Flow(8, channel=0, offset=306))
    credit = full_credit()
    credit[2] = 0
    await bench.start(credit)
    bench.actions[199].append(bench.write_live(Flow(7, channel=4, offset=102, seq=70)))
    bench.actions[299].append(bench.write_live(Flow(6, channel=5, offset=101, seq=60)))
    await bench.run(400)
    assert bench.model.performed == [(200, 7), (300, 6)], bench.model.performed
    purged = [(c, index, queue, place) for c, index, _, queue, place in bench.model.purged]
    assert purged == [(203, 7, "wheel", 2), (303, 6, "wheel", 1)], purged
    assert bench.model.dropped == [(203, 7, 2), (303, 6, 2)], bench.model.dropped
    chosen = [(c, index, due, start) for c, index, due, start in bench.model.choices]
    assert chosen == [(205, 7, 102, 207), (304, 8, 306, 306), (306, 6, 101, 308)], chosen
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 2
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_sweep_finds_stale(dut):
    """The sweep classifies a stale cell before its write does, in the cycle after and in the
    cycle of the write.

    Flows 20 and 10 wait on channels 3 and 2 without credit, due 100. With F flows a port, the
    sweep gives flow (k + 14) mod F in run cycle k until the first write's own classification,
    and flow (k + 13) mod F after it. Flow 20 is rewritten in w1, the cycle before the sweep gives
    it, so it is the candidate of w1 + 1 and purged in w1 + 2. Flow 10 is rewritten in w2, the
    cycle in which the sweep gives it, but a write counts for the candidate only from the cycle
    after, so flow 10 waits for its write's own classification in w2 + 2 and is purged in w2 + 3.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 1000 * ONE)})
    flows = bench.flows_per_port
    await bench.set_flow(Flow(20, channel=3, offset=100))
    await bench.set_flow(Flow(10, channel=2, offset=100))
    credit = full_credit()
    credit[2] = 0
    credit[3] = 0
    await bench.start(credit)
    first = next(w for w in range(200, 200 + flows) if (w + 15) % flows == 20)
    second = next(w for w in range(first + 20, first + 20 + flows) if (w + 13) % flows == 10)
    bench.actions[first - 1].append(bench.write_live(Flow(20, channel=5, offset=100, seq=20)))
    bench.actions[second - 1].append(bench.write_live(Flow(10, channel=6, offset=100, seq=10)))
    await bench.run(second + 100)
    assert bench.model.performed == [(first, 20), (second, 10)], bench.model.performed
    assert bench.model.dropped == [(first + 2, 20, 3), (second + 3, 10, 2)], bench.model.dropped
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 2
    dut._log.info("checked %d choices", bench.checked)


def queue_view(model, channel):
    """Flows and dues of a channel's wheel queue, holding set and late queue in the model."""
    wheel = [entry[2] for entry in sorted(model.wheel[channel], key=lambda entry: entry[:2])]
    queues = (wheel, model.holding[channel], model.late[channel])
    return tuple([(cell.flow, cell.due) for cell in cells] for cells in queues)


def watch_queues(bench, channel, cycles):
    """The model's view of a channel at the end of each of the cycles."""
    seen = {}

    def check(c):
        seen[c] = queue_view(bench.model, channel)

    for cycle in cycles:
        bench.checks[cycle].append(check)
    return seen


@cocotb.test()
@cocotb.parametrize(queue=["wheel", "late"], cells=[2, 3, 5])
async def test_drop_then_choose_second(dut, queue, cells):
    """The cells of flows 10 and up wait on channel 2 without credit, in its wheel queue or, after
    one choice each at gap 6, in its late queue, and flow 10 at the head is moved to channel 6 by a
    write performed in 200. The head is dropped in the drop cycle 203, and eight credits return in
    204, so flow 11 behind it is chosen in 204, from a queue whose refill is pending if it held three
    or more cells.
    """
    gap = 1000 if queue == "wheel" else 6
    bench = await setup(dut, {0: Profile(CONSTANT, 64, gap * ONE)})
    flows = list(range(10, 10 + cells))
    for index in flows:
        await bench.set_flow(Flow(index, channel=2, offset=90 + index))
    credit = full_credit()
    credit[2] = 0 if queue == "wheel" else cells
    await bench.start(credit)
    bench.actions[199].append(bench.write_live(Flow(10, channel=6, offset=100, seq=50)))
    bench.add_credit(204, 2, 8)
    seen = watch_queues(bench, 2, [202])
    await bench.run(400)
    if queue == "wheel":
        assert seen[202] == ([(index, index + 90) for index in flows], [], []), seen
    else:
        assert seen[202] == ([], [], [(index, index + 96) for index in flows]), seen
    assert bench.model.performed == [(200, 10)], bench.model.performed
    assert bench.model.dropped == [(203, 10, 2)] and bench.model.purged == [], bench.model.dropped
    chosen = [(c, index) for c, index, _, _ in bench.model.choices if c > 200][:cells]
    assert chosen == [(204, 11), (206, 10)] + [(204 + 2 * i, 10 + i) for i in range(2, cells)], chosen
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 1
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
@cocotb.parametrize(cells=[3, 5])
async def test_purge_second_then_choose_head(dut, cells):
    """The cells of flows 10 and up wait in channel 2's wheel queue without credit, and flow 11, the
    second, is rewritten in 200 and purged in 203. Credit returns in 204, so the head is chosen in
    204 while the purge's refill is pending, and the cells behind it follow at their times.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 1000 * ONE)})
    flows = list(range(10, 10 + cells))
    for index in flows:
        await bench.set_flow(Flow(index, channel=2, offset=90 + index))
    credit = full_credit()
    credit[2] = 0
    await bench.start(credit)
    bench.actions[199].append(bench.write_live(Flow(11, channel=6, offset=101, seq=50)))
    bench.add_credit(204, 2, 8)
    seen = watch_queues(bench, 2, [202])
    await bench.run(400)
    assert seen[202] == ([(index, index + 90) for index in flows], [], []), seen
    assert bench.model.performed == [(200, 11)], bench.model.performed
    assert bench.model.purged == [(203, 11, 2, "wheel", 1)], bench.model.purged
    chosen = [(c, index) for c, index, _, _ in bench.model.choices][:cells]
    assert chosen == [(204, 10), (206, 11)] + [(204 + 2 * i, 10 + i) for i in range(2, cells)], chosen
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 1
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_drop_moving_cell(dut):
    """Flows 10 and 11 spend channel 2's two credits in 193 and 195, and their successors, due 202
    and 203, are held, flow 10's made stale by a write performed in 196. Flow 10's cell moves into
    the empty late queue in 200 and is dropped there, and flow 11's, which moves in 201 when credit
    returns, is chosen in 201.
    """
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 7 * ONE), 1: Profile(CONSTANT, 64, 6 * ONE)})
    await bench.set_flow(Flow(10, channel=2, profile=0, offset=195))
    await bench.set_flow(Flow(11, channel=2, profile=1, offset=197))
    credit = full_credit()
    credit[2] = 2
    await bench.start(credit)
    bench.actions[195].append(bench.write_live(Flow(10, channel=6, profile=0, offset=195, seq=50)))
    bench.add_credit(201, 2, 4)
    seen = watch_queues(bench, 2, [199])
    await bench.run(400)
    assert seen[199] == ([], [(10, 202), (11, 203)], []), seen
    assert bench.model.performed == [(196, 10)], bench.model.performed
    assert bench.model.dropped == [(200, 10, 2)] and bench.model.purged == [], bench.model.dropped
    chosen = [(c, index, due) for c, index, due, _ in bench.model.choices][:4]
    assert chosen == [(193, 10, 195), (195, 11, 197), (201, 11, 203), (203, 10, 202)], chosen
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 1
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_candidate_made_head_after_drop(dut):
    """Channel 0 holds the wheel queue A, B, C, D due 199, 200, 201 and 202 and the late queue L due
    200, with A and C disabled in 197 and 191, and one credit returns to it in 201. A is dropped in
    200 and B chosen in 201, whose pop makes C the head in the cycle the sweep classifies C, so C is
    not the purge candidate and nothing is purged in 203.
    """
    s = 200
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 6 * ONE), 1: Profile(CONSTANT, 64, 1000 * ONE)})
    flows = bench.flows_per_port
    # the sweep gives flow s + 12 in s + 1, after two writes and a held candidate
    late, first, second, third, fourth = 1, 2, 3, (s + 12) % flows, 5
    await bench.set_flow(Flow(late, channel=0, profile=0, offset=s - 6))
    for index, due in ((first, s - 1), (second, s), (third, s + 1), (fourth, s + 2)):
        await bench.set_flow(Flow(index, channel=0, profile=1, offset=due))
    credit = full_credit()
    credit[0] = 1
    await bench.start(credit)
    bench.actions[s - 10].append(bench.write_live(Flow(third, enable=False)))
    bench.actions[s - 4].append(bench.write_live(Flow(first, enable=False)))
    bench.add_credit(s + 1, 0, 1)
    bench.add_credit(s + 20, 0, 8)
    seen = watch_queues(bench, 0, [s - 1, s, s + 1])
    state = {}

    def classified(c):
        state[c] = (bench.model.sweep, bench.model.candidate)

    for cycle in (s, s + 1, s + 2):
        bench.checks[cycle].append(classified)
    await bench.run(s + 200)
    waiting = [(first, s - 1), (second, s), (third, s + 1), (fourth, s + 2)]
    assert seen[s - 1] == (waiting, [], [(late, s)]), seen
    assert seen[s] == (waiting[1:], [], [(late, s)]), seen
    assert seen[s + 1] == (waiting[2:], [], [(late, s)]), seen
    assert bench.model.performed == [(s - 9, third), (s - 3, first)], bench.model.performed
    assert state[s + 1] == ((third + 1) % flows, None) and state[s + 2][1] is None, state
    assert bench.model.dropped[0] == (s, first, 0), bench.model.dropped
    assert all(c != s + 3 for c, _, _ in bench.model.dropped), bench.model.dropped
    assert (s + 1, second, s, s + 3) in bench.model.choices, bench.model.choices[:4]
    assert bench.drops_expected == []
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_successor_beats_refilled_head(dut):
    """Channel 0 holds the wheel queue A, B, C, D due 198, 199, 202 and 202 without credit, B's flow
    has gap 2, and A is disabled in 197. A is dropped in 200, two credits return in 201 and B is
    chosen then. Its successor, due 201, is placed in 203 and moves into the empty late queue at
    once, and it is chosen in 203 ahead of C, which the refill made the head.
    """
    s = 200
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 2 * ONE), 1: Profile(CONSTANT, 64, 1000 * ONE)})
    first, second, third, fourth = 2, 3, 4, 5
    for index, due, profile in ((first, s - 2, 1), (second, s - 1, 0), (third, s + 2, 1), (fourth, s + 2, 1)):
        await bench.set_flow(Flow(index, channel=0, profile=profile, offset=due))
    credit = full_credit()
    credit[0] = 0
    await bench.start(credit)
    bench.actions[s - 4].append(bench.write_live(Flow(first, enable=False)))
    bench.add_credit(s + 1, 0, 2)
    bench.add_credit(s + 20, 0, 8)
    seen = watch_queues(bench, 0, [s - 1, s + 2])
    await bench.run(s + 200)
    assert seen[s - 1] == ([(first, s - 2), (second, s - 1), (third, s + 2), (fourth, s + 2)], [], []), seen
    assert seen[s + 2] == ([(third, s + 2), (fourth, s + 2)], [], []), seen
    assert bench.model.performed == [(s - 3, first)], bench.model.performed
    assert bench.model.dropped == [(s, first, 0)], bench.model.dropped
    chosen = [(c, index, due) for c, index, due, _ in bench.model.choices][:3]
    assert chosen == [(s + 1, second, s - 1), (s + 3, second, s + 1), (s + 20, third, s + 2)], chosen
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 1
    dut._log.info("checked %d choices", bench.checked)


@cocotb.test()
async def test_drop_before_successor_in_f1(dut):
    """Flow 6 on channel 1 is chosen in 199 when its credit returns, with its next cell due 201, and
    channel 0 holds A due 198, moved to channel 2 in 197 and so the purge candidate of 199, and B due
    202. A is purged in 200 while flow 6's successor is formed, and that successor, placed in 201 and
    moved into the empty late queue at once, is chosen in 201 ahead of B, whose credit returns then.
    """
    s = 200
    bench = await setup(dut, {0: Profile(CONSTANT, 64, 2 * ONE), 1: Profile(CONSTANT, 64, 1000 * ONE)})
    first, second, other = 2, 3, 6
    await bench.set_flow(Flow(other, channel=1, profile=0, offset=s - 1))
    await bench.set_flow(Flow(first, channel=0, profile=1, offset=s - 2))
    await bench.set_flow(Flow(second, channel=0, profile=1, offset=s + 2))
    credit = full_credit()
    credit[0] = 0
    credit[1] = 0
    await bench.start(credit)
    bench.actions[s - 4].append(bench.write_live(Flow(first, channel=2, profile=1, offset=s - 2, seq=40)))
    bench.add_credit(s - 1, 1, 2)
    bench.add_credit(s + 1, 0, 1)
    candidates = {}

    def candidate(c):
        candidates[c] = None if bench.model.candidate is None else bench.model.candidate.flow

    bench.checks[s - 1].append(candidate)
    await bench.run(s + 200)
    assert candidates == {s - 1: first}, candidates
    assert bench.model.performed == [(s - 3, first)], bench.model.performed
    assert bench.model.purged == [(s, first, 0, "wheel", 0)], bench.model.purged
    chosen = [(c, index, due) for c, index, due, _ in bench.model.choices][:4]
    assert chosen == [(s - 1, other, s - 1), (s + 1, other, s + 1), (s + 3, first, s - 2),
                      (s + 5, second, s + 2)], chosen
    assert bench.drops_expected == [] and dut.drops_o.value.to_unsigned() == 1
    dut._log.info("checked %d choices", bench.checked)
