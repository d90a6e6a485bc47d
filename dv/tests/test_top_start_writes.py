import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import FlowConfig, NUM_CHANNELS, Profile, TABLE_WRITE_DELAY, cycles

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


class StartWriteTest(JtgTest):
    """Flow writes performed while the run start places flows, compared with the model.

    Each run gives write k a target flow on port k mod NUM_PORTS whose index is delta away from
    the flow placed in the cycle the write is performed (n + 2 + f), and a band of run cycles of
    its own, from 120 + BAND k on, where only that flow's cells fall due. A first cell enabled
    during the start is due at least 140 cycles into the run, with nothing else due near it on
    its port, so it is sent in its due cycle whatever its placement cycle.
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

    async def set_entries(self, wanted):
        """Disables every enabled flow of an earlier run outside wanted, then writes wanted in its order."""
        for flow, config in sorted(self.entries.items()):
            if flow not in wanted and config.enable:
                await self.timed_write(flow, FlowConfig(enable=False, tag=flow, channel=flow % 8))
        for flow, config in wanted.items():
            await self.timed_write(flow, config)

    async def start_at(self, fire):
        """Arms the start to fire in cycle fire; returns the cycle it fires in and the run's n0."""
        time = self.env.timebase.time(fire)
        await self.regs.write64("START_TIME_LO", time)
        bvalid = await self.regs.control("ARM_START")
        fired = self.env.timebase.fire_cycle(bvalid, time)
        self.scoreboard.expect(fired == fire, f"start fires in cycle {fired}, wanted in {fire}")
        self.model.schedule_start(fired)
        return fired, fired + self.env.flows_per_port + 16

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
        lead = self.command_lead()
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
        await self.set_entries({flow: self.before(kind, flow, band) for kind, _, flow, _, band in targets})

        fired, n0 = await self.start_at(fire)
        for kind, _, flow, issue, band in targets:
            write = await self.timed_write(flow, self.after(kind, flow, band), at=issue)
            write.update(kind=kind, fire=fired)
        await self.bench.wait_cycle(n0 + side + 200 + BAND * len(plan))
        stop = await self.stop_run(self.cycle + 20)
        await self.bench.wait_cycle(stop + 1)
        await self.regs.wait_status_clear("RUNNING", limit=side + 2000)

    async def scenario(self):
        await self.prepare()
        for plan in self.PLAN:
            await self.run_with_writes(plan)
        await self.finish([self.KIND])

    async def finish(self, kinds):
        await self.drain(quiet=100)
        self.replay()
        board = self.scoreboard
        side = self.env.flows_per_port
        met = {kind: set() for kind in kinds}
        for write in self.writes:
            performed = self.model.write_cycle(write["accepted"], write["flow"])
            write["performed"] = performed
            board.expect(performed is not None and performed <= write["idle"],
                         f"flow {write['flow']}: model performs the write accepted in {write['accepted']} in"
                         f" {performed}, TBL_CMD found idle in {write['idle']}")
            if "kind" in write and performed is not None:
                index = write["flow"] % side
                met.setdefault(write["kind"], set()).add(index - (performed - write["fire"] - 2))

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
    offset, so its emission shows the cycle w of the write.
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
        side = self.env.flows_per_port
        flow = side - 8
        await self.set_entries({flow: FlowConfig(enable=False, tag=flow, channel=flow % 8)})

        fire = self.cycle + START_AHEAD
        fired, n0 = await self.start_at(fire)
        entry = FlowConfig(enable=True, tag=flow, channel=flow % 8, start_offset=10, initial_seq=700)
        write = await self.timed_write(flow, entry, at=n0 - 15 - self.command_lead())
        write.update(kind="enable", fire=fired)
        await self.bench.wait_cycle(n0 + 200)
        stop = await self.stop_run(self.cycle + 20)
        await self.bench.wait_cycle(stop + 1)
        await self.regs.wait_status_clear("RUNNING", limit=side + 2000)
        await self.finish([])


@pyuvm.test()
class WritesWaitForPlacements(StartWriteTest):
    """Flow writes that fall in a placement of another flow of their port, or while an enable of
    the port is pending.

    The start places a block of enabled flows of port 0 in consecutive cycles. An enable of a flow
    that the start has passed is aimed into that block, and a second enable follows while the
    first is pending. During the run, enables of idle flows of port 1 are aimed at and next to
    the placement cycles of the successors of a flow with a gap of 50 cycles, and at the
    placements of replacements after two drops. A pending enable is formed before the next
    TBL_CMD write can be accepted during a run, so the run has no pending case.
    """

    BLOCK = range(8, 24)
    PASSED = (4, 5)
    STEADY = 1
    GAP = 50
    FIRST_PLACEMENT = 1100
    AIMS = (-1, 0, 1, 0, 2, 0)
    REPLACED = (2525, 2725)

    async def scenario(self):
        await self.prepare()
        await self.write_profile(2, Profile(length=64, a=cycles(self.GAP)))
        await self.apply_profiles()
        board = self.scoreboard
        side = self.env.flows_per_port
        block = [flow for flow in self.BLOCK] + [side - 1]
        for flow in block:
            await self.timed_write(flow, FlowConfig(enable=True, tag=flow, channel=flow % 8,
                                                    start_offset=300 + 4 * (flow - self.BLOCK.start)))
        steady = side + self.STEADY
        await self.timed_write(steady, FlowConfig(enable=True, tag=steady, channel=2, profile=2,
                                                  start_offset=self.FIRST_PLACEMENT - 2 * self.GAP))
        for number, due in enumerate(self.REPLACED):
            victim = side + 10 + number
            await self.timed_write(victim, FlowConfig(enable=True, tag=victim, channel=4, start_offset=due))

        fire = self.cycle + START_AHEAD
        fired, n0 = await self.start_at(fire)

        # the first enable falls among the block's placements, the second while the first is pending
        middle = fired + 4 + self.BLOCK.start + len(self.BLOCK) // 2
        enables = []
        for number, flow in enumerate(self.PASSED):
            entry = FlowConfig(enable=True, tag=flow, channel=flow % 8, start_offset=side + 180,
                               initial_seq=600 + flow)
            at = middle - self.command_lead() if number == 0 else None
            enables.append(await self.timed_write(flow, entry, at=at))

        # enables of idle flows at and next to the placements of the steady flow's successors
        run_writes = []
        for number, aim in enumerate(self.AIMS):
            flow = side + 2 + number
            placement = n0 + self.FIRST_PLACEMENT + 2 * self.GAP * number
            entry = FlowConfig(enable=True, tag=flow, channel=3, start_offset=120, initial_seq=800 + number)
            run_writes.append(await self.timed_write(flow, entry, at=placement + aim - self.command_lead()))

        # enables at the placements of replacements, each after a rewrite that makes a cell stale
        replaced_writes = []
        for number, due in enumerate(self.REPLACED):
            victim = side + 10 + number
            await self.timed_write(victim, FlowConfig(enable=True, tag=victim, channel=4, initial_seq=900 + number))
            flow = side + 8 + number
            entry = FlowConfig(enable=True, tag=flow, channel=3, start_offset=110, initial_seq=850 + number)
            replaced_writes.append(await self.timed_write(flow, entry, at=n0 + due - self.command_lead()))
        await self.bench.wait_cycle(n0 + max(self.REPLACED) + 300)
        stop = await self.stop_run(self.cycle + 20)
        await self.bench.wait_cycle(stop + 1)
        await self.regs.wait_status_clear("RUNNING", limit=side + 2000)
        await self.finish([])

        # the cases met, by the cycles of the TBL_CMD writes
        block_placements = {fired + 4 + flow for flow in self.BLOCK}
        first, second = enables
        found = [(write["accepted"] - fired, write["performed"] - fired) for write in enables]
        board.notes.append(f"start enables (accepted, performed) {found} cycles after the start fired")
        board.expect(first["accepted"] + TABLE_WRITE_DELAY in block_placements,
                     "the first enable does not fall among the start's placements")
        board.expect(first["performed"] is not None
                     and first["performed"] < second["accepted"] + TABLE_WRITE_DELAY <= fired + side + 2,
                     "the second enable does not fall while the first is pending")
        successors = {cell.chosen + 2 for cell in self.model.sent if cell.flow == steady}
        met = [write for write in run_writes if write["accepted"] + TABLE_WRITE_DELAY in successors]
        board.notes.append(f"run enables (accepted, performed) "
                           f"{[(write['accepted'], write['performed']) for write in run_writes]}, "
                           f"{len(met)} falling in a successor's placement")
        board.expect(len(met) >= 2, f"{len(met)} run enables fall in a successor's placement, 2 wanted")
        replacements = {cycle + 2 for cycle, cell in self.model.dropped}
        met = [write for write in replaced_writes if write["accepted"] + TABLE_WRITE_DELAY in replacements]
        board.notes.append(f"enables at replacements (accepted, performed) "
                           f"{[(write['accepted'], write['performed']) for write in replaced_writes]}, "
                           f"model drops in {sorted(cycle for cycle, _ in self.model.dropped)}")
        board.expect(met, "no run enable falls in a replacement's placement")



@pyuvm.test()
class EnablesTieWithStartPlacements(StartWriteTest):
    """Enables during the start whose first cells tie on due with first cells placed by the start.

    A swept write enables a disabled target flow of its port, aimed by delta as in the other cases.
    The port has a group of flows whose first cells all fall due in one run cycle: two below the
    target and one above it on the target's channel, the port's last flow on that channel, one
    below on the channel above and one above on the channel below. The target's start offset is
    taken from the cycle its write is aimed at, so that its first cell ties with the group whether
    the start reaches it enabled or passes it over. Reached enabled, it is placed by the start
    between its neighbours of the channel, and passed over, in run cycle -12 after the port's last
    flow, and it is sent in that order. A follower enables a flow of the same port while the
    swept enable is pending, and is performed in run cycle -11, after the placements of the last
    flow and of the pending cell, so its own cell is placed in -8 and is sent after that cell.
    """

    # writes of each run, by port and delta, a delta of None for a follower
    PLAN = [
        [(0, 0), (1, -1)],
        [(0, -1), (1, 0)],
        [(0, 1), (1, -2)],
        [(0, -3), (1, 2)],
        [(0, -2), (0, None)],
    ]
    CHANNELS = (1, 6, 3, 4, 2, 5, 4, 3, 5, 2)
    # group flows by index and channel offset from the target, besides the port's last flow
    COMPANIONS = ((-8, 1), (-6, 0), (-5, 0), (5, 0), (7, -1))
    FOLLOWER = 3
    ISSUE_AT = 12
    DUE = 150
    DUE_STEP = 60

    async def run_with_ties(self, number, plan):
        board = self.scoreboard
        side = self.env.flows_per_port
        lead = self.command_lead()
        writes_needed = len(self.entries) + (len(self.COMPANIONS) + 2) * len(plan) + 4
        fire = self.cycle + START_AHEAD + writes_needed * self.period

        targets = []
        group = {}
        for write_number, (port, delta) in enumerate(plan):
            issue = fire + self.ISSUE_AT + write_number * self.period
            if delta is None:
                leader = targets[-1]
                flow = leader["flow"] + self.FOLLOWER
                targets.append(dict(leader, flow=flow, delta=None, issue=issue, leader=leader["flow"]))
                group[flow] = FlowConfig(enable=False, tag=flow, channel=leader["channel"])
                continue
            index = issue + lead - fire - 2 + delta
            channel = self.CHANNELS[(number * len(plan) + write_number) % len(self.CHANNELS)]
            due = self.DUE + self.DUE_STEP * write_number
            members = {port * side + side - 1: channel}
            for shift, channel_shift in self.COMPANIONS:
                members[port * side + index + shift] = channel + channel_shift
            indices = sorted(flow % side for flow in members) + [index]
            board.expect(0 <= min(indices) and max(indices) < side and len(set(indices)) == len(indices),
                         f"run {number} write {write_number}: group indices {indices} do not fit {side} flows")
            for flow, member_channel in members.items():
                group[flow] = FlowConfig(enable=True, tag=flow, channel=member_channel, start_offset=due,
                                         initial_seq=400 + 10 * number + flow % side)
            flow = port * side + index
            group[flow] = FlowConfig(enable=False, tag=flow, channel=channel)
            targets.append(dict(flow=flow, port=port, delta=delta, issue=issue, channel=channel, due=due,
                                members=members))

        # the group as the start finds it, every other flow of an earlier run disabled
        await self.set_entries(dict(sorted(group.items())))

        fired, n0 = await self.start_at(fire)

        # a flow passed over disabled counts its start offset from the write's run cycle, and a
        # follower waits out the pending enable and the placements in -13 and -12
        for target in targets:
            performed = target["issue"] + lead - n0
            if target["delta"] is None:
                performed = max(performed, -11)
            offset = target["due"] if target["delta"] is not None and target["delta"] >= 0 \
                else target["due"] - performed - 2
            entry = FlowConfig(enable=True, tag=target["flow"], channel=target["channel"], start_offset=offset,
                               initial_seq=500 + 10 * number + target["flow"] % side)
            write = await self.timed_write(target["flow"], entry, at=target["issue"])
            write.update(kind="enable", fire=fired, n0=n0, target=target)
        await self.bench.wait_cycle(n0 + max(target["due"] for target in targets) + 100)
        stop = await self.stop_run(self.cycle + 20)
        await self.bench.wait_cycle(stop + 1)
        await self.regs.wait_status_clear("RUNNING", limit=side + 2000)

    async def scenario(self):
        await self.prepare()
        for number, plan in enumerate(self.PLAN):
            await self.run_with_ties(number, plan)
        await self.finish([])

        # the sides of the rule met and the order of every tie, by the model's cycles
        board = self.scoreboard
        side = self.env.flows_per_port
        deltas = set()
        orders = {"reached": 0, "passed": 0, "follower": 0}
        found = []
        for write in self.writes:
            target = write.get("target")
            if target is None or write["performed"] is None:
                continue
            tie = [cell for cell in self.model.sent
                   if cell.origin == write["n0"] and cell.port == target["port"] and cell.due == target["due"]]
            flows = [cell.flow for cell in tie]
            mine = [cell for cell in tie if cell.flow == target["flow"]]
            board.expect(mine and set(target["members"]) <= set(flows),
                         f"flow {target['flow']}: first cell does not tie with its group, due cycles sent "
                         f"{sorted(cell.due for cell in self.model.sent if cell.flow == target['flow'])}")
            if not mine:
                continue
            members = target["members"]
            same = [flow for flow in flows if members.get(flow) == target["channel"]]
            position = flows.index(target["flow"])
            before = [flow for flow in same if flows.index(flow) < position]
            found.append((target["flow"], write["performed"] - write["n0"], mine[0].placed, flows))
            if target["delta"] is None:
                waited = write["performed"] > write["accepted"] + TABLE_WRITE_DELAY
                if waited and before == same and flows.index(target["leader"]) < position:
                    orders["follower"] += 1
                continue
            met = target["flow"] % side - (write["performed"] - write["fire"] - 2)
            deltas.add(met)
            if met >= 0 and before == [flow for flow in same if flow < target["flow"]]:
                orders["reached"] += 1
            elif met < 0 and before == same:
                orders["passed"] += 1
            else:
                board.error(f"flow {target['flow']}: delta {met}, sent after {before} of {same}")
        board.notes.append(f"enables (flow, run cycle performed, run cycle placed, tie order) {found}")
        board.expect({-1, 0} <= deltas, f"enables met deltas {sorted(deltas)}, -1 and 0 wanted")
        board.expect(all(orders.values()), f"ties sent inside the start's placements, after them and after a"
                                           f" pending enable {orders}, each wanted")
