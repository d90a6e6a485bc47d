import numpy as np
import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model import fabric as fab
from dv.model.emission import FlowConfig, KIND_RANDOM, Profile, cycles
from dv.model.fabric import FabricSettings
from dv.model.receive import STALE_EPOCH

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600

STEPS = [1 << 20, -(1 << 19) + 5, 3, -(1 << 24), 1 << 30, 77, -1000]


def stall_pattern(seed: int, length: int = 8192):
    """Bursty tready: runs of low cycles, so first beats wait several cycles."""
    generator = np.random.default_rng(seed)
    ready = np.ones(length, dtype=bool)
    position = 0
    while position < length:
        position += int(generator.integers(4, 40))
        ready[position:position + int(generator.integers(1, 9))] = False
        position += 9
    return lambda cycle: bool(ready[cycle % length])


@pyuvm.test()
class LatencyThroughStepsAndStalls(JtgTest):
    """Corrections, steps while first beats wait on tready, epoch correction, stale cells and histograms."""

    CYCLE_LIMIT = 40_000
    FABRIC = FabricSettings(delay=12, jitter=30, credit_delay=5)
    SEED = 5

    async def scenario(self):
        await self.wait_init()
        await self.set_tx_corr(0, -5000)
        await self.set_rx_corr(0, 777)
        await self.set_tx_corr(1, 123456)
        await self.set_rx_corr(1, -99)
        await self.set_histogram(0, 1_000_000, 17)
        await self.set_histogram(1, 0, 20)
        await self.write_profile(0, Profile(kind=KIND_RANDOM, length=128, a=cycles(9), b=cycles(20)))
        await self.write_profile(1, Profile(length=64, a=cycles(11.5)))
        await self.apply_profiles()

        side = self.env.flows_per_port
        flows = {
            0: FlowConfig(enable=True, tag=0, profile=0, seed=0x1234_5678, start_offset=0),
            1: FlowConfig(enable=True, tag=1, channel=4, profile=1, start_offset=7),
            side: FlowConfig(enable=True, tag=side + 2, channel=0, profile=1, start_offset=2),
        }
        await self.setup_flows(flows, credit=64)
        # one cell of flow 1 is held back across four steps, so it arrives stale
        self.env.fabric.plan(1, 20, fab.HOLD, depth=WINDOW_HOLD)
        for port in range(self.env.num_ports):
            self.bench.tready_pattern[port] = stall_pattern(100 + port)

        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + 300)
        for step in STEPS:
            await self.step_time(step)
            await self.bench.wait_cycles(260)
        await self.bench.wait_cycle(self.cycle + 300)
        await self.drain(stop_at=self.cycle + 60)

        self.replay()
        self.check_transmit()
        analyzer = self.env.analyzer
        distances = {verdict.epoch_distance for verdict in analyzer.verdicts if verdict.kind == "classified"}
        self.scoreboard.expect({0, 1} <= distances, f"epoch distances seen {sorted(distances)}")
        self.scoreboard.expect(analyzer.counters[1][STALE_EPOCH] + analyzer.counters[0][STALE_EPOCH] >= 1,
                               "no stale cell")
        slipped = sum(1 for cell in self.model.sent if cell.first_accept > cell.first_present)
        self.scoreboard.expect(slipped > 20, f"only {slipped} first beats waited on tready")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_histograms()
        await self.check_credit_counts(exact=True)


WINDOW_HOLD = 150
