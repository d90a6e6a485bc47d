import random

import pyuvm

from dv.env.jtg_env import JtgTest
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
