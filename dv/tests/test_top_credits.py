import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model import fabric as fab
from dv.model.emission import FlowConfig, Profile, cycles
from dv.model.fabric import FabricSettings

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600

CROWD = range(16, 48)


@pyuvm.test()
class CreditsWithheldAndReturned(JtgTest):
    """Small credit pools, returns held back and released, lost returns, overflow and starvation."""

    CYCLE_LIMIT = 30_000
    FABRIC = FabricSettings(delay=9, jitter=4, credit_delay=20)
    SEED = 3

    async def scenario(self):
        await self.wait_init()
        regs = self.regs
        await self.write_profile(0, Profile(length=64, a=cycles(4)))
        await self.write_profile(1, Profile(length=128, a=cycles(5.5)))
        await self.write_profile(2, Profile(length=96, a=cycles(100)))
        await self.apply_profiles()

        flows = {
            0: FlowConfig(enable=True, tag=0, channel=0, profile=0, start_offset=0),
            1: FlowConfig(enable=True, tag=1, channel=1, profile=1, start_offset=3),
        }
        # a whole crowd due in one cycle on a channel that has no credit then
        for flow in CROWD:
            flows[flow] = FlowConfig(enable=True, tag=flow, channel=2, profile=2, start_offset=600)
        for flow, config in flows.items():
            await self.write_flow(flow, config)
        await self.set_credit(0, 0, 3)
        await self.set_credit(0, 1, 2)
        await self.set_credit(0, 2, 4)
        await self.set_starve_timeout(0, 0, 50)
        # one return of each small pool never comes back
        self.env.fabric.plan(0, 40, fab.WITHHOLD)
        self.env.fabric.plan(1, 60, fab.WITHHOLD)

        n0 = await self.start_run()
        credit = self.bench.credit
        await self.bench.wait_cycle(n0 + 400)
        credit.enabled = False
        for _ in range(6):
            await self.check_credit_counts()
            await self.bench.wait_cycles(50)
        credit.enabled = True
        # the crowd's second round falls due while the returns are held back
        await self.bench.wait_cycle(n0 + 650)
        credit.enabled = False
        await self.bench.wait_cycle(n0 + 900)
        credit.enabled = True
        await self.bench.wait_cycle(n0 + 2000)
        for _ in range(4):
            await self.check_credit_counts()
            await self.bench.wait_cycles(40)

        await self.drain(stop_at=self.cycle + 60)
        # a return above the ceiling and one for an absent port
        credit.add(self.cycle, 0, 1, 5)
        credit.add(self.cycle, 5, 0, 9)
        await self.bench.wait_cycles(60)
        self.end_cycle = self.cycle

        self.replay()
        self.check_transmit()
        crowd = sorted(cell.first_accept for cell in self.model.sent if cell.flow in CROWD)
        self.scoreboard.expect(len(crowd) >= len(CROWD), f"{len(crowd)} crowd cells sent")
        await self.check_credit_counts(exact=True)
        await self.check_flows(list(flows)[:2] + [CROWD[0], CROWD[-1]])
        await self.check_ports()
        err = await regs.read("ERR")
        self.scoreboard.expect(bool(err & regs.map.mask("ERR", "CREDIT_OVERFLOW")) == bool(self.model.credit_overflow[0]),
                               f"ERR.CREDIT_OVERFLOW {err:#x}, model overflows {self.model.credit_overflow[0]}")
        self.scoreboard.expect(bool(err & regs.map.mask("ERR", "CREDIT_STARVED")) == bool(self.model.starved_errors),
                               f"ERR.CREDIT_STARVED {err:#x}, model {self.model.starved_errors[:3]}")
        self.scoreboard.expect(bool(self.model.starved_errors) and bool(self.model.credit_overflow[0]),
                               "the credit test raised no starvation or no overflow in the model")
