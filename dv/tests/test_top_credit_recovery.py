import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import CHOICE_LEAD, FlowConfig, Profile, cycles
from dv.model.fabric import FabricSettings

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600

GAP = 9
FIRST_DUE = 40
CEILING = 3
# run cycles and counts of returns, each applied in the cycle after its transfer, which is a
# choice cycle on the same counter: at the ceiling (37 to 73), then with the counter at 1 and 2
# after it ran out (131 to 135); the return in 130 restarts the waiting cell
RETURNS = [(37, 1), (46, 1), (55, 1), (64, 2), (73, 1), (130, 1), (131, 1), (133, 2), (135, 0)]
TOGETHER = [37, 46, 55, 64, 73, 131, 133, 135]
OVERFLOW_AT = 65
EXCESS_AT = 220
DRAIN = 200
RESYNC_AT = 60


class CountReads:
    """CREDIT_COUNT reads with their accept cycles, compared with the model after the run."""

    def __init__(self, test):
        self.test = test
        self.reads = []

    async def read(self, port, channel):
        value, accepted = await self.test.regs.read_timed("CREDIT_COUNT", port=port, channel=channel)
        self.reads.append((accepted, port, channel, value & 0xFFF))

    def check(self):
        model = self.test.model
        for accepted, port, channel, value in self.reads:
            # a read may show the state of the cycle after its acceptance
            want = {model.credits_at(accepted, port)[channel], model.credits_at(accepted + 1, port)[channel]}
            self.test.scoreboard.expect(value in want, f"CREDIT_COUNT {port}.{channel} read in cycle {accepted}:"
                                                       f" {value}, model {sorted(want)}")


@pyuvm.test()
class ReturnAndConsumeInOneCycle(JtgTest):
    """Returns applied in the cycle of a choice on the same counter, at its ceiling and below.

    Port 0 channel 1 has a ceiling of 3 and one flow at gap 9, chosen two cycles before each due
    cycle. The fabric returns nothing, and the test sends every return. At the ceiling a return of
    1 in a choice cycle leaves the counter unchanged without an overflow, and a return of 2
    overflows by one. Later returns of 1, 2 and 0 meet choices with the counter below the
    ceiling, and an excess return of 200 refills the empty counter with an overflow.
    """

    CYCLE_LIMIT = 15_000
    FABRIC = FabricSettings(withhold=1.0)

    async def scenario(self):
        await self.wait_init()
        regs = self.regs
        await self.write_profile(0, Profile(length=64, a=cycles(GAP)))
        await self.apply_profiles()
        flows = {5: FlowConfig(enable=True, tag=5, channel=1, start_offset=FIRST_DUE)}
        await self.setup_flows(flows, credit=0, channels=[])
        await self.set_credit(0, 1, CEILING)

        n0 = await self.start_run()
        for run_cycle, count in RETURNS + [(EXCESS_AT, 200)]:
            self.bench.credit.add(n0 + run_cycle, 0, 1, count)
        reads = CountReads(self)
        for run_cycle in (100, 200, EXCESS_AT + 40):
            await self.bench.wait_cycle(n0 + run_cycle)
            await reads.read(0, 1)
        await self.drain(stop_at=self.cycle + 20)

        self.replay()
        self.check_transmit()
        reads.check()
        board = self.scoreboard
        chosen = sorted(cell.chosen - n0 for cell in self.model.sent if cell.flow == 5)
        board.notes.append(f"choices in run cycles {chosen[:16]}")
        board.expect(all(run_cycle + 1 in chosen for run_cycle in TOGETHER),
                     f"returns in run cycles {TOGETHER} are not each followed by a choice: {chosen[:16]}")
        overflows = [cycle - n0 for cycle in self.model.credit_overflow[0]]
        board.expect(overflows == [OVERFLOW_AT, EXCESS_AT + 1], f"model overflows in run cycles {overflows}")
        err = await regs.read("ERR")
        board.expect(bool(err & regs.map.mask("ERR", "CREDIT_OVERFLOW")), f"ERR {err:#x} without CREDIT_OVERFLOW")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_credit_counts(exact=True)


@pyuvm.test()
class ResynchronizeWithReturnsInFlight(JtgTest):
    """RESYNC on an idle port while returns are in flight: they count during DRAIN, one is lost in LOAD.

    Port 0 runs out of credit on channels 0 and 4, and the fabric returns each credit 150 cycles
    after the cell. RESYNC is written once the port is idle, so STOP is one cycle long, DRAIN
    takes 200 cycles and LOAD falls in cycle b + 2 + 200. The returns of the fabric land during
    DRAIN, with an excess one that overflows. The test sends one return in the cycle before
    LOAD, which is discarded, and one in the LOAD cycle, which counts.
    """

    CYCLE_LIMIT = 15_000
    FABRIC = FabricSettings(credit_delay=150)

    async def scenario(self):
        await self.wait_init()
        regs = self.regs
        await self.write_profile(0, Profile(length=64, a=cycles(3.5)))
        await self.write_profile(1, Profile(length=128, a=cycles(6.25)))
        await self.apply_profiles()
        flows = {
            0: FlowConfig(enable=True, tag=0, channel=0, profile=0, start_offset=2),
            1: FlowConfig(enable=True, tag=1, channel=4, profile=1, start_offset=3),
        }
        await self.setup_flows(flows, credit=0, channels=[])
        await self.set_credit(0, 0, 4)
        await self.set_credit(0, 4, 3)
        for port in range(self.env.num_ports):
            await regs.write("DRAIN_TIME", DRAIN, port=port)
            self.model.drain_time[port] = DRAIN

        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + RESYNC_AT)
        bvalid = await regs.write("RESYNC", 1, port=0)
        self.model.schedule_resync(0, bvalid)
        load = bvalid + 2 + DRAIN
        credit = self.bench.credit
        credit.add(bvalid + 120, 0, 0, 9)
        credit.add(load - 1, 0, 4, 2)
        credit.add(load, 0, 0, 1)
        reads = CountReads(self)
        for when in (bvalid + 10, bvalid + 190, load + 4):
            await self.bench.wait_cycle(when)
            await reads.read(0, 0)
            await reads.read(0, 4)
        await self.bench.wait_cycle(n0 + 900)
        await self.drain(stop_at=self.cycle + 20)

        self.replay()
        self.check_transmit()
        reads.check()
        board = self.scoreboard
        board.notes.append(f"RESYNC BVALID in cycle {bvalid}, model phases {self.model.resync_log}")
        board.expect(self.model.resync_log == [(bvalid + 2, 0, "drain"), (load, 0, "load")],
                     f"model phases {self.model.resync_log}, expected drain from {bvalid + 2} and load in {load}")
        transfers = [(cycle, port, channel) for cycle, port, channel, _ in credit.transfers]
        board.expect((load - 1, 0, 4) in transfers and (load, 0, 0) in transfers,
                     f"the returns around the load cycle {load} were sent in {transfers[-4:]}")
        in_drain = [cycle for cycle, port, _ in transfers if port == 0 and bvalid + 2 <= cycle < load - 1]
        board.expect(len(in_drain) >= 4, f"only {len(in_drain)} returns landed during DRAIN")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_credit_counts(exact=True)


SWEEP_GAP = 6
SWEEP_DUE = 40
SWEEP_CEILING = 3
SWEEP_DRAIN = 20
SWEEP_TRIALS = 12
# a multiple of the gap, so each trial lands one cycle later on the port's pattern of choices
SWEEP_SPACING = 20 * SWEEP_GAP
SWEEP_FIRST = 150
PHASES = {"idle": 0, "stop": 1, "drain": 2, "load": 3}


@pyuvm.test()
class ResynchronizeAcrossCreditTraffic(JtgTest):
    """RESYNC of port 0 with BVALID swept over twelve consecutive cycles of its credit traffic.

    Port 0 sends two flows at gap 6, three cycles apart, on channels 0 and 3 with a ceiling of 3,
    and the fabric returns each credit four cycles after the last beat, so the port chooses,
    sends and gets a return every three cycles. Port 1 keeps sending two flows of its own on the
    same sideband. Each trial lands one cycle later on that pattern, and the port catches up on
    its schedule before the next. The counters and the phase are read during each resync.
    """

    CYCLE_LIMIT = 12_000
    FABRIC = FabricSettings(credit_delay=4)

    async def scenario(self):
        await self.wait_init()
        regs = self.regs
        bench = self.bench
        side = self.env.flows_per_port
        await self.write_profile(0, Profile(length=64, a=cycles(SWEEP_GAP)))
        await self.write_profile(1, Profile(length=96, a=cycles(5)))
        await self.apply_profiles()
        flows = {
            0: FlowConfig(enable=True, tag=0, channel=0, start_offset=SWEEP_DUE),
            1: FlowConfig(enable=True, tag=1, channel=3, start_offset=SWEEP_DUE + SWEEP_GAP // 2),
            side: FlowConfig(enable=True, tag=side, channel=0, profile=1, start_offset=SWEEP_DUE + 1),
            side + 1: FlowConfig(enable=True, tag=side + 1, channel=6, start_offset=SWEEP_DUE + 2),
        }
        await self.setup_flows(flows, credit=0, channels=[])
        for port, channel in ((0, 0), (0, 3), (1, 0), (1, 6)):
            await self.set_credit(port, channel, SWEEP_CEILING)
        issued = self.cycle
        lag = await regs.write("DRAIN_TIME", SWEEP_DRAIN, port=0) - issued
        self.model.drain_time[0] = SWEEP_DRAIN

        n0 = await self.start_run()
        counts = CountReads(self)
        self.phase_reads = []
        self.resyncs = []
        for trial in range(SWEEP_TRIALS):
            landing = n0 + SWEEP_FIRST + trial * (SWEEP_SPACING + 1)
            self.scoreboard.expect(self.cycle < landing - lag, f"trial {trial}: late for cycle {landing}")
            await bench.wait_cycle(landing - lag)
            bvalid = await regs.write("RESYNC", 1, port=0)
            self.model.schedule_resync(0, bvalid)
            self.resyncs.append(bvalid)
            for when in (None, bvalid + SWEEP_DRAIN // 2, bvalid + SWEEP_DRAIN + 12):
                if when is not None:
                    await bench.wait_cycle(when)
                await self.read_phase()
                await counts.read(0, 0)
                await counts.read(0, 3)
        await bench.wait_cycles(SWEEP_SPACING)
        await self.drain(stop_at=self.cycle + 20)

        self.replay()
        self.check_transmit()
        for text in self.first_differences():
            self.logger.info(text)
        counts.check()
        self.check_phases()
        self.check_reach()
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_credit_counts(exact=True)
        err = await regs.read("ERR")
        want = self.err_bit("CREDIT_OVERFLOW") if any(self.model.credit_overflow) else 0
        self.scoreboard.expect(err == want, f"ERR {err:#x}, model {want:#x}")

    async def read_phase(self):
        value, accepted = await self.regs.read_timed("RESYNC", port=0)
        self.phase_reads.append((accepted, value & 3))

    def phase_at(self, cycle):
        """The model's phase of port 0 in a cycle."""
        log = self.model.resync_log
        for bvalid in self.resyncs:
            drain = min((when for when, port, phase in log if port == 0 and phase == "drain" and when > bvalid),
                        default=None)
            load = min((when for when, port, phase in log if port == 0 and phase == "load" and when > bvalid),
                       default=None)
            if drain is None or load is None or not bvalid < cycle <= load:
                continue
            return "stop" if cycle < drain else "drain" if cycle < load else "load"
        return "idle"

    def check_phases(self):
        board = self.scoreboard
        log = [(when, phase) for when, port, phase in self.model.resync_log if port == 0]
        board.expect(len(log) == 2 * SWEEP_TRIALS, f"model phases {log}")
        for bvalid, drain, load in zip(self.resyncs, log[0::2], log[1::2]):
            board.expect(drain[1] == "drain" and load[1] == "load" and load[0] == drain[0] + SWEEP_DRAIN
                         and drain[0] > bvalid + 1, f"RESYNC in cycle {bvalid}: model {drain}, {load}")
        for accepted, value in self.phase_reads:
            # a read may show the state of the cycle after its acceptance
            want = {PHASES[self.phase_at(accepted)], PHASES[self.phase_at(accepted + 1)]}
            board.expect(value in want, f"RESYNC phase {value} read in cycle {accepted}, model {sorted(want)}")

    def check_reach(self):
        """The sweep met a choice, a sideband transfer and a return of port 0 in the BVALID cycle."""
        board = self.scoreboard
        choices = {choice.cycle for choice in self.model.choices if choice.port == 0}
        transfers = {cycle for cycle, port, _, count in self.bench.credit.transfers if port == 0 and count}
        applied = {cycle + 1 for cycle in transfers}
        others = {cycle for cycle, port, _, count in self.bench.credit.transfers if port != 0}
        log = [when for when, port, phase in self.model.resync_log if port == 0 and phase == "drain"]
        stops = [drain - bvalid - 1 for bvalid, drain in zip(self.resyncs, log)]
        met = {name: [bvalid for bvalid in self.resyncs if bvalid in events]
               for name, events in (("choice", choices), ("transfer", transfers), ("return", applied),
                                    ("other port's transfer", others))}
        offsets = [bvalid - self.resyncs[0] - trial * SWEEP_SPACING for trial, bvalid in enumerate(self.resyncs)]
        board.notes.append(f"RESYNC BVALID offsets {offsets}, STOP lengths {stops}, met {met}")
        for name in ("choice", "transfer", "return"):
            board.expect(bool(met[name]), f"no RESYNC landed in the cycle of a {name} of port 0: {met}")
        board.expect(offsets == list(range(SWEEP_TRIALS)), f"RESYNC BVALID offsets {offsets}")
        board.expect(max(stops, default=0) > 1, f"STOP lengths {stops}, none with a cell left to send")
