import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.cell import decode_header
from dv.model.emission import (
    CHOICE_LEAD, CREDIT_RETURN_DELAY, STALE_CANDIDATE_DELAY, FlowConfig, KIND_ON_OFF, KIND_RANDOM, Profile, cycles,
)
from dv.model.fabric import FabricSettings

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=64, WINDOW=32)]
TIMEOUT_S = 2400

ONCE = cycles(60000)
PAIR_GAP = 40


def situations(model):
    """Counts of the model's choices that meet each pipeline hazard of the scheduler."""
    found = dict(P9=0, P10=0, P11=0)
    choices = model.choices
    following = [None] * len(choices)
    latest = {}
    for index in reversed(range(len(choices))):
        following[index] = latest.get(choices[index].port)
        latest[choices[index].port] = choices[index]
    for record, after in zip(choices, following):
        now = record.cycle - record.cell.origin
        offered = [due for due in record.wheel if due <= now + CHOICE_LEAD]
        rest = list(record.wheel)
        if record.source == "wheel":
            rest.remove(record.cell.due)
            again = after is not None and after.channel == record.channel and after.source == "wheel"
            joining = any(now + CHOICE_LEAD < due <= now + CHOICE_LEAD + 2 for due in rest)
            if len(offered) >= 3 and again and joining:
                found["P9"] += 1
            if len(offered) == 1 and rest and min(rest) == record.cell.due + 2:
                found["P11"] += 1
        elif record.late_before == 1 and record.moved:
            found["P10"] += 1
    return found


class HazardTest(JtgTest):
    CYCLE_LIMIT = 40_000

    async def program(self, profiles, flows, credit=64, channels=range(8)):
        await self.wait_init()
        for index, profile in enumerate(profiles):
            await self.write_profile(index, profile)
        await self.apply_profiles()
        await self.setup_flows(flows, credit=credit, channels=channels)

    async def check_slips(self, flows):
        for flow in flows:
            words = await self.regs.table_read("SLIP", flow, 4)
            self.scoreboard.check_slips(flow, words, self.model)

    async def check_run(self, flows, full, rewritten=()):
        """The model's cells, slip tables of the flows given, statistics of a few, port and credit counters."""
        self.check_transmit()
        await self.check_slips([flow for flow in flows if flow not in full])
        await self.check_flows([flow for flow in full if flow not in rewritten])
        await self.check_flows([flow for flow in full if flow in rewritten], conservation=False)
        await self.check_ports()
        await self.check_credit_counts(exact=True)
        for cycle, cell in self.model.dropped:
            self.scoreboard.notes.append(f"model drop of flow {cell.flow} seq {cell.seq} in run cycle"
                                         f" {cycle - cell.origin}")

    def expect_situations(self, least):
        found = situations(self.model)
        self.scoreboard.notes.append(f"hazard situations met {found}")
        for name, count in least.items():
            self.scoreboard.expect(found[name] >= count, f"{name} met {found[name]} times, at least {count} wanted")


@pyuvm.test()
class StaleCellsAndEnables(HazardTest):
    """Entry writes that meet a queued cell in the wheel or late queue, and enables right after the drop.

    Port 0 flows with one cell each are rewritten, kept enabled or disabled, well before their
    cells reach the choice. Each drop has neighbours due within a few cycles. Channel 6 has one
    credit and no returns, so a cell formed inside the placement threshold waits in the late
    queue and is rewritten there, and the stale cell leaves without a credit three cycles after
    the write. Five disabled flows are enabled again by a write performed one to three cycles
    after their drop.
    """

    FABRIC = FabricSettings(withhold=1.0)
    SEED = 3

    # due run cycle, victim, channel, rewrite, neighbours (flow, channel, due offset)
    QUEUED = [
        (600, 10, 0, "keep", [(11, 0, 0), (12, 1, 1), (13, 2, 3)]),
        (850, 14, 1, "disable", [(15, 0, 1), (16, 1, 2), (17, 3, 0)]),
    ]
    LATE = [
        (1100, 18, "keep", 19),
        (1350, 20, "disable", 21),
    ]
    # due cycle, victim, wanted distance of the enable from the drop, neighbours
    ENABLES = [
        (1600, 22, 1, [(23, 1, 1), (24, 2, 4)]),
        (1850, 25, 2, [(26, 1, 1), (27, 2, 4)]),
        (2100, 28, 3, [(29, 1, 1), (30, 2, 4)]),
        (2350, 31, 1, []),
        (2600, 32, 2, []),
    ]
    PROBE = (300, 1)
    LATE_CHANNEL = 6
    RETURN_AFTER = 100
    END = 2900

    def flows(self):
        flows = {}
        for due, victim, channel, _, neighbours in self.QUEUED:
            flows[victim] = FlowConfig(enable=True, tag=victim, channel=channel, start_offset=due)
            for flow, where, offset in neighbours:
                flows[flow] = FlowConfig(enable=True, tag=flow, channel=where, start_offset=due + offset)
        for due, victim, _, neighbour in self.LATE:
            # a pair 6 cycles apart, the second formed inside the placement threshold
            flows[victim] = FlowConfig(enable=True, tag=victim, channel=self.LATE_CHANNEL, profile=3,
                                       start_offset=due - 30)
            flows[neighbour] = FlowConfig(enable=True, tag=neighbour, channel=5,
                                          start_offset=due + self.RETURN_AFTER + 4)
        for due, victim, _, neighbours in self.ENABLES:
            flows[victim] = FlowConfig(enable=True, tag=victim, channel=0, start_offset=due)
            for flow, where, offset in neighbours:
                flows[flow] = FlowConfig(enable=True, tag=flow, channel=where, start_offset=due + offset)
        return flows

    def enabled_entry(self, flow, seq):
        return FlowConfig(enable=True, tag=flow, channel=0, profile=2, initial_seq=seq)

    async def scenario(self):
        profiles = [
            Profile(length=64, a=ONCE),
            Profile(length=128, a=ONCE),
            Profile(kind=KIND_ON_OFF, length=64, a=cycles(PAIR_GAP), b=ONCE, burst=2),
            Profile(kind=KIND_ON_OFF, length=64, a=cycles(6), b=ONCE, burst=2),
        ]
        flows = self.flows()
        await self.program(profiles, flows, credit=200, channels=[0, 1, 2, 3, 4, 5, 7])
        await self.set_credit(0, self.LATE_CHANNEL, 1)
        board = self.scoreboard
        n0 = await self.start_run()
        writes = []

        due, probe = self.PROBE
        probe_entry = self.enabled_entry(probe, 3000)
        times = await self.timed_flow_write(probe, probe_entry, at=n0 + due - 60)
        writes.append((probe, *times))
        flows[probe] = probe_entry

        for due, victim, channel, mode, _ in self.QUEUED:
            entry = FlowConfig(enable=mode == "keep", tag=victim, channel=channel, profile=1, initial_seq=1000 + victim)
            times = await self.timed_flow_write(victim, entry, at=n0 + due - 150)
            writes.append((victim, *times))
            flows[victim] = entry
        for number, (due, victim, mode, _) in enumerate(self.LATE):
            if number:
                self.bench.credit.add(n0 + due - 60, 0, self.LATE_CHANNEL, 1)
            await self.bench.wait_cycle(n0 + due - 60)
            entry = FlowConfig(enable=mode == "keep", tag=victim, channel=self.LATE_CHANNEL, initial_seq=1000 + victim)
            times = await self.timed_flow_write(victim, entry, at=n0 + due)
            writes.append((victim, *times))
            flows[victim] = entry
            self.bench.credit.add(n0 + due + self.RETURN_AFTER, 0, self.LATE_CHANNEL, 1)
        enables = {}
        for due, victim, distance, _ in self.ENABLES:
            disabled = FlowConfig(enable=False, tag=victim, channel=0)
            times = await self.timed_flow_write(victim, disabled, at=n0 + due - 150)
            writes.append((victim, *times))
            entry = self.enabled_entry(victim, 2000 + victim)
            at = n0 + due - CHOICE_LEAD + distance - self.command_lead()
            enables[victim] = await self.timed_flow_write(victim, entry, at=at)
            flows[victim] = entry
        await self.bench.wait_cycle(n0 + self.END)
        await self.drain(stop_at=self.cycle + 20)
        self.replay()

        for flow, issued, accepted, idle in writes + [(flow, *times) for flow, times in enables.items()]:
            performed = self.model.write_cycle(accepted, flow)
            board.expect(performed is not None and performed <= idle,
                         f"flow {flow}: model performs the write accepted in {accepted} in {performed},"
                         f" TBL_CMD found idle in {idle}")
        drops = {cell.flow: cycle for cycle, cell in self.model.dropped}
        distances = []
        for due, victim, wanted, _ in self.ENABLES:
            drop = drops.get(victim)
            board.expect(drop is not None, f"flow {victim}: the model dropped no cell")
            performed = self.model.write_cycle(enables[victim][1], victim)
            if drop is not None and performed is not None:
                distances.append(performed - drop)
        board.notes.append(f"enables performed {distances} cycles after their drops")
        board.expect({1, 2} <= set(distances),
                     f"enables performed {distances} cycles after their drops, 1 and 2 wanted")
        # a stale cell in the late queue of the channel without credit leaves by the third cycle after its
        # write, earlier when the sweep of stale cells reaches its flow first
        late = {victim for _, victim, _, _ in self.LATE}
        for flow, issued, accepted, idle in writes:
            if flow in late:
                performed = self.model.write_cycle(accepted, flow)
                board.expect(performed is not None and drops.get(flow) is not None
                             and performed < drops[flow] <= performed + STALE_CANDIDATE_DELAY,
                             f"flow {flow}: rewrite performed in {performed}, model drop in {drops.get(flow)}")
            elif flow in drops:
                board.expect(idle + 1 < drops[flow], f"flow {flow}: rewrite not done before the drop in {drops[flow]}")
        rewritten = [victim for _, victim, _, _, _ in self.QUEUED] + [victim for _, victim, _, _ in self.LATE]
        rewritten += [victim for _, victim, _, _ in self.ENABLES] + [probe]
        await self.check_run(flows, full=rewritten[:3] + [11, 12, 19, 23], rewritten=rewritten)


@pyuvm.test()
class WheelQueueMerges(HazardTest):
    """Crowds of equal dues on one channel with later slots joining, and chains of dues two cycles apart.

    Most flows repeat every 400 cycles. A second crowd and a few others repeat every 397 and so
    drift through them.
    """

    ROUNDS = 6
    SEED = 5

    def flows(self):
        side = self.env.flows_per_port
        flows = {}

        def add(flow, channel, offset, profile=0):
            flows[flow] = FlowConfig(enable=True, tag=flow, channel=channel, profile=profile, start_offset=offset)

        for flow in range(8):
            add(flow, 0, 100)
        for flow, offset in zip(range(8, 14), (101, 102, 103, 105, 108, 112)):
            add(flow, 0, offset)
        for flow, offset in zip(range(14, 17), (100, 104, 109)):
            add(flow, 1, offset)
        for flow in range(17, 22):
            add(flow, 0, 160, profile=1)
        for flow, offset in zip(range(22, 28), range(200, 212, 2)):
            add(flow, 2, offset)
        for flow, offset in zip(range(28, 32), (260, 262, 265, 267)):
            add(flow, 3, offset, profile=1)
        for flow, (channel, offset) in zip(range(32, 36), ((5, 300), (5, 302), (4, 302), (2, 304))):
            add(flow, channel, offset)

        for number in range(10):
            add(side + number, 0, 50, profile=2 if number % 3 == 0 else 0)
        for number, offset in enumerate((51, 53, 54, 57)):
            add(side + 10 + number, 0, offset)
        for number, offset in enumerate((120, 122, 124, 126)):
            add(side + 14 + number, 1, offset)
        for number, offset in enumerate((140, 142, 143, 145, 147)):
            add(side + 18 + number, 1 if number % 2 else 6, offset, profile=1)
        return flows

    async def scenario(self):
        profiles = [
            Profile(length=64, a=cycles(400)),
            Profile(length=64, a=cycles(397)),
            Profile(length=96, a=cycles(400)),
        ]
        flows = self.flows()
        await self.program(profiles, flows, credit=64)
        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + 100 + 400 * self.ROUNDS)
        await self.drain(stop_at=self.cycle + 20)
        self.replay()
        side = self.env.flows_per_port
        await self.check_run([1, 9, 14, 17, 25, 33, side + 3, side + 11, side + 19],
                             full=[0, 7, 12, 22, 27, side, side + 14])
        self.expect_situations(dict(P9=20, P11=20))


@pyuvm.test()
class LateQueueHandover(HazardTest):
    """Gaps inside the placement threshold, a few credits and returns held back in bursts, so late
    queues of one cell are popped as the next cell of the channel moves in."""

    SEED = 11
    RUN = 1500
    HOLD_EVERY = 200
    HOLD_FOR = 30

    def flows(self):
        side = self.env.flows_per_port
        flows = {}
        for flow, (channel, profile, offset) in {
            0: (0, 0, 20), 1: (0, 1, 21), 2: (1, 3, 23), 3: (2, 5, 50),
            side: (0, 2, 20), side + 1: (0, 4, 22), side + 2: (0, 5, 25), side + 3: (3, 3, 30),
        }.items():
            flows[flow] = FlowConfig(enable=True, tag=flow, channel=channel, profile=profile, start_offset=offset)
        return flows

    async def scenario(self):
        profiles = [
            Profile(length=64, a=cycles(6)),
            Profile(length=64, a=cycles(7.5)),
            Profile(length=64, a=cycles(6.5)),
            Profile(length=64, a=cycles(17)),
            Profile(length=64, a=cycles(7)),
            Profile(length=64, a=cycles(13)),
        ]
        flows = self.flows()
        await self.program(profiles, flows, credit=8)
        n0 = await self.start_run()
        for start in range(n0 + 100, n0 + self.RUN, self.HOLD_EVERY):
            await self.bench.wait_cycle(start)
            self.bench.credit.enabled = False
            await self.bench.wait_cycle(start + self.HOLD_FOR + start % 7)
            self.bench.credit.enabled = True
        await self.bench.wait_cycle(n0 + self.RUN)
        await self.drain(stop_at=self.cycle + 20)
        self.replay()
        await self.check_run(flows, full=list(flows))
        self.expect_situations(dict(P10=10))


@pyuvm.test()
class BackToBackStops(HazardTest):
    """A gap 2.0 flow that never slips, and run stops swept over six consecutive cycles, each run
    restarted.

    Port 0 carries only the gap 2.0 flow, so a choice falls in every other cycle. Port 1 carries
    a gap 3.0 flow of 96-byte cells, a slow flow whose entry is rewritten while its next cell
    waits, before the stop of the third run, and a flow rewritten in every run whose stale cell
    is due in run cycle 155, so the stops also fall before, on and after its drop.
    """

    SEED = 13
    STOP_AT = 150
    STALE_DUE = 155
    RUNS = 6
    REWRITE_RUN = 2

    async def scenario(self):
        side = self.env.flows_per_port
        profiles = [
            Profile(length=64, a=cycles(2)),
            Profile(length=96, a=cycles(3)),
            Profile(length=64, a=cycles(600)),
        ]
        flows = {
            0: FlowConfig(enable=True, tag=0, channel=0, profile=0, start_offset=10, initial_seq=0xFFFF_FFF0),
            side: FlowConfig(enable=True, tag=side, channel=3, profile=1, start_offset=11),
            side + 1: FlowConfig(enable=True, tag=side + 1, channel=5, profile=2, start_offset=100),
            side + 2: FlowConfig(enable=True, tag=side + 2, channel=1, profile=2, start_offset=self.STALE_DUE),
        }
        await self.program(profiles, flows, credit=64)
        board = self.scoreboard
        stops = []
        for run in range(self.RUNS + 1):
            n0 = await self.start_run()
            await self.bench.wait_cycle(n0 + 20)
            if run == self.RUNS:
                await self.bench.wait_cycle(n0 + 400)
                break
            fire = await self.stop_run(n0 + self.STOP_AT + run)
            board.expect(fire == n0 + self.STOP_AT + run, f"run {run}: stop fires in cycle {fire}")
            stops.append((n0, fire))
            entry = FlowConfig(enable=True, tag=side + 2, channel=1, profile=2, start_offset=self.STALE_DUE,
                               initial_seq=7000 + 100 * run)
            issued, accepted, idle = await self.timed_flow_write(side + 2, entry)
            board.expect(idle < n0 + self.STALE_DUE - 4, f"run {run}: rewrite done in cycle {idle}")
            flows[side + 2] = entry
            if run == self.REWRITE_RUN:
                await self.bench.wait_cycle(n0 + 110)
                entry = FlowConfig(enable=True, tag=side + 1, channel=5, profile=2, start_offset=100, initial_seq=5000)
                issued, accepted, idle = await self.timed_flow_write(side + 1, entry)
                board.expect(idle < fire - 2, f"rewrite done in cycle {idle}, the stop fires in {fire}")
                flows[side + 1] = entry
            await self.bench.wait_cycle(fire + 1)
            await self.regs.wait_status_clear("RUNNING", limit=self.env.flows_per_port + 2000)
        await self.drain(stop_at=self.cycle + 20)
        self.replay()

        # the gap 2.0 flow never slips
        cells = [cell for cell in self.model.sent if cell.flow == 0]
        slipped = [(cell.seq, cell.first_accept - cell.origin - cell.due) for cell in cells
                   if cell.first_accept != cell.origin + cell.due]
        board.expect(not slipped, f"gap 2.0 cells slipped (seq, slip): {slipped[:6]}")
        seen = [record["first"] for record in self.bench.tx.cells[0]]
        board.expect(len(seen) == len(cells), f"{len(seen)} gap 2.0 cells sent, model {len(cells)}")
        for n0, fire in stops:
            last = max((cell.chosen for cell in cells if cell.origin == n0), default=None)
            board.notes.append(f"run from {n0}: stop in {fire}, last choice in {last}")
            board.expect(last is not None and fire - 1 <= last <= fire, f"run from {n0}: last choice of the gap 2.0"
                                                                         f" flow in {last}, stop in {fire}")
        drops = [cycle - n0 for cycle, cell in self.model.dropped for n0, _ in stops if cell.origin == n0]
        board.notes.append(f"model drops in run cycles {drops}")
        await self.check_run(flows, full=list(flows), rewritten=[side + 1, side + 2])


@pyuvm.test()
class WritesAtTheChoice(HazardTest):
    """Entry writes swept over the choice of their flow's cell and over the forming of its replacement.

    Each victim sends a pair of cells 40 cycles apart. A single rewrite is aimed at two cycles
    before to three cycles after the choice of the first cell, so it meets that choice and the
    forming of the second cell. A double rewrite makes the first cell stale well ahead, and a
    second write is aimed at one cycle before to three after the drop, so it meets the forming
    of the replacement. An enable of an idle flow comes before and after the sweep.
    """

    SEED = 7
    PROBE_OFFSET = 40
    PROBES = ((1, 60), (2, 2900))
    SINGLE = range(-2, 4)
    DOUBLE = range(-1, 4)
    FIRST_DUE = 400
    SPACING = 200
    AHEAD = 110

    def victims(self):
        """(flow, due run cycle of the first cell, aim relative to its choice, double)."""
        side = self.env.flows_per_port
        found = []
        for number, aim in enumerate(self.SINGLE):
            found.append((8 + number, self.FIRST_DUE + self.SPACING * number, aim, False))
        base = self.FIRST_DUE + self.SPACING * len(self.SINGLE)
        for number, aim in enumerate(self.DOUBLE):
            found.append((side + 8 + number, base + self.SPACING * number, aim, True))
        return found

    async def scenario(self):
        profiles = [
            Profile(length=64, a=ONCE),
            Profile(length=128, a=ONCE),
            Profile(kind=KIND_ON_OFF, length=64, a=cycles(PAIR_GAP), b=ONCE, burst=2),
        ]
        flows = {}
        for flow, due, _, _ in self.victims():
            flows[flow] = FlowConfig(enable=True, tag=flow, channel=flow % 8, profile=2, start_offset=due)
        await self.program(profiles, flows, credit=64)
        board = self.scoreboard
        n0 = await self.start_run()
        writes = []

        async def probe(flow, run_cycle):
            entry = FlowConfig(enable=True, tag=flow, channel=flow % 8, start_offset=self.PROBE_OFFSET,
                               initial_seq=3000 + flow)
            issued, accepted, idle = await self.timed_flow_write(flow, entry, at=n0 + run_cycle)
            writes.append((accepted, idle, flow))
            flows[flow] = entry

        flow, run_cycle = self.PROBES[0]
        await probe(flow, run_cycle)

        choices = {}
        for flow, due, aim, double in self.victims():
            choice = n0 + due - CHOICE_LEAD
            choices[flow] = choice
            if double:
                entry = FlowConfig(enable=True, tag=flow, channel=flow % 8, profile=1, initial_seq=1000 + flow)
                issued, accepted, idle = await self.timed_flow_write(flow, entry, at=choice - self.AHEAD)
                writes.append((accepted, idle, flow))
            entry = FlowConfig(enable=True, tag=flow, channel=flow % 8, profile=0, initial_seq=2000 + flow)
            issued, accepted, idle = await self.timed_flow_write(flow, entry, at=choice + aim - self.command_lead())
            writes.append((accepted, idle, flow))
            flows[flow] = entry

        flow, run_cycle = self.PROBES[1]
        await probe(flow, run_cycle)
        await self.drain(stop_at=self.cycle + 20)
        self.replay()

        # meetings in the model: a write in the cycle of its cell's choice, in the forming cycle of
        # the flow's next cell, and a second write in the forming cycle of a replacement
        performed = {}
        for accepted, idle, flow in writes:
            cycle = self.model.write_cycle(accepted, flow)
            board.expect(cycle is not None and cycle <= idle, f"flow {flow}: model performs the write accepted in"
                                                              f" {accepted} in {cycle}, TBL_CMD found idle in {idle}")
            performed.setdefault(flow, []).append(cycle)
        aimed = [(flow, cycles[-1] - choices[flow]) for flow, cycles in performed.items() if flow in choices]
        board.notes.append(f"writes performed (flow, cycle relative to the first choice) {aimed}")
        single = {flow: cycles[0] for flow, cycles in performed.items() if len(cycles) == 1}
        second = {flow: cycles[1] for flow, cycles in performed.items() if len(cycles) == 2}
        at_choice = [cell.flow for cycle, cell in self.model.dropped if single.get(cell.flow) == cycle]
        at_forming = [cell.flow for cell in self.model.sent if single.get(cell.flow) == cell.chosen + 1]
        at_replacement = [cell.flow for cycle, cell in self.model.dropped if second.get(cell.flow) == cycle + 1]
        board.notes.append(f"writes in the choice cycle {at_choice}, in a forming cycle {at_forming}, in the"
                           f" forming cycle of a replacement {at_replacement}")
        for text in self.first_differences():
            board.notes.append(f"first difference: {text}")
        board.expect(at_choice, "no write was performed in the cycle of its cell's choice")
        board.expect(at_forming, "no write was performed in the forming cycle of the next cell")
        board.expect(at_replacement, "no second write was performed in the forming cycle of a replacement")
        victims = [flow for flow, _, _, _ in self.victims()]
        probes = [flow for flow, _ in self.PROBES]
        await self.check_run(flows, full=victims[:2] + probes[:1], rewritten=victims + probes)


@pyuvm.test()
class DrainMeetsNewDues(HazardTest):
    """A channel waits without credit while five cells of different flows fall due, then takes credit
    for all of them as a further flow of the channel falls due.

    Port 0 sends 64-byte cells on channel 2 and port 1 96-byte cells on channel 7, so the choices after
    a return come two or three cycles apart. The waiting flows repeat every 100 cycles and the sweeping
    flow every 101, so its cell falls due one cycle later in each period, from four cycles before to
    nine cycles after the first choice after the return. The fabric withholds every credit. The first
    period runs on the initial credit, and the testbench returns six credits in each later period.
    """

    FABRIC = FabricSettings(withhold=1.0)
    SEED = 17
    PERIOD = 100
    PERIODS = 15
    RETURN_AFTER = 20
    SWEEP_FIRST = -4
    # due offsets of the waiting flows, out of flow order and with a tie
    WAITING = (3, 0, 4, 0, 1)
    SWEEPING = 8
    # port, channel, cell length, first due of the waiting flows
    CHANNELS = ((0, 2, 64, 200), (1, 7, 96, 250))

    def flows(self):
        side = self.env.flows_per_port
        flows = {}
        for number, (port, channel, _, first) in enumerate(self.CHANNELS):
            for index, offset in enumerate(self.WAITING):
                flow = port * side + 1 + index
                flows[flow] = FlowConfig(enable=True, tag=flow, channel=channel, profile=2 * number,
                                         start_offset=first + offset)
            # falls due SWEEP_FIRST cycles from the first choice after the return of the second period
            due = first + self.RETURN_AFTER + CREDIT_RETURN_DELAY + CHOICE_LEAD + self.SWEEP_FIRST - 1
            flow = port * side + self.SWEEPING
            flows[flow] = FlowConfig(enable=True, tag=flow, channel=channel, profile=2 * number + 1,
                                     start_offset=due)
        return flows

    async def scenario(self):
        profiles = []
        for _, _, length, _ in self.CHANNELS:
            profiles += [Profile(length=length, a=cycles(self.PERIOD)), Profile(length=length, a=cycles(self.PERIOD + 1))]
        flows = self.flows()
        returned = len(self.WAITING) + 1
        await self.program(profiles, flows, credit=returned, channels=[channel for _, channel, _, _ in self.CHANNELS])
        board = self.scoreboard
        n0 = await self.start_run(lead=150)
        returns = {}
        for port, channel, _, first in self.CHANNELS:
            returns[port] = [n0 + first + self.PERIOD * number + self.RETURN_AFTER for number in range(1, self.PERIODS)]
            for cycle in returns[port]:
                self.bench.credit.add(cycle, port, channel, returned)
        await self.bench.wait_cycle(n0 + max(first for _, _, _, first in self.CHANNELS) + self.PERIOD * self.PERIODS)
        await self.drain(stop_at=self.cycle + 20)
        self.replay()

        # each return transferred in its own cycle
        transfers = {(port, cycle) for cycle, port, _, _ in self.bench.credit.transfers}
        for port, cycles_wanted in returns.items():
            late = [cycle for cycle in cycles_wanted if (port, cycle) not in transfers]
            board.expect(not late, f"port {port}: credit returns not transferred in their cycles {late[:4]}")

        # every cell of every period leaves, whatever the model says
        sent = self.sent_by_tag()
        short = {flow: sent.get(config.tag, 0) for flow, config in flows.items() if sent.get(config.tag, 0) != self.PERIODS}
        board.expect(not short, f"flows that did not send {self.PERIODS} cells (flow: cells) {short}")

        # where the sweeping cell fell due against the first three choices after each return
        side = self.env.flows_per_port
        for port, channel, _, _ in self.CHANNELS:
            sweeping = [cell for cell in self.model.sent if cell.flow == port * side + self.SWEEPING]
            met = [set() for _ in range(3)]
            for number, returned_in in enumerate(returns[port], start=1):
                picks = [record.cycle for record in self.model.choices
                         if record.port == port and record.channel == channel and record.cycle > returned_in][:3]
                board.expect(picks and picks[0] == returned_in + CREDIT_RETURN_DELAY,
                             f"port {port}: first choice after the return in {returned_in} in {picks[:1]}")
                if number < len(sweeping):
                    falls = n0 + sweeping[number].due - CHOICE_LEAD
                    for place, pick in enumerate(picks):
                        met[place].add(falls - pick)
            board.notes.append(f"port {port}: sweeping cell falls due against the first three choices {met}")
            for place, found in enumerate(met):
                board.expect(set(range(-3, 4)) <= found,
                             f"port {port}: choice {place + 1} after a return met at {sorted(found)}, -3 to 3 wanted")
        for text in self.first_differences():
            board.notes.append(f"first difference: {text}")
        await self.check_run(flows, full=list(flows))


@pyuvm.test()
class StopsAroundADrop(HazardTest):
    """Run stops swept from three cycles before to three cycles after the drop of a stale cell, each
    followed by a run that shows the sequence the rewritten flow resumes from.

    The victim's first cell is due in run cycle 152 on channel 1 of port 0. Early in the run a rewrite,
    kept enabled, gives it a new channel, length and initial sequence, so the cell is dropped in run
    cycle 150 and its replacement is due at once. After each stop a second run is started with the same
    entries and runs past the victim's first cell. The block is otherwise idle in the first variant. In
    the second a gap 3.0 flow on channel 3 of port 0 is due in run cycle 152 as well, so the drop takes
    its choice.
    """

    CYCLE_LIMIT = 60_000
    SEED = 19
    VICTIM = 5
    BUSY = 9
    VICTIM_DUE = 152
    BUSY_OFFSET = 11
    SWEEP = range(-3, 4)
    VARIANTS = ("idle", "busy")

    def original(self, number):
        return FlowConfig(enable=True, tag=self.VICTIM, channel=1, profile=0, start_offset=self.VICTIM_DUE,
                          initial_seq=0x100 * number)

    def rewritten(self, number):
        return FlowConfig(enable=True, tag=self.VICTIM, channel=2, profile=1, start_offset=self.VICTIM_DUE,
                          initial_seq=5000 + 10 * number)

    async def stop_and_wait(self, at_cycle):
        fire = await self.stop_run(at_cycle)
        await self.bench.wait_cycle(fire + 1)
        await self.regs.wait_status_clear("RUNNING", limit=self.env.flows_per_port + 2000)
        return fire

    async def scenario(self):
        profiles = [
            Profile(length=64, a=ONCE),
            Profile(length=128, a=ONCE),
            Profile(length=64, a=cycles(3)),
        ]
        busy_entry = FlowConfig(enable=True, tag=self.BUSY, channel=3, profile=2, start_offset=self.BUSY_OFFSET)
        flows = {
            self.VICTIM: self.original(0),
            self.BUSY: FlowConfig(enable=False, tag=self.BUSY, channel=3, profile=2, start_offset=self.BUSY_OFFSET),
        }
        await self.program(profiles, flows, credit=64)
        board = self.scoreboard
        drop_at = self.VICTIM_DUE - CHOICE_LEAD
        runs = []
        number = 0
        for variant in self.VARIANTS:
            if variant == "busy":
                await self.timed_flow_write(self.BUSY, busy_entry)
                flows[self.BUSY] = busy_entry
            for offset in self.SWEEP:
                if number:
                    await self.timed_flow_write(self.VICTIM, self.original(number))
                n0 = await self.start_run(lead=150)
                await self.bench.wait_cycle(n0 + 20)
                entry = self.rewritten(number)
                issued, accepted, idle = await self.timed_flow_write(self.VICTIM, entry)
                board.expect(idle < n0 + drop_at - 4, f"run from {n0}: rewrite done in cycle {idle}")
                flows[self.VICTIM] = entry
                fire = await self.stop_and_wait(n0 + drop_at + offset)
                board.expect(fire == n0 + drop_at + offset,
                             f"run from {n0}: stop fires in cycle {fire}, wanted in {n0 + drop_at + offset}")
                again = await self.start_run(lead=150)
                await self.bench.wait_cycle(again + self.VICTIM_DUE + 40)
                end = await self.stop_and_wait(self.cycle + 20)
                runs.append(dict(variant=variant, offset=offset, n0=n0, fire=fire, again=again, end=end,
                                 seq=entry.initial_seq, accepted=accepted, idle=idle))
                number += 1
        await self.drain()
        self.replay()

        # the stop against the model's drop, and the victim's cells on either side of it
        met = {variant: set() for variant in self.VARIANTS}
        for run in runs:
            where = f"{run['variant']} run from {run['n0']}, stop {run['fire'] - run['n0'] - drop_at:+d}"
            performed = self.model.write_cycle(run["accepted"], self.VICTIM)
            board.expect(performed is not None and performed <= run["idle"],
                         f"{where}: model performs the rewrite in {performed}, TBL_CMD found idle in {run['idle']}")
            drops = [cycle for cycle, cell in self.model.dropped if cell.flow == self.VICTIM and cell.origin == run["n0"]]
            predicted = run["n0"] + drop_at
            if run["fire"] >= predicted:
                board.expect(drops == [predicted], f"{where}: model drops in {drops}, {predicted} wanted")
            else:
                board.expect(not drops, f"{where}: model drops in {drops} after the stop")
            met[run["variant"]].add(run["fire"] - predicted)

            # a replacement sent before the stop takes the initial sequence, so the next run starts after it
            before, after = [], []
            for record in self.bench.tx.cells[0]:
                header = decode_header(record["data"])
                if header.tag != self.VICTIM:
                    continue
                if run["n0"] <= record["first"] < run["again"]:
                    before.append(header.seq)
                elif run["again"] <= record["first"] <= run["end"] + 10:
                    after.append(header.seq)
            wanted = [(run["seq"] + len(before)) & 0xFFFF_FFFF]
            board.notes.append(f"{where}: victim sent {before} before the stop and {after} in the next run")
            board.expect(before in ([], [run["seq"]]), f"{where}: victim sent {before} before the stop")
            board.expect(after == wanted, f"{where}: victim sent {after} in the next run, {wanted} wanted")
        board.notes.append(f"stops against the drop {met}")
        for variant, found in met.items():
            board.expect(set(self.SWEEP) <= found, f"{variant}: stops met the drop at {sorted(found)}")
        for text in self.first_differences():
            board.notes.append(f"first difference: {text}")
        await self.check_run(flows, full=[self.VICTIM, self.BUSY], rewritten=[self.VICTIM])


@pyuvm.test()
class WritesAcrossASpreadApply(HazardTest):
    """Random gap flows at gap 2.0 plus a spread, an apply that widens the spread in mid-run, and entry
    writes swept over eight consecutive issue cycles.

    Port 0 carries one flow and port 1 two flows of the same profile, so port 1 is overloaded and
    chooses its two flows in turn. Every run starts from the narrow spread, and the apply in run cycle
    100 or 101 widens it. Each run writes the lone flow of port 0 and one flow of port 1 once, keeping
    them enabled, with the same profile and a new seed in the first eight runs and another random
    profile in the last eight, the issue cycle moving by one from run to run. The traffic before the
    writes is the same in every run of a set.
    """

    CYCLE_LIMIT = 70_000
    SEED = 29
    NARROW = Profile(kind=KIND_RANDOM, length=64, a=cycles(2), b=cycles(1))
    WIDE = Profile(kind=KIND_RANDOM, length=64, a=cycles(2), b=cycles(3))
    OTHER = Profile(kind=KIND_RANDOM, length=64, a=cycles(2.5), b=cycles(2))
    SWEEP = range(8)
    VARIANTS = ("same", "other")
    APPLY_AT = (100, 101)
    # issue cycles of the two writes and the stop, in run cycles
    WRITE_AT = (170, 270)
    STOP_AT = 370

    def entries(self):
        side = self.env.flows_per_port
        return {
            4: FlowConfig(enable=True, tag=4, channel=0, profile=0, start_offset=30, seed=0x1357_9BDF),
            side + 4: FlowConfig(enable=True, tag=side + 4, channel=1, profile=0, start_offset=30, seed=0x2468_ACE0),
            side + 5: FlowConfig(enable=True, tag=side + 5, channel=2, profile=0, start_offset=31, seed=0xDEAD_BEEF),
        }

    def rewrite(self, entry, variant, number):
        return FlowConfig(enable=True, tag=entry.tag, channel=entry.channel, profile=0 if variant == "same" else 1,
                          start_offset=entry.start_offset, seed=entry.seed ^ (0x9E37_79B9 + number),
                          initial_seq=10_000 * number + 5000)

    async def arm_apply(self, run_cycle):
        time = self.env.timebase.time(self.n0 + run_cycle)
        await self.regs.write64("APPLY_TIME_LO", time)
        bvalid = await self.regs.control("ARM_APPLY")
        fire = self.env.timebase.fire_cycle(bvalid, time)
        self.model.schedule_apply(fire)
        return fire

    async def scenario(self):
        side = self.env.flows_per_port
        flows = self.entries()
        victims = (4, side + 4)
        await self.program([self.NARROW, self.OTHER], flows, credit=64)
        board = self.scoreboard
        runs = []
        number = 0
        for variant_index, variant in enumerate(self.VARIANTS):
            for offset in self.SWEEP:
                if number:
                    for flow in victims:
                        entry = self.entries()[flow]
                        entry.initial_seq = 10_000 * number
                        await self.timed_flow_write(flow, entry)
                        flows[flow] = entry
                    await self.write_profile(0, self.NARROW)
                    await self.apply_profiles()
                await self.write_profile(0, self.WIDE)
                self.n0 = await self.start_run(lead=150)
                apply = await self.arm_apply(self.APPLY_AT[variant_index])
                writes = []
                for flow, at in zip(victims, self.WRITE_AT):
                    entry = self.rewrite(flows[flow], variant, number)
                    issued, accepted, idle = await self.timed_flow_write(flow, entry, at=self.n0 + at + offset)
                    writes.append((flow, accepted, idle))
                    flows[flow] = entry
                fire = await self.stop_run(self.n0 + self.STOP_AT)
                await self.bench.wait_cycle(fire + 1)
                await self.regs.wait_status_clear("RUNNING", limit=side + 2000)
                runs.append(dict(variant=variant, offset=offset, n0=self.n0, apply=apply, writes=writes))
                number += 1
        await self.drain()
        self.replay()

        # where each write fell against the last choice of its flow, and the spread on both sides of the apply
        partner = side + 5
        met = {(variant, port): set() for variant in self.VARIANTS for port in range(2)}
        at_partner = {variant: 0 for variant in self.VARIANTS}
        for run in runs:
            n0 = run["n0"]
            before = [cell.gap for cell in self.model.sent if cell.flow == 4 and cell.origin == n0
                      and cell.formed + n0 <= run["apply"]]
            after = [cell.gap for cell in self.model.sent if cell.flow == 4 and cell.origin == n0
                     and cell.formed + n0 > run["apply"]]
            board.expect(len(before) >= 20 and max(before) < cycles(3),
                         f"run from {n0}: {len(before)} cells before the apply, widest gap {max(before, default=0)}")
            board.expect(len(after) >= 20 and max(after) >= cycles(3),
                         f"run from {n0}: {len(after)} cells after the apply, widest gap {max(after, default=0)}")
            for flow, accepted, idle in run["writes"]:
                performed = self.model.write_cycle(accepted, flow)
                board.expect(performed is not None and performed <= idle,
                             f"flow {flow}: model performs the write accepted in {accepted} in {performed},"
                             f" TBL_CMD found idle in {idle}")
                if performed is None:
                    continue
                choices = [record.cycle for record in self.model.choices
                           if record.cell.flow == flow and record.cycle <= performed]
                if choices:
                    met[(run["variant"], flow // side)].add(performed - max(choices))
                if any(record.cycle == performed and record.cell.flow == partner for record in self.model.choices):
                    at_partner[run["variant"]] += 1
        board.notes.append(f"writes performed (variant, port): cycles after the last choice of the flow {met},"
                           f" in a choice of the partner {at_partner}")
        board.notes.append(f"model drops in run cycles {[cycle - cell.origin for cycle, cell in self.model.dropped]}")
        # on port 1 the partner's cell is placed in every choice cycle of the victim, which holds the write off
        for (variant, port), found in met.items():
            wanted = {0, 1, 2, 3} if port == 0 else {1, 2, 3}
            board.expect(wanted <= found, f"{variant}, port {port}: writes met the last choice at {sorted(found)}")
        for variant, count in at_partner.items():
            board.expect(count >= 2, f"{variant}: {count} writes performed in a choice of the partner")
        for text in self.first_differences():
            board.notes.append(f"first difference: {text}")
        await self.check_run(flows, full=list(flows), rewritten=list(victims))


class StalledEnables(HazardTest):
    """Enables of idle flows swept across a stall of a port or of one of its channels.

    Both ports repeat an episode every PERIOD cycles, port 1 STAGGER cycles after port 0. In the
    episode's first cycle t a 64-byte cell on channel 1 presents its first beat, a cell on channel 3
    is due one cycle later and a 128-byte cell on channel 2 three cycles later. In each episode an
    idle flow of channel 2 is enabled, with a write aimed at five cycles before to five after t or
    the first choice after the stall, and with start offsets 0 and 12. Its first two cells come from
    its own profile, constant on port 0 and random on port 1. Once its second cell presents its
    first beat, the flow is rewritten to a single-cell profile, so the third cell is dropped and its
    replacement ends the flow's traffic.

    For each port and start offset the enables must be performed in the first cycle in which the
    channel 2 cell is offered, in the last cycle before it is chosen, while each stall named in HOLDS
    holds it, and on both sides of a cycle in which one of those stalls gives way to the other. A
    cycle in which the port places a cell of another flow in every episode is left out, because no
    write is performed in it.
    """

    FABRIC = FabricSettings(withhold=1.0)
    CYCLE_LIMIT = 50_000
    MODE = None
    PERIOD = 400
    STAGGER = 200
    FIRST = 200
    SWEEP = range(-5, 6)
    EDGES = ("start", "end")
    START_OFFSETS = (0, 12)
    CHANNEL = 2
    STALL = 24
    # first choice after the stall, from t
    RESUME = dict(ready=STALL + 2, credit=24, both=30)
    # credit return transfer, from t
    RETURN_AT = dict(credit=22, both=28)
    # the waiting cell, both cells of the enabled flow and the replacement of its third
    RETURNED = 4
    FULL_CREDIT = 4095
    REWRITE_SEQ = 0x80
    LENGTHS = (96, 160)
    ONCE_LENGTH = 224
    # what holds the offered channel 2 cell: a full slot, no credit, or both
    HOLDS = ()

    def episodes(self):
        return [(offset, edge, aim) for offset in self.START_OFFSETS for edge in self.EDGES for aim in self.SWEEP]

    def start_of(self, number, port):
        return self.FIRST + number * self.PERIOD + port * self.STAGGER

    def roles(self, port):
        base = port * self.env.flows_per_port
        return dict(x=base + 1, y=base + 2, w=base + 3)

    def stalled(self, port, cycle):
        offset = cycle - self.n0 - self.start_of(0, port)
        return offset >= 0 and offset // self.PERIOD < len(self.episodes()) and offset % self.PERIOD < self.STALL

    def hold(self, port, cycle, cells):
        """What keeps an offered channel 2 cell from being chosen in a cycle, None for neither."""
        slot_full = any(other.port == port and other.chosen is not None and other.chosen <= cycle
                        and (other.first_present is None or other.first_present > cycle) for other in cells)
        no_credit = self.model.credits_at(cycle, port)[self.CHANNEL] == 0
        held = [name for name, found in (("slot", slot_full), ("credit", no_credit)) if found]
        return " and ".join(held) or None

    def hazard_cycles(self, holds):
        """The cycles of a wait that the sweep must meet, by name."""
        cycles = sorted(holds)
        if not cycles:
            return {}
        found = {"first offered": cycles[0], "last before the choice": cycles[-1]}
        for cycle in cycles[1:]:
            before, after = holds[cycle - 1], holds[cycle]
            if before != after and before in self.HOLDS and after in self.HOLDS:
                found[f"last held by {before}"] = cycle - 1
                found[f"first held by {after}"] = cycle
        return found

    def enabled_entry(self, port, number, start_offset):
        flow = port * self.env.flows_per_port + 8 + number
        return flow, FlowConfig(enable=True, tag=flow, channel=self.CHANNEL, profile=2 + port,
                                start_offset=start_offset, seed=0x2545_F491 + 977 * number,
                                initial_seq=0x1000_0000 * (port + 1) + 0x100 * number)

    async def presented(self, port, tag, seq, since):
        """Waits for the first beat of a cell to be presented, scanning the monitor from index since."""
        beats = self.bench.tx.first_beats[port]
        give_up = self.cycle + self.PERIOD
        while self.cycle < give_up:
            while since < len(beats):
                _, data = beats[since]
                since += 1
                if data & 0xFFFF == tag and (data >> 32) & 0xFFFF_FFFF == seq:
                    return
            await self.bench.wait_cycles(1)
        self.scoreboard.error(f"port {port} tag {tag}: no first beat of seq {seq:#x} by cycle {self.cycle}")

    async def scenario(self):
        mode = self.MODE
        profiles = [
            Profile(length=64, a=cycles(self.PERIOD)),
            Profile(length=128, a=cycles(self.PERIOD)),
            Profile(length=self.LENGTHS[0], a=cycles(60)),
            Profile(kind=KIND_RANDOM, length=self.LENGTHS[1], a=cycles(50), b=cycles(16)),
            Profile(length=self.ONCE_LENGTH, a=ONCE),
        ]
        flows = {}
        for port in range(2):
            first = self.start_of(0, port)
            roles = self.roles(port)
            flows[roles["x"]] = FlowConfig(enable=True, tag=roles["x"], channel=1, profile=0, start_offset=first)
            flows[roles["y"]] = FlowConfig(enable=True, tag=roles["y"], channel=3, profile=0, start_offset=first + 1)
            flows[roles["w"]] = FlowConfig(enable=True, tag=roles["w"], channel=self.CHANNEL, profile=1,
                                           start_offset=first + 3, initial_seq=0x7000_0000 + port)
        await self.program(profiles, flows, credit=self.FULL_CREDIT)
        if mode != "ready":
            for port in range(2):
                await self.set_credit(port, self.CHANNEL, 0)
        board = self.scoreboard
        n0 = await self.start_run()
        if mode != "ready":
            # the counters load zero at the start, and the ceiling then lets a return through
            await self.bench.wait_cycle(self.start_fire + 2)
            for port in range(2):
                await self.write_credit_init(port, self.CHANNEL, self.RETURNED)
            for number in range(len(self.episodes())):
                for port in range(2):
                    self.bench.credit.add(n0 + self.start_of(number, port) + self.RETURN_AT[mode], port,
                                          self.CHANNEL, self.RETURNED)
        if mode != "credit":
            for port in range(2):
                self.bench.tready_pattern[port] = lambda cycle, port=port: not self.stalled(port, cycle)

        records = []
        for number, (start_offset, edge, aim) in enumerate(self.episodes()):
            for port in range(2):
                t = n0 + self.start_of(number, port)
                edge_cycle = t if edge == "start" else t + self.RESUME[mode]
                flow, entry = self.enabled_entry(port, number, start_offset)
                since = len(self.bench.tx.first_beats[port])
                issued, accepted, idle = await self.timed_flow_write(
                    flow, entry, at=edge_cycle + aim - self.command_lead())
                rewrite = FlowConfig(enable=True, tag=flow, channel=self.CHANNEL, profile=4,
                                     start_offset=start_offset, seed=entry.seed,
                                     initial_seq=entry.initial_seq + self.REWRITE_SEQ)

                async def second_cell(port=port, flow=flow, seq=entry.initial_seq + 1, since=since):
                    await self.presented(port, flow, seq, since)

                _, rewritten, rewrite_idle = await self.timed_flow_write(
                    flow, rewrite, written=entry.to_words()[:4], after=second_cell)
                flows[flow] = rewrite
                records.append(dict(port=port, number=number, flow=flow, t=t, edge=edge, edge_cycle=edge_cycle,
                                    start_offset=start_offset, entry=entry, accepted=accepted, idle=idle,
                                    rewritten=rewritten, rewrite_idle=rewrite_idle))
        await self.bench.wait_cycle(n0 + self.start_of(len(self.episodes()), 1))
        await self.drain(stop_at=self.cycle + 20)
        self.replay()
        self.check_episodes(records)
        for text in self.first_differences():
            board.notes.append(f"first difference: {text}")
        full = [flow for port in range(2) for flow in self.roles(port).values()]
        await self.check_run(flows, full=full)

    def check_episodes(self, records):
        """Where each enable fell against the stall, what held the waiting cell then, and the cells of the
        enabled flow."""
        board = self.scoreboard
        model = self.model
        cells = [cell for cell in model.sent] + [cell for _, cell in model.dropped]
        met, blocked, hazards, held_by = {}, {}, {}, {}
        for record in records:
            port, flow, t = record["port"], record["flow"], record["t"]
            where = f"port {port} episode {record['number']} ({record['edge']}, offset {record['start_offset']})"
            performed = model.write_cycle(record["accepted"], flow)
            board.expect(performed is not None and performed <= record["idle"],
                         f"{where}: model performs the enable accepted in {record['accepted']} in {performed},"
                         f" TBL_CMD found idle in {record['idle']}")
            again = model.write_cycle(record["rewritten"], flow)
            board.expect(again is not None and again <= record["rewrite_idle"],
                         f"{where}: model performs the rewrite accepted in {record['rewritten']} in {again},"
                         f" TBL_CMD found idle in {record['rewrite_idle']}")
            if performed is None:
                continue

            # the sweep, leaving out cycles in which the port places a cell of another flow
            key = (port, record["start_offset"], record["edge"])
            met.setdefault(key, set()).add(performed - record["edge_cycle"])
            placed = {cell.origin + cell.placed for cell in cells if cell.port == port and cell.flow != flow}
            blocked.setdefault(key, set()).update(
                aim for aim in self.SWEEP if record["edge_cycle"] + aim in placed)

            # an enable aimed at the end leaves the stall as it was, so the port chooses again at that edge
            if record["edge"] == "end":
                later = [choice.cycle for choice in model.choices if choice.port == port and choice.cycle > t]
                board.expect(later and min(later) == record["edge_cycle"],
                             f"{where}: first choice after cycle {t} in {min(later, default=None)},"
                             f" {record['edge_cycle']} wanted")

            # the waiting cell of channel 2, and what held it when the enable was performed
            role = self.roles(port)["w"]
            held = [cell for cell in model.sent if cell.flow == role and cell.origin + cell.due == t + 3]
            if not held:
                board.error(f"{where}: the model sent no cell of flow {role} due in cycle {t + 3}")
                continue
            cell = held[0]
            holds = {cycle: self.hold(port, cycle, cells)
                     for cycle in range(cell.origin + cell.due - CHOICE_LEAD, cell.chosen)}
            sweep = (port, record["start_offset"])
            if holds.get(performed) is not None:
                held_by.setdefault(sweep, set()).add(holds[performed])
            # a cycle counts as open when no placement of another flow keeps the write out of it
            for name, cycle in self.hazard_cycles(holds).items():
                hit, open_ = hazards.setdefault(sweep, {}).get(name, (False, False))
                hazards[sweep][name] = (hit or performed == cycle, open_ or cycle not in placed)

            # the enabled flow's own cells: tag, initial sequence, its profile's length, then the replacement
            sent = [decode_header(cell["data"]) for cell in self.bench.tx.cells[port]]
            own = [(header.seq, header.length, header.channel) for header in sent if header.tag == flow]
            seq = record["entry"].initial_seq
            length = self.LENGTHS[port]
            wanted = [(seq, length, self.CHANNEL), (seq + 1, length, self.CHANNEL),
                      (seq + self.REWRITE_SEQ, self.ONCE_LENGTH, self.CHANNEL)]
            board.expect(own == wanted, f"{where}: flow {flow} sent (seq, length, channel) {own}, {wanted} wanted")

        board.notes.append(f"enables performed (port, start offset, edge): cycles from the edge {met}")
        board.notes.append(f"enables performed while the channel 2 cell was held (port, start offset): {held_by},"
                           f" wait cycles met and open {hazards}")
        for key, found in met.items():
            missing = [aim for aim in self.SWEEP if aim not in found and aim not in blocked[key]]
            board.expect(not missing, f"{key}: enables met the edge at {sorted(found)}, {missing} missing")
        for port in range(2):
            for start_offset in self.START_OFFSETS:
                sweep = (port, start_offset)
                where = f"port {port} start offset {start_offset}"
                missing = [hold for hold in self.HOLDS if hold not in held_by.get(sweep, set())]
                board.expect(not missing, f"{where}: no enable performed while the channel 2 cell was held by"
                                          f" {missing}")
                found = hazards.get(sweep, {})
                board.expect(bool(found), f"{where}: the channel 2 cell never waited")
                missing = [name for name, (hit, open_) in found.items() if open_ and not hit]
                board.expect(not missing, f"{where}: no enable performed in the {missing} cycle of the wait")


@pyuvm.test()
class EnablesBehindBackPressure(StalledEnables):
    """Enables swept across 24 cycles of tready low, in which the builder's slot holds a chosen cell."""

    SEED = 31
    MODE = "ready"
    HOLDS = ("slot",)


@pyuvm.test()
class EnablesWithoutCredit(StalledEnables):
    """Enables swept across a wait of channel 2 without credit, with tready high."""

    SEED = 37
    MODE = "credit"
    HOLDS = ("credit",)


@pyuvm.test()
class EnablesBehindBothStalls(StalledEnables):
    """Enables swept across 24 cycles of tready low on a channel without credit, whose return lets the
    port choose again four cycles after its slot is free."""

    SEED = 41
    MODE = "both"
    HOLDS = ("slot and credit", "credit")


@pyuvm.test()
class StopWhileAFirstBeatWaits(HazardTest):
    """A stop while a first beat waits on tready, and starts armed before and as soon as RUNNING clears.

    Flow 0 of port 0 sends 128-byte cells every 10 cycles. Port 0 holds tready low from run cycle 205,
    so the first beat of the cell due in 210 waits, and a stop fires 62 cycles later. A start set to
    fire 150 cycles after the stop must be ignored, since the waiting cell and the chosen one have not
    finished. STATUS is polled from the stop on and a start with a time already passed is armed as soon
    as it shows RUNNING clear. tready returns 280 cycles after the stop. RUNNING must stay set until
    both cells have left, and the next run must count each slip in the run of its own cell.
    """

    SEED = 23
    STALL_FROM = 205
    STOP_AT = 267
    RETURN_AFTER = 280
    EARLY_START = 150
    SECOND_RUN = 300

    async def arm_start(self, cycle):
        time = self.env.timebase.time(cycle)
        await self.regs.write64("START_TIME_LO", time)
        bvalid = await self.regs.control("ARM_START")
        return bvalid, self.env.timebase.fire_cycle(bvalid, time)

    async def scenario(self):
        side = self.env.flows_per_port
        profiles = [
            Profile(length=128, a=cycles(10)),
            Profile(length=64, a=cycles(7)),
        ]
        flows = {
            0: FlowConfig(enable=True, tag=0, channel=0, profile=0, start_offset=20),
            side: FlowConfig(enable=True, tag=side, channel=2, profile=1, start_offset=23),
        }
        await self.program(profiles, flows, credit=64)
        board = self.scoreboard
        first = await self.start_run()
        stall = first + self.STALL_FROM
        back = first + self.STOP_AT + self.RETURN_AFTER
        self.bench.tready_pattern[0] = lambda cycle: not stall <= cycle < back
        await self.bench.wait_cycle(first)
        stop = await self.stop_run(first + self.STOP_AT)
        board.expect(stop == first + self.STOP_AT, f"stop fires in cycle {stop}, wanted in {first + self.STOP_AT}")
        _, early = await self.arm_start(stop + self.EARLY_START)
        await self.bench.wait_cycle(stop + 1)

        # poll until RUNNING clears, past the return of tready and the flush bound
        running = self.regs.map.mask("STATUS", "RUNNING")
        limit = back + self.env.flows_per_port + 1040 + 200
        cleared = None
        while self.cycle <= limit:
            value, cycle = await self.regs.read_timed("STATUS")
            if not value & running:
                cleared = cycle
                break
        waiting = self.bench.tx.held[0] is not None
        board.expect(cleared is None or (cleared >= back and not waiting),
                     f"STATUS {value:#x} read in cycle {cleared}, RUNNING clear while a first beat of port 0 waits"
                     f" for tready, which returns in cycle {back}")
        board.expect(cleared is not None, f"RUNNING still set in cycle {limit}")
        armed, second = await self.arm_start(self.cycle - 10)
        if armed > early:
            self.model.schedule_start(early)
        self.model.schedule_start(second)
        again = second + side + 16
        await self.bench.wait_cycle(again + self.SECOND_RUN)
        await self.drain(stop_at=self.cycle + 20)
        self.replay()

        old = [cell for cell in self.model.sent if cell.origin == first and cell.port == 0]
        last = max(cell.last_accept for cell in old)
        waited = [cell for cell in old if cell.first_present < back <= cell.first_accept]
        board.notes.append(f"stop in {stop}, tready back in {back}, old run's last beat in {last}, RUNNING clear"
                           f" read in {cleared}, start armed in {armed} fires in {second}, early start in {early}")
        board.expect(len(waited) == 1, f"{len(waited)} first beats of the old run waited for tready")
        board.expect(cleared is None or cleared > last,
                     f"STATUS read in cycle {cleared} shows RUNNING clear, the old run's last beat is accepted in"
                     f" {last} (model)")
        board.expect(self.model.n0 == again, f"model's second run from {self.model.n0}, {again} wanted")
        slip = self.model.flows[0].slip
        board.notes.append(f"model slip table of flow 0: {slip.to_words()[:4]}")
        for text in self.first_differences():
            board.notes.append(f"first difference: {text}")
        await self.check_run(flows, full=list(flows))
