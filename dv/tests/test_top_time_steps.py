import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model import fabric as fab
from dv.model.emission import FlowConfig, Profile, cycles
from dv.model.timebase import RESET_INC

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 900

STEPS = [1 << 22, -(1 << 21) + 3, 12_345, -(1 << 26), (1 << 31) + 7, -99]
STEP_SPACING = 40
# cells of the port 0 flow held in the fabric, (sequence, later cells of the flow before release),
# so that three, four and more steps land while they are held
HELD = [(9, 10), (10, 13), (11, 16), (12, 19), (13, 22), (14, 25), (15, 28)]

# steps before the run take the epoch to 252, and the run's steps take it on through 255 to 4
EARLY_STEPS = 252
EARLY_STEP = 1 << 16
WRAP_STEPS = [3_000_000, -1_234_567, 65_537, -(1 << 24) + 5, 999_999, -77, 4_321, 1 << 20]
WRAP_FIRST = 200
WRAP_SPACING = 64
# cells of the port 0 flow held across the wrap, (sequence, later cells of the flow before release)
WRAP_HELD = [(14, 12), (15, 15), (18, 8), (19, 11), (21, 18), (22, 4), (23, 7), (26, 8)]


@pyuvm.test()
class StepsWhileFirstBeatsWait(JtgTest):
    """Steps landing while a first beat waits on tready, and cells held across three and four steps.

    Before each step port 1 holds tready low from 24 cycles before the step command until eight
    cycles after its BVALID, so a first beat waits across the cycle the step is applied. Cells of the port 0 flow are held by the fabric
    for a growing number of later cells, so some arrive three epochs late (corrected) and some
    four or more (stale).
    """

    CYCLE_LIMIT = 15_000
    SEED = 11

    async def scenario(self):
        await self.wait_init()
        await self.set_rx_corr(0, 321)
        await self.set_tx_corr(1, -4444)
        await self.set_histogram(0, 0, 18)
        await self.set_histogram(1, 0, 18)
        await self.write_profile(0, Profile(length=64, a=cycles(16)))
        await self.write_profile(1, Profile(length=128, a=cycles(20.5)))
        await self.apply_profiles()
        side = self.env.flows_per_port
        flows = {
            0: FlowConfig(enable=True, tag=0, channel=0, profile=0, start_offset=4),
            side: FlowConfig(enable=True, tag=side + 4, channel=3, profile=1, start_offset=9),
        }
        await self.setup_flows(flows, credit=32)
        for seq, depth in HELD:
            self.env.fabric.plan(0, seq, fab.HOLD, depth=depth)
        self.stalled = False
        self.bench.tready_pattern[1] = lambda cycle: not self.stalled

        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + 200)
        for value in STEPS:
            # longer than the port 1 gap, so a first beat is waiting before the write starts
            self.stalled = True
            await self.bench.wait_cycles(24)
            bvalid = await self.step_time(value)
            await self.bench.wait_cycle(bvalid + 8)
            self.stalled = False
            await self.bench.wait_cycles(STEP_SPACING)
        await self.bench.wait_cycles(600)
        await self.drain(stop_at=self.cycle + 20)

        self.replay()
        self.check_transmit()
        board = self.scoreboard
        applied = [cycle for cycle, _ in self.env.timebase.steps]
        waiting = [cycle for cycle in applied
                   if any(cell.first_present <= cycle < cell.first_accept for cell in self.model.sent if cell.port == 1)]
        board.notes.append(f"steps applied in {applied}, with a first beat waiting across {waiting}")
        board.expect(waiting == applied, f"steps applied in {applied}, a first beat waited across {waiting} only")
        distances = sorted(verdict.epoch_distance for verdict in self.env.analyzer.verdicts
                           if verdict.kind == "classified" and verdict.flow == 0 and verdict.epoch_distance)
        board.notes.append(f"epoch distances of late port 0 cells {distances}")
        board.expect(3 in distances and 4 in distances, f"epoch distances {distances} miss 3 or 4")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_histograms()
        await self.check_credit_counts(exact=True)


@pyuvm.test()
class EpochWrap(JtgTest):
    """The epoch counted through 255 to 0, in EPOCH, in the cells' epoch byte and in the latency correction.

    After 252 steps before the run, eight more steps land during it. Cells of the port 0 flow
    stamped in epochs 253 to 255 are held by the fabric until one to four steps later, so they
    arrive after the wrap, where their distance is taken modulo 256.
    """

    CYCLE_LIMIT = 15_000
    SEED = 17

    async def read_time(self, reads):
        """TIME_LO with the TIME_HI and EPOCH it latched, against the model."""
        low, accepted = await self.regs.read_timed("TIME_LO")
        high = await self.regs.read("TIME_HI")
        epoch = await self.regs.read("EPOCH")
        timebase = self.env.timebase
        time = timebase.time(accepted)
        reads.append((accepted, epoch))
        self.scoreboard.expect((low, high, epoch) == (time & 0xFFFF_FFFF, time >> 32, timebase.epoch(accepted)),
                               f"TIME_LO, TIME_HI, EPOCH read in cycle {accepted}: {low:#x} {high:#x} {epoch},"
                               f" model {time & 0xFFFF_FFFF:#x} {time >> 32:#x} {timebase.epoch(accepted)}")

    async def scenario(self):
        await self.wait_init()
        await self.set_rx_corr(0, 555)
        await self.set_tx_corr(0, -2222)
        await self.set_histogram(0, 0, 18)
        await self.write_profile(0, Profile(length=64, a=cycles(16)))
        await self.write_profile(1, Profile(length=96, a=cycles(19.5)))
        await self.apply_profiles()
        side = self.env.flows_per_port
        flows = {
            0: FlowConfig(enable=True, tag=0, channel=0, profile=0, start_offset=4),
            side: FlowConfig(enable=True, tag=side + 4, channel=3, profile=1, start_offset=9),
        }
        await self.setup_flows(flows, credit=32)
        for seq, depth in WRAP_HELD:
            self.env.fabric.plan(0, seq, fab.HOLD, depth=depth)
        reads = []

        # early steps, one STEP value for all
        await self.regs.write64("STEP_LO", EARLY_STEP)
        for _ in range(EARLY_STEPS):
            bvalid = await self.regs.control("APPLY_STEP")
            self.env.timebase.write_step(bvalid, EARLY_STEP)
        await self.bench.wait_cycle(bvalid + 5)
        await self.read_time(reads)

        # steps across the wrap
        n0 = await self.start_run()
        for number, value in enumerate(WRAP_STEPS):
            aim = n0 + WRAP_FIRST + WRAP_SPACING * number - 12
            self.scoreboard.expect(self.cycle < aim, f"step {number} wanted in cycle {aim}, ready in {self.cycle}")
            await self.bench.wait_cycle(aim)
            bvalid = await self.step_time(value)
            await self.bench.wait_cycle(bvalid + 5)
            await self.read_time(reads)
        await self.bench.wait_cycles(400)
        await self.drain(stop_at=self.cycle + 20)

        self.replay()
        self.check_transmit()
        board = self.scoreboard
        board.notes.append(f"EPOCH reads (cycle, value) {reads}")
        board.expect([epoch for _, epoch in reads] == [252, 253, 254, 255, 0, 1, 2, 3, 4],
                     f"EPOCH reads {[epoch for _, epoch in reads]}")
        timebase = self.env.timebase
        crossed = sorted(verdict.epoch_distance for verdict in self.env.analyzer.verdicts
                         if verdict.kind == "classified" and verdict.flow == 0
                         and timebase.epoch(verdict.cycle) < verdict.epoch_distance)
        board.notes.append(f"epoch distances of port 0 cells across the wrap {crossed}")
        board.expect({1, 2, 3, 4} <= set(crossed), f"epoch distances across the wrap {crossed} miss one of 1 to 4")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_histograms(ports=[0])
        await self.check_credit_counts(exact=True)


@pyuvm.test()
class StartAndStopWithSteering(JtgTest):
    """Programmed start and stop whose firing cycles move with increment writes.

    The increment is written after each event is armed and before it fires, and once more in the
    middle of the run, so the firing cycles follow the steered time.
    """

    CYCLE_LIMIT = 15_000
    SEED = 13
    RUNS = 1

    async def arm(self, field: str, lead: int, inc: int):
        """Arms an event lead cycles ahead at the current increment, then steers; returns its firing cycle."""
        timebase = self.env.timebase
        when = timebase.time(self.cycle + lead)
        await self.regs.write64(f"{field}_TIME_LO", when)
        bvalid = await self.regs.control(f"ARM_{field}")
        committed = await self.set_inc(inc)
        fire = timebase.fire_cycle(bvalid, when)
        self.scoreboard.expect(fire > committed + 4, f"{field} fired in {fire}, before the increment of {committed}")
        return fire

    async def run_cycle_check(self, n0: int):
        low, accepted = await self.regs.read_timed("RUN_CYCLE_LO")
        self.scoreboard.expect(low == accepted - n0, f"RUN_CYCLE_LO {low} read in cycle {accepted}, run cycle"
                                                     f" {accepted - n0}")

    async def scenario(self):
        await self.wait_init()
        await self.write_profile(0, Profile(length=64, a=cycles(7.3)))
        await self.write_profile(1, Profile(length=96, a=cycles(11.1)))
        await self.apply_profiles()
        side = self.env.flows_per_port
        flows = {
            2: FlowConfig(enable=True, tag=2, channel=1, profile=0, start_offset=3),
            side + 1: FlowConfig(enable=True, tag=side + 1, channel=6, profile=1, start_offset=11),
        }
        await self.setup_flows(flows, credit=16)
        slow = RESET_INC * 4 // 5
        fast = RESET_INC * 5 // 4 + 12_345

        starts = []
        for run in range(self.RUNS):
            fire = await self.arm("START", 500, slow if run == 0 else RESET_INC)
            self.model.schedule_start(fire)
            n0 = fire + self.env.flows_per_port + 16
            starts.append(n0)
            await self.bench.wait_cycle(n0 + 300)
            await self.run_cycle_check(n0)
            await self.set_inc(fast if run == 0 else slow)
            await self.bench.wait_cycle(n0 + 600)
            stop = await self.arm("STOP", 300, RESET_INC + 999 if run == 0 else fast)
            self.model.schedule_stop(stop)
            await self.bench.wait_cycle(stop + 1)
            await self.regs.wait_status_clear("RUNNING", limit=self.env.flows_per_port + 4000)
        await self.drain()

        self.replay()
        self.scoreboard.notes.append(f"runs from cycles {starts}")
        self.check_transmit()
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_credit_counts(exact=True)


@pyuvm.test()
class SecondRunAfterStop(StartAndStopWithSteering):
    """The same steered run twice: the second run's cells carry on each flow's sequence without a gap."""

    RUNS = 2
