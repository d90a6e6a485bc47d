import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import FlowConfig, Profile, cycles

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600


class BackToBack(JtgTest):
    CYCLE_LIMIT = 20_000
    LENGTH = 64
    COUNT = 1500

    async def scenario(self):
        await self.wait_init()
        beats = (self.LENGTH + 31) // 32
        await self.write_profile(0, Profile(length=self.LENGTH, a=cycles(beats)))
        await self.apply_profiles()
        flows = {0: FlowConfig(enable=True, tag=0, start_offset=5)}
        await self.setup_flows(flows, credit=128, channels=[0])

        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + 5 + beats * self.COUNT)
        await self.drain(stop_at=self.cycle + 40)

        self.replay()
        self.check_transmit()
        sent = [record for record in self.bench.tx.cells[0]]
        self.scoreboard.expect(len(sent) >= self.COUNT, f"{len(sent)} cells sent")
        # the cells fill the link: one beat in every cycle
        for before, after in zip(sent, sent[1:]):
            if after["first"] != before["last"] + 1:
                self.scoreboard.error(f"gap between cells at cycles {before['last']} and {after['first']}")
                break
        slip = await self.regs.table_read("SLIP", 0, 4)
        self.scoreboard.expect(slip[:3] == [0, 0, 0], f"slip counters {slip[:3]} on a flow that never waits")
        self.scoreboard.expect(slip[3] == len(sent), f"slip table sent {slip[3]}, monitor {len(sent)}")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_credit_counts(exact=True)


@pyuvm.test()
class BackToBack64(BackToBack):
    LENGTH = 64


@pyuvm.test()
class BackToBack256(BackToBack):
    LENGTH = 256
    COUNT = 500
