import random

import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import (
    FlowConfig, KIND_CONSTANT, KIND_ON_OFF, KIND_PACED, KIND_RAMP, KIND_RANDOM, Profile, cycles,
)

PARAMETER_SETS = [dict(NUM_PORTS=4, FLOWS_PER_PORT=256, WINDOW=128)]
TIMEOUT_S = 1800

GAP_MASK = (1 << 40) - 1
RUN_CYCLES = 12_000
APPLY_AT = 5_000
RETURNS_FROM = 900
CROWD_DUE = 300
CROWD_CREDIT = 16
FULL_CREDIT = 4095
SAMPLE = 6

# port 0: every flow, the first five kinds at mixed lengths, about 0.7 beats a cycle
PORT0_PROFILES = [
    Profile(kind=KIND_CONSTANT, length=64, a=cycles(1400.25)),
    Profile(kind=KIND_ON_OFF, length=128, a=cycles(600), b=cycles(4001.5), burst=3),
    Profile(kind=KIND_RAMP, length=96, a=cycles(3000), b=cycles(800), step=(-cycles(75.5)) & GAP_MASK),
    Profile(kind=KIND_RANDOM, length=160, a=cycles(1000), b=cycles(2048)),
    Profile(kind=KIND_CONSTANT, length=256, a=cycles(2400.75)),
]
CROWD_PROFILE = 5
COLLIDE_PROFILES = (6, 7)
PACED_PROFILE = 8


@pyuvm.test()
class WholePortsAndMidRunApply(JtgTest):
    """Four ports of 256 flows, each compared cycle by cycle with the model.

    Port 0 runs all 256 flows with every profile kind but credit pacing, random start offsets and
    sixteen flows starting in one cycle. All 256 flows of port 1 fall due in one cycle on channel
    2, which has 16 credits, while every return is held back until run cycle 900. Port 2 has
    pairs of flows that collide in the same slot and overlap by one cycle, and the shadow entries
    of their profiles are rewritten and applied in mid-run, one of them from on/off bursts to a
    ramp. Port 3 has a credit-paced flow among constant ones.
    """

    CYCLE_LIMIT = 60_000
    SEED = 17
    # the ramp takes over from on/off bursts, so it starts from its own A
    APPLIED = Profile(kind=KIND_RAMP, length=160, a=cycles(80), b=cycles(40), step=(-cycles(2.5)) & GAP_MASK)

    async def scenario(self):
        await self.wait_init()
        generator = random.Random(self.SEED)
        per_port = self.env.flows_per_port
        profiles = list(PORT0_PROFILES)
        profiles.append(Profile(kind=KIND_CONSTANT, length=64, a=cycles(20_000)))
        profiles.append(Profile(kind=KIND_CONSTANT, length=128, a=cycles(57.5)))
        profiles.append(Profile(kind=KIND_ON_OFF, length=96, a=cycles(9), b=cycles(61.25), burst=4))
        profiles.append(Profile(kind=KIND_PACED, length=192))
        for index, profile in enumerate(profiles):
            await self.write_profile(index, profile)
        await self.apply_profiles()

        flows = {}
        for number in range(per_port):
            offset = 100 if number % 16 == 5 else generator.randrange(4000)
            flows[number] = FlowConfig(enable=True, tag=number, channel=number % 8,
                                       profile=number % len(PORT0_PROFILES), start_offset=offset,
                                       seed=generator.getrandbits(32))
        for number in range(per_port):
            flow = per_port + number
            flows[flow] = FlowConfig(enable=True, tag=flow, channel=2, profile=CROWD_PROFILE,
                                     start_offset=CROWD_DUE)
        base = 2 * per_port
        for pair in range(4):
            for member in range(2):
                flow = base + 2 * pair + member
                offset = 20 + 3 * pair + (member if pair % 2 else 0)
                flows[flow] = FlowConfig(enable=True, tag=flow, channel=pair if member else 3 - pair,
                                         profile=COLLIDE_PROFILES[pair % 2], start_offset=offset)
        base = 3 * per_port
        flows[base] = FlowConfig(enable=True, tag=base, channel=7, profile=PACED_PROFILE, start_offset=50)
        flows[base + 1] = FlowConfig(enable=True, tag=base + 1, channel=1, profile=COLLIDE_PROFILES[0], start_offset=52)
        flows[base + 2] = FlowConfig(enable=True, tag=base + 2, channel=7, profile=0, start_offset=60)
        for port in range(self.env.num_ports):
            for channel in range(8):
                await self.set_credit(port, channel, CROWD_CREDIT if (port, channel) == (1, 2) else FULL_CREDIT)
        words = [None] * 4
        for flow, config in flows.items():
            # the data registers keep their values, so only the words that change are written
            for number, word in enumerate(config.to_words()[:4]):
                if words[number] != word:
                    await self.regs.write("TBL_DATA", word, index=number)
                    words[number] = word
            await self.regs.table_write("TX_FLOW", flow, [])
            self.model.write_flow(flow, config)

        n0 = await self.start_run(lead=200)
        self.bench.credit.enabled = False
        await self.bench.wait_cycle(n0 + RETURNS_FROM)
        self.bench.credit.enabled = True
        await self.bench.wait_cycle(n0 + APPLY_AT - 600)
        await self.write_profile(COLLIDE_PROFILES[0], Profile(kind=KIND_CONSTANT, length=64, a=cycles(23.125)))
        await self.write_profile(COLLIDE_PROFILES[1], self.APPLIED)
        apply = await self.apply_profiles(self.env.timebase.time(n0 + APPLY_AT))
        await self.bench.wait_cycle(n0 + RUN_CYCLES)
        await self.drain(stop_at=self.cycle + 20)

        self.replay()
        self.check_transmit()
        board = self.scoreboard
        sent = [len(cells) for cells in self.bench.tx.cells]
        board.notes.append(f"cells per port {sent}, apply in cycle {apply}")
        crowd = [cell for cell in self.model.sent if cell.port == 1 and cell.seq == 0]
        board.expect(len(crowd) == per_port, f"{len(crowd)} of the crowd's first cells sent")
        collided = [cell for cell in self.model.sent if cell.port == 2 and cell.first_accept > cell.origin + cell.due]
        board.expect(len(collided) > 20, f"only {len(collided)} port 2 cells slipped")
        after = [cell for cell in self.model.sent if cell.port == 2 and cell.formed > apply - n0]
        board.expect({cell.length for cell in after} >= {64, 160}, "no port 2 cell from the applied profiles")
        sample = generator.sample(range(per_port), SAMPLE) + [per_port, 2 * per_port - 1]
        sample += list(range(2 * per_port, 2 * per_port + 8)) + [base, base + 1, base + 2]
        await self.check_flows(sample)
        await self.check_ports()
        await self.check_credit_counts(exact=True)


@pyuvm.test()
class WholePortsAndMidRunApplySameKinds(WholePortsAndMidRunApply):
    """As above, with the bursts of the second pair profile changed in length and gaps only."""

    APPLIED = Profile(kind=KIND_ON_OFF, length=160, a=cycles(12), b=cycles(120.75), burst=4)
