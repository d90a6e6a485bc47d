import random

import pyuvm

from dv.env.axil_driver import take_register_port
from dv.env.jtg_env import JtgTest
from dv.env.registers import OKAY
from dv.model.emission import (
    FlowConfig, KIND_CONSTANT, KIND_ON_OFF, KIND_RAMP, KIND_RANDOM, Profile, cycles,
)

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=64, WINDOW=32)]
TIMEOUT_S = 900

GAP_MASK = (1 << 40) - 1


class ProfileStateTest(JtgTest):
    CYCLE_LIMIT = 30_000

    async def program(self, profiles, flows, credit=64):
        await self.wait_init()
        for index, profile in enumerate(profiles):
            await self.write_profile(index, profile)
        await self.apply_profiles()
        await self.setup_flows(flows, credit=credit)

    async def apply_at(self, profiles, run_cycle):
        for index, profile in profiles.items():
            await self.write_profile(index, profile)
        return await self.apply_profiles(self.env.timebase.time(self.n0 + run_cycle))

    def spread_flows(self, per_profile, profiles, seed, offsets=range(20, 300)):
        """per_profile flows of each profile on each port, on mixed channels and start offsets."""
        generator = random.Random(seed)
        side = self.env.flows_per_port
        flows = {}
        for port in range(self.env.num_ports):
            for number in range(per_profile * len(profiles)):
                flow = port * side + 3 * number + port
                flows[flow] = FlowConfig(enable=True, tag=flow, channel=(number + 3 * port) % 8,
                                         profile=profiles[number % len(profiles)],
                                         start_offset=generator.choice(offsets), seed=generator.getrandbits(32))
        return flows

    async def finish(self, flows, end):
        await self.bench.wait_cycle(self.n0 + end)
        await self.drain(stop_at=self.cycle + 20)
        self.replay()
        self.check_transmit()
        for text in self.first_differences():
            self.scoreboard.notes.append(f"first difference: {text}")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_credit_counts(exact=True)

    def first_formed_after(self, flow, run_cycle, kind=None):
        for cell in self.model.sent:
            if cell.flow == flow and cell.formed > run_cycle and (kind is None or cell.kind == kind):
                return cell
        return None

    def last_formed_by(self, flow, run_cycle):
        found = None
        for cell in self.model.sent:
            if cell.flow == flow and cell.formed <= run_cycle:
                found = cell
        return found


BURSTS = [
    Profile(kind=KIND_ON_OFF, length=64, a=cycles(12), b=cycles(151.5), burst=5),
    Profile(kind=KIND_ON_OFF, length=128, a=cycles(19.5), b=cycles(140), burst=4),
    Profile(kind=KIND_ON_OFF, length=64, a=cycles(10), b=cycles(121.25), burst=7),
    Profile(kind=KIND_ON_OFF, length=96, a=cycles(14), b=cycles(97), burst=3),
]
OTHER_KINDS = {
    0: Profile(kind=KIND_CONSTANT, length=96, a=cycles(37.25)),
    1: Profile(kind=KIND_RAMP, length=64, a=cycles(60), b=cycles(24), step=(-cycles(2.25)) & GAP_MASK),
    2: Profile(kind=KIND_RANDOM, length=160, a=cycles(20), b=cycles(48)),
    3: Profile(kind=KIND_RAMP, length=96, a=cycles(16), b=cycles(40), step=cycles(1.5)),
}
BURSTS_AGAIN = {
    0: BURSTS[0],
    1: BURSTS[1],
    2: BURSTS[2],
    3: Profile(kind=KIND_ON_OFF, length=128, a=cycles(17), b=cycles(88.5), burst=3),
}


@pyuvm.test()
class BurstsAcrossKinds(ProfileStateTest):
    """On/off flows switched by an apply to constant, ramp and random profiles and back, in mid-burst.

    Eight flows on each port, on every channel, take the four burst profiles. The first apply
    turns each profile into another kind, the second turns them back into bursts, so every flow
    must carry on from the burst position it had when it left.
    """

    SEED = 21
    SWITCH = 1500
    RETURN = 3000
    END = 4500

    async def scenario(self):
        flows = self.spread_flows(2, range(len(BURSTS)), self.SEED)
        await self.program(BURSTS, flows)
        self.n0 = await self.start_run()
        switch = await self.apply_at(OTHER_KINDS, self.SWITCH)
        back = await self.apply_at(BURSTS_AGAIN, self.RETURN)
        await self.finish(flows, self.END)

        # a flow that leaves in mid-burst and comes back at a nonzero position
        board = self.scoreboard
        left, resumed = [], []
        for flow, config in flows.items():
            burst = BURSTS[config.profile].burst
            before = self.last_formed_by(flow, switch - self.n0)
            after = self.first_formed_after(flow, back - self.n0, KIND_ON_OFF)
            if before is not None and before.burst_position < burst - 1:
                left.append(flow)
            if after is not None and after.burst_position:
                resumed.append((flow, after.burst_position))
        board.notes.append(f"apply to other kinds in {switch}, back to bursts in {back}: left in mid-burst"
                           f" {left}, resumed at (flow, position) {resumed}")
        board.expect(len(left) >= 6, f"only {len(left)} flows left their bursts in mid-burst")
        board.expect(len(resumed) >= 6, f"only {len(resumed)} flows resumed at a nonzero burst position")


@pyuvm.test()
class BurstCountChanges(ProfileStateTest):
    """Applies that lower the burst count below the positions of flows in mid-burst, and raise it.

    Profile 0 goes from 8 cells a burst to 3 and then to 10, profile 1 from 6 to 0 (one cell)
    and then to 7, profile 2 from 5 to 2 and then to 9. A flow at or beyond the new N - 1 takes
    B and starts a new burst. A raised count lets a flow go on past the old end of its burst.
    """

    SEED = 23
    LOWER = 1200
    RAISE = 2400
    END = 3600

    async def scenario(self):
        start = [
            Profile(kind=KIND_ON_OFF, length=64, a=cycles(9), b=cycles(90.5), burst=8),
            Profile(kind=KIND_ON_OFF, length=96, a=cycles(11.25), b=cycles(100), burst=6),
            Profile(kind=KIND_ON_OFF, length=64, a=cycles(13), b=cycles(60), burst=5),
        ]
        lowered = {
            0: Profile(kind=KIND_ON_OFF, length=64, a=cycles(9), b=cycles(90.5), burst=3),
            1: Profile(kind=KIND_ON_OFF, length=96, a=cycles(11.25), b=cycles(100), burst=0),
            2: Profile(kind=KIND_ON_OFF, length=64, a=cycles(13), b=cycles(60), burst=2),
        }
        raised = {
            0: Profile(kind=KIND_ON_OFF, length=64, a=cycles(9), b=cycles(90.5), burst=10),
            1: Profile(kind=KIND_ON_OFF, length=96, a=cycles(11.25), b=cycles(100), burst=7),
            2: Profile(kind=KIND_ON_OFF, length=64, a=cycles(13), b=cycles(60), burst=9),
        }
        flows = self.spread_flows(2, range(len(start)), self.SEED, offsets=range(20, 160))
        await self.program(start, flows)
        self.n0 = await self.start_run()
        lower = await self.apply_at(lowered, self.LOWER)
        higher = await self.apply_at(raised, self.RAISE)
        await self.finish(flows, self.END)

        board = self.scoreboard
        beyond, raised_past = [], []
        for flow, config in flows.items():
            after = self.first_formed_after(flow, lower - self.n0)
            if after is not None and after.burst_position >= max(lowered[config.profile].burst, 1):
                beyond.append((flow, after.burst_position))
            after = self.first_formed_after(flow, higher - self.n0)
            if after is not None and after.burst_position >= max(lowered[config.profile].burst, 1) - 1 \
                    and after.burst_position:
                raised_past.append((flow, after.burst_position))
        board.notes.append(f"lowered in {lower}, raised in {higher}: beyond the new N - 1 (flow, position)"
                           f" {beyond}, past the old end {raised_past}")
        board.expect(len(beyond) >= 3, f"only {len(beyond)} flows were beyond the lowered burst count")
        board.expect(len(raised_past) >= 2, f"only {len(raised_past)} flows went past the old end of a burst")


@pyuvm.test()
class ShadowWriteAroundApply(ProfileStateTest):
    """Shadow writes of a running flow's profile performed from three cycles before an apply to after its refill.

    One flow on each port takes profile 0. Each case arms an apply, issues a write of entry 0 aimed at a
    distance from the apply cycle, reads the shadow and active entries once the refill is over, applies
    again and reads them once more. A write performed before the apply cycle reaches the new active
    table, any later one the new shadow only, and the second apply makes it active. In the first half of
    the cases entry 0 was written before the apply, so the apply swaps it, and in the second half it
    still equals the active entry. The performed cycle is the last cycle in which ``TBL_CMD`` reads busy.
    Reads of ``TBL_CMD`` follow each other three cycles apart at best, so each bracket spans three
    cycles and lies wholly before or wholly from the apply cycle. The write aimed at the apply cycle runs
    twice, with brackets that end and start there, so together they leave the apply cycle alone.
    """

    CYCLE_LIMIT = 40_000
    SEED = 25
    DISTANCES = (-3, -2, -1, 0, 0, 1, 2, 3, 4, 65, 66)
    APPLY_LEAD = 30
    CALIBRATION_READS = 8
    READ_TURN = 3
    SETTLE = 120

    async def bring_up_and_run(self, env):
        self.driver = take_register_port(env)
        await super().bring_up_and_run(env)

    @staticmethod
    def profile(number):
        return Profile(kind=KIND_CONSTANT, length=64 + 12 * (number % 16),
                       a=cycles(11 + number % 9 + 0.25 * (number % 4)))

    async def arm_apply(self, cycle):
        time = self.env.timebase.time(cycle)
        await self.regs.write64("APPLY_TIME_LO", time)
        bvalid = await self.regs.control("ARM_APPLY")
        fire = self.env.timebase.fire_cycle(bvalid, time)
        self.model.schedule_apply(fire)
        self.scoreboard.expect(fire == cycle, f"apply aimed at cycle {cycle} fires in {fire}")
        return fire

    async def timed_write(self, at, reads):
        """A profile write with TBL_CMD presented in cycle at and reads of TBL_CMD presented in the cycles
        of reads, then polled until idle. Returns the acceptance cycle and the (cycle, busy) of each read."""
        regs = self.regs
        board = self.scoreboard
        address = regs.address("TBL_CMD")
        busy = regs.map.mask("TBL_CMD", "BUSY")
        board.expect(self.cycle < at and self.cycle < min(reads), f"profile write wanted in cycle {at},"
                                                                  f" ready in {self.cycle}")
        write = self.driver.issue_write(address, regs.map.table("PROFILE") | regs.map.mask("TBL_CMD", "WRITE"), at)
        probes = [self.driver.issue_read(address, cycle) for cycle in reads]
        await write.done.wait()
        for probe in probes:
            await probe.done.wait()
        board.expect(write.resp == OKAY and all(probe.resp == OKAY for probe in probes),
                     f"profile write in cycle {at}: responses {write.resp}, {[probe.resp for probe in probes]}")
        late = [(cycle, probe.address_cycle) for cycle, probe in zip(reads, probes) if probe.address_cycle != cycle]
        board.expect(not late, f"TBL_CMD reads wanted and accepted in cycles {late}")
        polls = [(probe.address_cycle, bool(probe.value & busy)) for probe in probes]
        while polls[-1][1]:
            value, cycle = await regs.read_timed("TBL_CMD")
            polls.append((cycle, bool(value & busy)))
            if cycle > write.accepted + 1000:
                break
        return write.accepted, polls

    def bracket(self, polls):
        """The first and last cycle in which the write can have been performed."""
        busy = [cycle for cycle, seen in polls if seen]
        idle = [cycle for cycle, seen in polls if not seen]
        self.scoreboard.expect(busy and idle and max(busy) < min(idle), f"TBL_CMD busy reads out of order {polls}")
        return (max(busy) if busy else None), (min(idle) - 1 if idle else None)

    async def read_back(self):
        cycle = self.cycle
        shadow = await self.regs.table_read("PROFILE", 0, 8)
        active = await self.regs.table_read("PROFILE", 64, 8)
        self.readbacks.append(cycle)
        return cycle, shadow, active

    async def calibrate(self):
        """Cycles from the acceptance of a profile write to its performing, from writes whose reads are a
        cycle out of phase."""
        spare = Profile(length=64, a=cycles(1000))
        for number, word in enumerate(spare.to_words()[:8]):
            await self.regs.write("TBL_DATA", word, index=number)
        await self.regs.write("TBL_INDEX", 63)
        lows, highs = [], []
        for phase in range(1, self.READ_TURN + 1):
            at = self.cycle + 10
            reads = [at + phase + self.READ_TURN * step for step in range(self.CALIBRATION_READS)]
            accepted, polls = await self.timed_write(at, reads)
            low, high = self.bracket(polls)
            lows.append(low - accepted)
            highs.append(high - accepted)
            self.model.write_profile(63, spare, high)
            self.scoreboard.notes.append(f"calibration write accepted in {accepted}, TBL_CMD reads {polls}")
        latency = max(lows)
        self.scoreboard.expect(latency == min(highs), f"profile write performed {lows} to {highs} cycles after"
                                                      f" its acceptance")
        return latency

    async def scenario(self):
        regs = self.regs
        board = self.scoreboard
        side = self.env.flows_per_port
        flows = {
            0: FlowConfig(enable=True, tag=0, channel=2, profile=0, start_offset=30, seed=0x1234_5678),
            side + 5: FlowConfig(enable=True, tag=side + 5, channel=6, profile=0, start_offset=37, seed=0x8765_4321),
        }
        await self.program([self.profile(0)], flows)
        self.n0 = await self.start_run(lead=100)
        await self.bench.wait_cycle(self.n0 + 40)
        self.readbacks = []
        latency = await self.calibrate()

        cases = []
        number = 0
        for swapped in (True, False):
            centre = 0
            for distance in self.DISTANCES:
                number += 1
                if swapped:
                    await self.write_profile(0, self.profile(100 + number))
                target = self.profile(number)
                for index, word in enumerate(target.to_words()[:8]):
                    await regs.write("TBL_DATA", word, index=index)
                await regs.write("TBL_INDEX", 0)
                apply = await self.arm_apply(self.cycle + self.APPLY_LEAD)
                aimed = apply + distance
                if distance < 0 or distance == 0 and centre:
                    reads = [aimed - self.READ_TURN + 1, aimed + 1]
                else:
                    reads = [aimed, aimed + self.READ_TURN]
                if distance == 0:
                    centre += 1
                accepted, polls = await self.timed_write(aimed - latency, reads)
                low, high = self.bracket(polls)
                # a bracket lies on one side of the apply cycle, where each of its cycles gives the same tables
                self.model.write_profile(0, target, low if low >= apply else high)
                await regs.wait_status_clear("APPLY_BUSY")
                first = await self.read_back()
                again = await self.arm_apply(self.cycle + self.APPLY_LEAD)
                await self.bench.wait_cycle(again + 1)
                await regs.wait_status_clear("APPLY_BUSY")
                await self.bench.wait_cycle(again + self.SETTLE)
                second = await self.read_back()
                cases.append(dict(swapped=swapped, distance=distance, target=target, apply=apply, again=again,
                                  accepted=accepted, polls=polls, low=low, high=high, first=first, second=second))

        await self.bench.wait_cycle(self.cycle + 100)
        wanted = {}
        step = self.model.step

        def probed():
            cycle = self.model.cycle
            step()
            if cycle in self.readbacks:
                wanted[cycle] = (self.model.shadow[0].to_words()[:8], self.model.active[0].to_words()[:8])

        self.model.step = probed
        await self.drain(stop_at=self.cycle + 20)
        self.replay()
        self.check_transmit()
        for text in self.first_differences():
            board.notes.append(f"first difference: {text}")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_credit_counts(exact=True)

        centres = {}
        for case in cases:
            apply = case["apply"]
            where = (f"{'swapped' if case['swapped'] else 'mirrored'} entry, write aimed at apply {apply}"
                     f" {case['distance']:+d}, accepted in {case['accepted']}, performed in {case['low'] - apply:+d}"
                     f" to {case['high'] - apply:+d}")
            board.notes.append(f"{where}, TBL_CMD reads {[(cycle - apply, busy) for cycle, busy in case['polls']]}")
            distance = case["distance"]
            if distance < 0:
                board.expect(case["high"] < apply, f"{where}: not performed before the apply cycle")
            elif distance > 0:
                board.expect(case["low"] > apply, f"{where}: not performed after the apply cycle")
            else:
                centres.setdefault(case["swapped"], []).append(case)
            for label, (cycle, shadow, active) in (("after the refill", case["first"]), ("after the second apply",
                                                                                       case["second"])):
                model_shadow, model_active = wanted.get(cycle, (None, None))
                board.expect(shadow == model_shadow, f"{where}: shadow entry 0 {label} {shadow}, model {model_shadow}")
                board.expect(active == model_active, f"{where}: active entry 0 {label} {active}, model {model_active}")
            written = case["target"].to_words()[:8]
            cycle, shadow, active = case["first"]
            board.expect(shadow == written and (active == written) == (distance < 0),
                         f"{where}: shadow {shadow} and active {active} after the refill, written {written}")
            cycle, shadow, active = case["second"]
            board.expect(shadow == written and active == written,
                         f"{where}: the write is not active after the second apply, shadow {shadow}, active {active}")

        # the two writes aimed at the apply cycle, one bracket ending and one starting there, land in it
        for swapped, pair in centres.items():
            offsets = {case["accepted"] - case["apply"] for case in pair}
            low = max(case["low"] - case["apply"] for case in pair)
            high = min(case["high"] - case["apply"] for case in pair)
            board.expect(len(pair) == 2 and len(offsets) == 1 and low == high == 0,
                         f"{'swapped' if swapped else 'mirrored'} entry: writes accepted {sorted(offsets)} from the"
                         f" apply are performed {low:+d} to {high:+d} from it, not in the apply cycle")


def ramp(a, b, step, length=64):
    return Profile(kind=KIND_RAMP, length=length, a=cycles(a), b=cycles(b), step=cycles(step) & GAP_MASK)


@pyuvm.test()
class RampChangedByApply(ProfileStateTest):
    """Applies that give a running ramp a new STEP and B, taken by the next gap.

    Flow 0 of port 0 runs profile 0, a ramp from 20 cycles up to 40 by 2, and an apply 21 cycles
    before its eighth cell is formed turns the ramp down from there by 3 towards 10. Flow 0 of port 1
    runs profile 1, a ramp from 300 up to 600 by 30, and two applies fall between the forming of two
    of its cells, the first raising STEP and B and the second turning the ramp down by 30 towards 100.
    Each next gap must step and clamp the last gap by the table active when it is formed.
    """

    SEED = 27
    FALLING_APPLY = 128
    WIDE_APPLY = 700
    DOWN_APPLY = 900
    END = 2600

    async def scenario(self):
        side = self.env.flows_per_port
        flows = {
            0: FlowConfig(enable=True, tag=0, channel=1, profile=0),
            side: FlowConfig(enable=True, tag=side, channel=4, profile=1),
        }
        await self.program([ramp(20, 40, 2), ramp(300, 600, 30)], flows)
        self.n0 = await self.start_run()
        applies = [await self.apply_at({0: ramp(25, 10, -3)}, self.FALLING_APPLY),
                   await self.apply_at({1: ramp(30, 900, 70)}, self.WIDE_APPLY),
                   await self.apply_at({1: ramp(250, 100, -30)}, self.DOWN_APPLY)]
        await self.finish(flows, self.END)

        board = self.scoreboard
        board.notes.append(f"applies in run cycles {[cycle - self.n0 for cycle in applies]}")
        for flow in flows:
            model = [cell.first_accept - cell.origin for cell in self.model.sent if cell.flow == flow]
            seen = [record["first"] - self.n0 for record in self.bench.tx.cells[flow // side]]
            board.notes.append(f"flow {flow}: first beats in run cycles {seen[:12]}, model {model[:12]}")
        formed = [cell.formed for cell in self.model.sent if cell.flow == side]
        between = [cycle for cycle in formed if self.WIDE_APPLY <= cycle <= self.DOWN_APPLY]
        board.expect(not between, f"port 1 flow formed cells in run cycles {between}, between its two applies")
