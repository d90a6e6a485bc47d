import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import FlowConfig, KIND_ON_OFF, Profile, cycles

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600

RATES = [
    # profile, length, gap in cycles, channel
    (0, 64, 7.25, 0),
    (1, 128, 13.0, 0),
    (2, 256, 31.5, 1),
    (3, 96, 19.75, 2),
    (4, 160, 41.125, 7),
]


@pyuvm.test()
class ConstantRateExactCycles(JtgTest):
    """Several constant-rate flows on port 0 with tready high: every accept cycle as the model has it."""

    CYCLE_LIMIT = 30_000

    async def scenario(self):
        await self.wait_init()
        for index, length, gap, _ in RATES:
            await self.write_profile(index, Profile(length=length, a=cycles(gap)))
        await self.apply_profiles()

        flows = {}
        for number, (index, _, _, channel) in enumerate(RATES):
            flows[number] = FlowConfig(enable=True, channel=channel, profile=index, tag=number,
                                       initial_seq=1000 * number, start_offset=3 * number, seed=number + 1)
        await self.setup_flows(flows, credit=64)

        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + 6000)
        await self.drain(stop_at=self.cycle + 60)

        self.replay()
        self.check_transmit()
        self.scoreboard.expect(len(self.model.sent) > 800, f"only {len(self.model.sent)} cells sent")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_credit_counts(exact=True)


@pyuvm.test()
class RateAndLengthSweep(JtgTest):
    """One flow at a time through lengths 64 to 256 and gaps down to the cell time, with tready high.

    Each flow sends a burst of 40 cells at its rate and then rests for longer than the test.
    """

    CYCLE_LIMIT = 30_000

    async def scenario(self):
        await self.wait_init()
        cases = [(64, 2.0), (68, 3.0), (100, 4.5), (124, 4.0), (132, 5.0), (192, 6.0), (252, 8.0), (256, 8.75)]
        # lengths outside 64 to 256 or off the 4-byte grid are clamped and rounded down
        cases += [(30, 3.0), (0x1FF, 9.0), (131, 5.0)]
        for index, (length, gap) in enumerate(cases):
            await self.write_profile(index, Profile(kind=KIND_ON_OFF, length=length, a=cycles(gap), b=cycles(60000),
                                                    burst=40))
        await self.apply_profiles()

        flows = {}
        for index in range(11):
            flows[index] = FlowConfig(enable=True, channel=index % 8, profile=index, tag=index,
                                      start_offset=index * 400)
        await self.setup_flows(flows, credit=64)
        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + 11 * 400 + 200)
        await self.drain(stop_at=self.cycle + 60)

        self.replay()
        self.check_transmit()
        lengths = sorted({cell.length for cell in self.model.sent})
        self.scoreboard.expect(lengths == [64, 68, 100, 124, 128, 132, 192, 252, 256],
                               f"model lengths {lengths}")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_credit_counts(exact=True)
