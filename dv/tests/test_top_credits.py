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


@pyuvm.test()
class CeilingWrites(JtgTest):
    """CREDIT_INIT written to 0 across a port's choices, from 0 beside a return, and below the counter."""

    CYCLE_LIMIT = 9_000
    SWEEPS = 12
    TRIALS = range(-2, 3)

    async def aimed_write(self, port, channel, value, landing):
        """A CREDIT_INIT write issued so that its BVALID falls in cycle landing, if the lag holds."""
        await self.bench.wait_cycle(landing - self.write_lag)
        return await self.write_credit_init(port, channel, value)

    async def sideband_idle(self, quiet=30):
        while not self.bench.credit.idle():
            await self.bench.wait_cycles(4)
        await self.bench.wait_cycles(quiet)

    async def scenario(self):
        await self.wait_init()
        bench = self.bench
        credit = bench.credit
        await self.write_profile(0, Profile(length=64, a=cycles(2)))
        await self.apply_profiles()
        flows = {}
        # port 0 sends on channel 0 in every second cycle, port 1 waits on channel 1
        for flow in range(4):
            flows[flow] = FlowConfig(enable=True, tag=flow, channel=0, profile=0, start_offset=flow)
            flows[256 + flow] = FlowConfig(enable=True, tag=256 + flow, channel=1, profile=0, start_offset=flow)
        for flow, config in flows.items():
            await self.write_flow(flow, config)
        await self.set_credit(0, 0, 200)
        n0 = await self.start_run()
        self.counts = []

        # the lag from the issue of a write to its BVALID, taken from a write to an idle channel
        issued = self.cycle
        self.write_lag = await self.write_credit_init(1, 7, 0) - issued

        # writes of 0 swept over the choices of channel 0, whose phase each restart sets anew
        zero_writes = []
        for sweep in range(self.SWEEPS):
            zero_writes.append(await self.aimed_write(0, 0, 0, n0 + 300 + 40 * sweep + sweep % 3))
            await self.write_credit_init(0, 0, 200)
            credit.add(self.cycle, 0, 0, 200)
        await self.write_credit_init(0, 0, 0)
        await self.sideband_idle()

        # a write from 0 to 3 around the cycle after a return on port 1 channel 1
        await bench.wait_cycle(n0 + 100)
        trials = []
        for offset in self.TRIALS:
            transfer = self.cycle + 20
            credit.add(transfer, 1, 1, 2)
            landing = await self.aimed_write(1, 1, 3, transfer + 1 + offset)
            trials.append((transfer, landing))
            await bench.wait_cycle(transfer + 24)
            await self.write_credit_init(1, 1, 0)
            await self.sideband_idle()
            value, accepted = await self.regs.read_timed("CREDIT_COUNT", port=1, channel=1)
            self.counts.append((accepted, 1, 1, value))

        # a ceiling lowered below the counter twice while channel 0 sends
        await self.write_credit_init(0, 0, 150)
        credit.add(self.cycle, 0, 0, 150)
        await bench.wait_cycles(80)
        lowered = [await self.write_credit_init(0, 0, 10)]
        await bench.wait_cycles(41)
        lowered.append(await self.write_credit_init(0, 0, 2))
        await bench.wait_cycles(60)

        await self.drain(stop_at=self.cycle + 40)
        self.replay()
        self.check_transmit()
        for text in self.first_differences():
            self.logger.info(text)
        await self.check_credit_counts(exact=True)
        await self.check_ports()
        await self.check_flows([0, 256])
        err = await self.regs.read("ERR")
        self.scoreboard.expect(err == self.err_bit("CREDIT_OVERFLOW") and bool(self.model.credit_overflow[0]),
                               f"ERR {err:#x}, model overflows {len(self.model.credit_overflow[0])}")
        self.check_counts_read()
        self.check_reach(zero_writes, trials, lowered)

    def check_counts_read(self):
        """Counters read during the run, where the model's counter holds around the read."""
        for accepted, port, channel, value in self.counts:
            around = {self.model.credits_at(cycle, port)[channel] for cycle in range(accepted - 2, accepted + 3)}
            self.scoreboard.expect(around == {value}, f"CREDIT_COUNT {port}.{channel} {value} read in cycle"
                                                      f" {accepted}, model {sorted(around)}")

    def check_reach(self, zero_writes, trials, lowered):
        """The writes met what they were aimed at, in the model."""
        model = self.model
        chosen = {(choice.port, choice.channel, choice.cycle) for choice in model.choices}
        board = self.scoreboard
        # the port chooses channel 0 in every second cycle, so a write that lands in a choice cycle is in
        # c of that choice and in c - 2 of the next, and one that lands a cycle later is in c - 1 of the next
        for distance, where in ((0, "c and c - 2"), (1, "c - 1")):
            board.expect(any((0, 0, landing - distance) in chosen for landing in zero_writes),
                         f"no write of 0 landed in {where} of a choice of channel 0")
        met = [(transfer, landing) for transfer, landing in trials
               if landing == transfer + 1 and (1, 1, transfer + 2) in chosen]
        board.expect(bool(met), f"no write from 0 landed in the cycle after a return and before its choice: {trials}")
        for landing, ceiling in zip(lowered, (10, 2)):
            count = model.credits_at(landing, 0)[0]
            board.expect(count > ceiling and landing in model.credit_overflow[0],
                         f"the ceiling of {ceiling} in cycle {landing} met a counter of {count}")
