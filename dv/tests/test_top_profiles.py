import numpy as np
import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import (
    FlowConfig, KIND_ON_OFF, KIND_PACED, KIND_RAMP, KIND_RANDOM, Profile, cycles,
)

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600

GAP_MASK = (1 << 40) - 1


def random_ready(seed: int, low: float, length: int = 4096):
    ready = np.random.default_rng(seed).random(length) >= low
    return lambda cycle: bool(ready[cycle % length])


@pyuvm.test()
class EveryProfileKind(JtgTest):
    """Ramp down and up, bursts, random gaps and credit pacing, with tready stalls on port 1."""

    CYCLE_LIMIT = 30_000

    async def scenario(self):
        await self.wait_init()
        profiles = [
            Profile(kind=KIND_RAMP, length=64, a=cycles(40), b=cycles(6.5), step=(-cycles(1.25)) & GAP_MASK),
            Profile(kind=KIND_RAMP, length=100, a=cycles(8), b=cycles(30), step=cycles(0.375)),
            # a ramp that starts beyond its limit
            Profile(kind=KIND_RAMP, length=64, a=cycles(50), b=cycles(20), step=cycles(3)),
            Profile(kind=KIND_ON_OFF, length=128, a=cycles(4), b=cycles(90.5), burst=5),
            Profile(kind=KIND_ON_OFF, length=64, a=cycles(4), b=cycles(33), burst=0),
            Profile(kind=KIND_RANDOM, length=160, a=cycles(12), b=cycles(40)),
            Profile(kind=KIND_PACED, length=96),
            Profile(kind=KIND_PACED, length=256),
        ]
        for index, profile in enumerate(profiles):
            await self.write_profile(index, profile)
        await self.apply_profiles()

        side = self.env.flows_per_port
        flows = {
            0: FlowConfig(enable=True, tag=0, channel=0, profile=0, start_offset=0),
            1: FlowConfig(enable=True, tag=1, channel=1, profile=1, start_offset=5),
            2: FlowConfig(enable=True, tag=2, channel=2, profile=2, start_offset=9),
            3: FlowConfig(enable=True, tag=3, channel=3, profile=3, start_offset=13),
            4: FlowConfig(enable=True, tag=4, channel=3, profile=4, start_offset=17),
            5: FlowConfig(enable=True, tag=5, channel=4, profile=5, seed=0, start_offset=21),
            side: FlowConfig(enable=True, tag=side, channel=0, profile=6, start_offset=3),
            side + 1: FlowConfig(enable=True, tag=side + 1, channel=6, profile=7, start_offset=400, seed=77),
            side + 2: FlowConfig(enable=True, tag=side + 2, channel=6, profile=5, seed=0xFFFF_FFFF, start_offset=1),
        }
        await self.setup_flows(flows, credit=40)
        self.bench.tready_pattern[1] = random_ready(8, 0.25)

        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + 3000)
        await self.drain(stop_at=self.cycle + 60)

        self.replay()
        self.check_transmit()
        paced = [cell for cell in self.model.sent if cell.flow == side]
        self.scoreboard.expect(len(paced) > 100, f"{len(paced)} credit-paced cells")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_credit_counts(exact=True)


@pyuvm.test()
class ResynchronizeOnePort(JtgTest):
    """RESYNC on port 0: no choice from the cycle after BVALID, drain, load and choose again."""

    CYCLE_LIMIT = 30_000

    async def scenario(self):
        await self.wait_init()
        regs = self.regs
        await self.write_profile(0, Profile(length=64, a=cycles(5)))
        await self.write_profile(1, Profile(length=192, a=cycles(17)))
        await self.apply_profiles()
        flows = {
            0: FlowConfig(enable=True, tag=0, channel=0, profile=0),
            1: FlowConfig(enable=True, tag=1, channel=5, profile=1, start_offset=2),
            self.env.flows_per_port: FlowConfig(enable=True, tag=300, channel=0, profile=0, start_offset=1),
        }
        await self.setup_flows(flows, credit=6)
        for port in range(self.env.num_ports):
            await regs.write("DRAIN_TIME", 37, port=port)
            self.model.drain_time[port] = 37

        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + 500)
        # returns are held back, so the counters are low when the load step refills them
        self.bench.credit.enabled = False
        await self.bench.wait_cycles(30)
        bvalid = await regs.write("RESYNC", 1, port=0)
        self.model.schedule_resync(0, bvalid)
        phases = set()
        readings = []
        for _ in range(40):
            value, accepted = await regs.read_timed("RESYNC", port=0)
            phases.add(value & 3)
            readings.append((accepted, value & 3))
            if self.cycle > bvalid + 400:
                break
        self.bench.credit.enabled = True
        await self.bench.wait_cycle(n0 + 1500)
        await self.drain(stop_at=self.cycle + 60)

        self.replay()
        self.scoreboard.notes.append(f"RESYNC BVALID in cycle {bvalid}, phases read {readings[:12]},"
                                     f" model phases {self.model.resync_log}")
        self.check_transmit()
        self.scoreboard.expect(2 in phases, f"RESYNC phases read {sorted(phases)}")
        self.scoreboard.expect(await regs.read("RESYNC", port=0) & 3 == 0, "RESYNC phase not idle at the end")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_credit_counts(exact=True)
