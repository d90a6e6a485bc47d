import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import FlowConfig, NUM_CHANNELS, Profile, cycles

PARAMETER_SETS = [
    dict(NUM_PORTS=2, FLOWS_PER_PORT=64, WINDOW=32),
    dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64),
]
LONG_SETS = [1]
TIMEOUT_S = 900

ONCE = cycles(60000)
START_AHEAD = 100
FIRST_ISSUE = 2
BAND = 200
PROBE_OFFSET = 40


class StartWriteTest(JtgTest):
    """Flow writes performed while the run start places flows, compared with the model.

    Each run gives write k a target flow on port k mod NUM_PORTS whose index is delta away from
    the flow placed in the cycle the write is performed (n + 2 + f), and a band of run cycles of
    its own, from 120 + BAND k on, where only that flow's cells fall due. A first cell enabled
    during the start is due at least 140 cycles into the run, with nothing else due near it on
    its port, so it is sent in its due cycle whatever its placement cycle.

    The specification gives no delay from the TBL_CMD write to the cycle a flow write is
    performed. A first run measures it with an enable of an idle flow, and every later write is
    taken to be performed that many cycles after its TBL_CMD handshake.
    """

    CYCLE_LIMIT = 60_000
    PLAN = []
    KIND = ""

    async def prepare(self):
        await self.wait_init()
        await self.write_profile(0, Profile(length=64, a=ONCE))
        await self.write_profile(1, Profile(length=128, a=ONCE))
        await self.apply_profiles()
        for port in range(self.env.num_ports):
            for channel in range(NUM_CHANNELS):
                await self.set_credit(port, channel, 64)
        self.data_words = [None] * 4
        self.entries = {}
        self.writes = []
        self.delay = None
        self.lead = None

        # how long a write of four data words, an index and a command takes
        began = self.cycle
        await self.timed_write(0, FlowConfig(tag=0, initial_seq=1, start_offset=2, seed=3))
        self.period = self.cycle - began + 4
        self.scoreboard.notes.append(f"a flow write of four words takes {self.period - 4} cycles")

    async def timed_write(self, flow, config, at=None):
        """A flow entry write, TBL_CMD issued in cycle at, kept in self.writes; returns its record."""
        issued, accepted, idle = await self.timed_flow_write(flow, config, at, written=self.data_words)
        self.writes.append(dict(flow=flow, entry=config, issued=issued, accepted=accepted, idle=idle))
        self.entries[flow] = config
        return self.writes[-1]

    # entries of a write's target before and after it
    def before(self, kind, flow, band):
        if kind == "enable":
            return FlowConfig(enable=False, tag=flow, channel=flow % 8)
        return FlowConfig(enable=True, tag=flow, channel=flow % 8, start_offset=band + 30, initial_seq=100 + flow)

    def after(self, kind, flow, band):
        if kind == "enable":
            offset = band + self.env.flows_per_port + 40
            return FlowConfig(enable=True, tag=flow, channel=flow % 8, start_offset=offset, initial_seq=200 + flow)
        if kind == "disable":
            return FlowConfig(enable=False, tag=flow, channel=flow % 8)
        return FlowConfig(enable=True, tag=flow, channel=(flow + 3) % 8, profile=1, start_offset=band + 150,
                          initial_seq=300 + flow)

    async def run_with_writes(self, plan):
        """One run whose start meets the writes of plan, a list of (kind, delta)."""
        side = self.env.flows_per_port
        lead = self.lead if self.lead is not None else 8
        writes_needed = len(self.entries) + len(plan) + 4
        fire = self.cycle + START_AHEAD + writes_needed * self.period
        targets = []
        for number, (kind, delta) in enumerate(plan):
            issue = fire + FIRST_ISSUE + number * self.period
            index = issue + lead - fire - 2 + delta
            self.scoreboard.expect(0 <= index < side, f"{kind} write {number}: flow index {index} out of range")
            flow = (number % self.env.num_ports) * side + index
            targets.append((kind, delta, flow, issue, 120 + BAND * number))

        # the targets as each write expects them, every other flow of an earlier run disabled
        wanted = {flow: self.before(kind, flow, band) for kind, _, flow, _, band in targets}
        for flow, config in sorted(self.entries.items()):
            if flow not in wanted and config.enable:
                await self.timed_write(flow, FlowConfig(enable=False, tag=flow, channel=flow % 8))
        for flow, config in wanted.items():
            await self.timed_write(flow, config)

        time = self.env.timebase.time(fire)
        await self.regs.write64("START_TIME_LO", time)
        bvalid = await self.regs.control("ARM_START")
        fired = self.env.timebase.fire_cycle(bvalid, time)
        self.scoreboard.expect(fired == fire, f"start fires in cycle {fired}, wanted in {fire}")
        self.model.schedule_start(fired)
        n0 = fired + side + 16
        for kind, _, flow, issue, band in targets:
            write = await self.timed_write(flow, self.after(kind, flow, band), at=issue)
            write.update(kind=kind, fire=fired)
        await self.bench.wait_cycle(n0 + side + 200 + BAND * len(plan))
        stop = await self.stop_run(self.cycle + 20)
        await self.bench.wait_cycle(stop + 1)
        await self.regs.wait_status_clear("RUNNING", limit=side + 2000)

    def fitted(self, write):
        """The cycle an enable of a placed flow was performed, from its first cell, or None."""
        port = write["flow"] // self.env.flows_per_port
        seq = write["entry"].initial_seq
        for record in self.bench.tx.cells[port]:
            data = record["data"]
            if int.from_bytes(data[0:2], "little") == write["flow"] and int.from_bytes(data[4:8], "little") == seq \
                    and record["first"] > write["fire"]:
                return record["first"] - 2 - write["entry"].start_offset
        return None

    async def calibrate(self):
        """A run with an enable of an idle flow, whose first cell gives the cycle the write was performed."""
        probe = self.env.flows_per_port - 1
        n0 = await self.start_run()
        entry = FlowConfig(enable=True, tag=probe, channel=1, start_offset=PROBE_OFFSET, initial_seq=900)
        await self.bench.wait_cycle(n0 + 10)
        write = await self.timed_write(probe, entry, at=n0 + 60)
        await self.bench.wait_cycle(n0 + 60 + PROBE_OFFSET + 40)
        stop = await self.stop_run(self.cycle + 20)
        await self.bench.wait_cycle(stop + 1)
        await self.regs.wait_status_clear("RUNNING", limit=self.env.flows_per_port + 2000)
        found = None
        for record in self.bench.tx.cells[0]:
            data = record["data"]
            if int.from_bytes(data[0:2], "little") == probe and int.from_bytes(data[4:8], "little") == 900:
                found = record["first"] - 2 - PROBE_OFFSET
        self.scoreboard.expect(found is not None, "calibration enable: no first cell")
        write["performed"] = found if found is not None else write["accepted"] + 4
        self.delay = write["performed"] - write["accepted"]
        self.lead = write["performed"] - write["issued"]
        self.scoreboard.notes.append(f"calibration: performed {self.delay} cycles after the TBL_CMD handshake,"
                                     f" {self.lead} after its issue")

    async def scenario(self):
        await self.prepare()
        await self.calibrate()
        for plan in self.PLAN:
            await self.run_with_writes(plan)
        await self.finish([self.KIND])

    async def finish(self, kinds):
        await self.drain(quiet=100)
        board = self.scoreboard
        side = self.env.flows_per_port
        met = {kind: set() for kind in kinds}
        for write in self.writes:
            performed = write.get("performed", write["accepted"] + self.delay)
            if "kind" in write:
                index = write["flow"] % side
                placed = write["fire"] + 2 + index
                if write["kind"] == "enable" and performed > placed:
                    found = self.fitted(write)
                    board.expect(found == performed, f"enable of flow {write['flow']}: performed in {found}, "
                                                     f"{performed} from the calibration")
                board.expect(write["accepted"] <= performed <= write["idle"],
                             f"flow {write['flow']}: performed in {performed}, outside the TBL_CMD handshake in"
                             f" {write['accepted']} and the idle read in {write['idle']}")
                met.setdefault(write["kind"], set()).add(index - (performed - write["fire"] - 2))
            elif "performed" not in write:
                performed = write["idle"]
            self.model.schedule_flow_write(performed, write["flow"], write["entry"])
        self.replay()

        board.notes.append(f"flow index minus the index placed in the write's cycle, met per kind {met}")
        for kind in kinds:
            board.expect({-1, 0, 1} <= met[kind], f"{kind} writes met {sorted(met[kind])}, -1, 0 and 1 wanted")
        board.notes.append(f"model drops (cycle, flow) {[(cycle, cell.flow) for cycle, cell in self.model.dropped]}")
        self.check_transmit()
        for text in self.first_differences():
            board.notes.append(f"first difference: {text}")
        for flow in sorted(self.entries):
            words = await self.regs.table_read("SLIP", flow, 4)
            board.check_slips(flow, words, self.model)
        await self.check_ports()
        await self.check_credit_counts(exact=True)


@pyuvm.test()
class DisablesDuringStart(StartWriteTest):
    """Disables of enabled flows whose placement falls before, in and after the write's cycle."""

    PLAN = [
        [("disable", -1), ("disable", 0)],
        [("disable", 1), ("disable", -2)],
        [("disable", 2), ("disable", 0)],
    ]
    KIND = "disable"


@pyuvm.test()
class EnablesDuringStart(StartWriteTest):
    """Enables of disabled flows whose placement falls before, in and after the write's cycle.

    A flow that the start has passed over as disabled gets a first cell due w + 2 + start
    offset, which gives the cycle w of the write, and w must agree with the calibration.
    """

    PLAN = [
        [("enable", -1), ("enable", -2)],
        [("enable", 0), ("enable", 1)],
        [("enable", 2), ("enable", 0)],
    ]
    KIND = "enable"


@pyuvm.test()
class RewritesDuringStart(StartWriteTest):
    """Rewrites of enabled flows, with a new start offset, channel, length and sequence, whose
    placement falls before, in and after the write's cycle."""

    PLAN = [
        [("rewrite", -1), ("rewrite", -2)],
        [("rewrite", 0), ("rewrite", 1)],
        [("rewrite", 2), ("rewrite", 0)],
    ]
    KIND = "rewrite"


@pyuvm.test()
class EnableDueBeforeZero(StartWriteTest):
    """An enable performed in run cycle -15, after the start has passed its flow, with start offset 10.

    The first cell is due in run cycle -3 and placed in -12, eight cycles ahead of its due, so it
    takes a fine slot of a cycle before 0 and must leave in its due cycle, as in the model.
    """

    async def scenario(self):
        await self.prepare()
        await self.calibrate()
        side = self.env.flows_per_port
        flow = side - 8
        for other, config in sorted(self.entries.items()):
            if other != flow and config.enable:
                await self.timed_write(other, FlowConfig(enable=False, tag=other, channel=other % 8))
        await self.timed_write(flow, FlowConfig(enable=False, tag=flow, channel=flow % 8))

        fire = self.cycle + START_AHEAD
        time = self.env.timebase.time(fire)
        await self.regs.write64("START_TIME_LO", time)
        bvalid = await self.regs.control("ARM_START")
        fired = self.env.timebase.fire_cycle(bvalid, time)
        self.scoreboard.expect(fired == fire, f"start fires in cycle {fired}, wanted in {fire}")
        self.model.schedule_start(fired)
        n0 = fired + side + 16
        entry = FlowConfig(enable=True, tag=flow, channel=flow % 8, start_offset=10, initial_seq=700)
        write = await self.timed_write(flow, entry, at=n0 - 15 - self.lead)
        write.update(kind="enable", fire=fired)
        await self.bench.wait_cycle(n0 + 200)
        stop = await self.stop_run(self.cycle + 20)
        await self.bench.wait_cycle(stop + 1)
        await self.regs.wait_status_clear("RUNNING", limit=side + 2000)
        await self.finish([])
