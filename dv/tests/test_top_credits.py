import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model import fabric as fab
from dv.model.emission import FlowConfig, Profile, cycles
from dv.model.fabric import FabricSettings
from dv.model.receive import CREDIT_OVERFLOW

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


class AimedCeilings(JtgTest):
    """CREDIT_INIT writes aimed at a cycle."""

    async def measure_write_lag(self):
        """The lag from the issue of a write to its BVALID, taken from a write to an idle channel."""
        issued = self.cycle
        self.write_lag = await self.write_credit_init(1, 7, 0) - issued

    async def aimed_write(self, port, channel, value, landing):
        """A CREDIT_INIT write issued so that its BVALID falls in cycle landing, if the lag holds."""
        await self.bench.wait_cycle(landing - self.write_lag)
        return await self.write_credit_init(port, channel, value)

    async def sideband_idle(self, quiet=30):
        while not self.bench.credit.idle():
            await self.bench.wait_cycles(4)
        await self.bench.wait_cycles(quiet)


@pyuvm.test()
class CeilingWrites(AimedCeilings):
    """CREDIT_INIT written to 0 across a port's choices, from 0 beside a return, and below the counter."""

    CYCLE_LIMIT = 9_000
    SWEEPS = 12
    TRIALS = range(-2, 3)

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

        await self.measure_write_lag()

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


@pyuvm.test()
class OverflowMeetsLowering(AimedCeilings):
    """A ceiling lowered below one channel's counter around the cycle in which a return overflows another
    channel of the port."""

    CYCLE_LIMIT = 12_000
    TRIALS = range(-2, 3)
    PORT = 0
    LOWERED = 2
    FULL = 5

    async def outcome(self):
        """ERR, irq_o, IRQ_STATUS, the port's overflow counter and both counters, each with its read cycle."""
        regs = self.regs
        port = self.PORT
        found = {"at": self.cycle}
        found["err"], found["err_at"] = await regs.read_timed("ERR")
        found["irq"] = found["err_at"] in self.bench.irq_trace
        found["irq_status"] = await regs.read("IRQ_STATUS")
        words = await regs.table_read("PORT_LIVE", 16 * port + CREDIT_OVERFLOW, 2)
        found["overflows"] = words[0] | (words[1] << 32)
        for channel in (self.LOWERED, self.FULL):
            value, accepted = await regs.read_timed("CREDIT_COUNT", port=port, channel=channel)
            found[channel] = (value & 0xFFF, accepted)
        found["end"] = self.cycle
        return found

    async def scenario(self):
        await self.wait_init()
        bench = self.bench
        credit = bench.credit
        port, lowered, full = self.PORT, self.LOWERED, self.FULL
        await self.set_credit(port, lowered, 100)
        await self.set_credit(port, full, 10)
        written = await self.regs.write("ERR_MASK", self.err_bit("CREDIT_OVERFLOW"))
        await self.irq_follows(written, False, False, "ERR_MASK CREDIT_OVERFLOW before the run")
        n0 = await self.start_run()
        await bench.wait_cycle(n0)
        await self.measure_write_lag()

        # each trial starts with ERR cleared, the lowered channel at 100 and the full one at its ceiling of 10
        self.reads = []
        self.clears = []
        trials = []
        cleared = 0
        for offset in self.TRIALS:
            self.reads.append((cleared, await self.outcome()))
            planned = self.cycle + 20
            credit.add(planned, port, full, 3)
            landing = await self.aimed_write(port, lowered, 50, planned + 1 + offset)
            trials.append((planned, landing))
            await self.sideband_idle(quiet=200)
            self.reads.append((cleared, await self.outcome()))

            # ceiling raised and counter refilled to it, which is no overflow
            await self.write_credit_init(port, lowered, 100)
            credit.add(self.cycle + 4, port, lowered, 50)
            await self.sideband_idle()
            cleared = await self.regs.write("ERR", self.err_bit("CREDIT_OVERFLOW"))
            self.clears.append((cleared, await self.irq_levels(cleared)))
        self.reads.append((cleared, await self.outcome()))

        await self.drain(stop_at=self.cycle + 40)
        self.replay()
        self.check_transmit()
        await self.check_credit_counts(exact=True)
        await self.check_ports()
        self.check_reads()
        self.check_clears()
        self.check_reach(trials)

    def check_reads(self):
        """Every outcome read during the run against the model."""
        model = self.model
        board = self.scoreboard
        port = self.PORT
        overflow_bit = self.err_bit("CREDIT_OVERFLOW")
        overflows = model.credit_overflow[port]
        for cleared, found in self.reads:
            at = found["at"]
            board.expect(not [cycle for cycle in overflows if at - 150 <= cycle <= found["end"]],
                         f"model overflow during the reads from cycle {at}, so they prove nothing")
            want = sum(1 for cycle in overflows if cycle < at)
            board.expect(found["overflows"] == want,
                         f"CREDIT_OVERFLOW of port {port} {found['overflows']} in cycle {at}, model {want}")
            raised = any(cleared <= cycle < at for cycle in overflows)
            want_err = overflow_bit if raised else 0
            board.expect(found["err"] == want_err, f"ERR {found['err']:#x} in cycle {at}, model {want_err:#x}")
            board.expect(found["irq_status"] == want_err,
                         f"IRQ_STATUS {found['irq_status']:#x} in cycle {at}, model {want_err:#x}")
            board.expect(found["irq"] == raised, f"irq_o {int(found['irq'])} in cycle {found['err_at']}, ERR"
                                                 f" {want_err:#x} masked in")
            for channel in (self.LOWERED, self.FULL):
                value, accepted = found[channel]
                around = {model.credits_at(cycle, port)[channel] for cycle in range(accepted - 2, accepted + 3)}
                board.expect(around == {value}, f"CREDIT_COUNT {port}.{channel} {value} read in cycle {accepted},"
                                                f" model {sorted(around)}")

    def check_clears(self):
        """irq_o around each clear of ERR, high in its BVALID cycle if the model overflowed since the last
        clear and low from the next cycle."""
        overflows = self.model.credit_overflow[self.PORT]
        since = 0
        for cleared, seen in self.clears:
            near = [cycle for cycle in overflows if cleared - 150 <= cycle <= cleared + len(seen)]
            self.scoreboard.expect(not near, f"model overflows {near} around the clear in cycle {cleared}")
            raised = any(since <= cycle < cleared for cycle in overflows)
            self.expect_irq_levels(seen, cleared, raised, False, "ERR.CREDIT_OVERFLOW cleared")
            since = cleared

    def check_reach(self, trials):
        """The model shows both channels clamped in one cycle, counted once, and the neighbouring landings."""
        model = self.model
        board = self.scoreboard
        port = self.PORT
        transfers = [cycle for cycle, where, channel, count in self.bench.credit.transfers
                     if (where, channel, count) == (port, self.FULL, 3)]
        clamps = model.credit_clamps[port]
        distances = []
        for planned, landing in trials:
            transfer = min((cycle for cycle in transfers if cycle >= planned), default=None)
            board.expect(transfer == planned, f"return planned for cycle {planned} transferred in {transfer}")
            if transfer is None:
                continue
            overflow = transfer + 1
            distance = landing - overflow
            distances.append(distance)
            board.expect((overflow, self.FULL) in clamps and (landing, self.LOWERED) in clamps,
                         f"model clamps of channels {self.FULL} in {overflow} and {self.LOWERED} in {landing}:"
                         f" {[clamp for clamp in clamps if abs(clamp[0] - overflow) <= 3]}")
            counted = [cycle for cycle in model.credit_overflow[port] if abs(cycle - overflow) <= 3]
            want = [overflow] if distance == 0 else sorted({overflow, landing})
            board.expect(counted == want, f"model overflows {counted} around cycle {overflow}, expected {want}")
        board.notes.append(f"lowering landed at {distances} from the overflow of the return, port counter read"
                           f" {[found['overflows'] for _, found in self.reads]}")
        board.expect({-1, 0, 1} <= set(distances),
                     f"lowering landed at {distances} from the overflow of the return, not at -1, 0 and 1")
