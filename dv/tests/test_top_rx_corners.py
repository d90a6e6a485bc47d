import random

import pyuvm

from dv.env.jtg_env import JtgTest
from dv.env.rx_support import (
    Injector, check_errors, check_every_cell_classified, check_port_counters, check_receive_flows,
    misdelivery_peaks, read_port_counters, sequence_add,
)
from dv.model.cell import beat_count
from dv.model.fabric import MISDELIVERY_LIMIT
from dv.model.receive import BEYOND, DUPLICATE, IN_ORDER, NUM_PORT_COUNTERS, REORDERED, SAT32

PARAMETER_SETS = [
    dict(NUM_PORTS=2, FLOWS_PER_PORT=64, WINDOW=32),
    dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64),
    dict(NUM_PORTS=4, FLOWS_PER_PORT=256, WINDOW=128),
]
TIMEOUT_S = 900

LENGTHS = (64, 96, 128, 192, 256)
# cycles after a last beat by which its counters can be read
COUNT_LAG = 200
HALF = 1 << 31


async def check_scripted(test):
    """Schedule, model, flow tables, port counters, histograms and errors of a scripted run."""
    env = test.env
    board = test.scoreboard
    test.injector.check_schedule(board)
    peaks = misdelivery_peaks(test.bench.arrivals(), env.num_ports, env.flows_per_port)
    board.expect(max(peaks) <= MISDELIVERY_LIMIT, f"stimulus breaks the misdelivery limit: {peaks}")
    test.script.check_model(env.analyzer, board)
    await check_receive_flows(test, sorted(test.sent), test.sent)
    values = await read_port_counters(test.regs, env.num_ports)
    check_port_counters(board, values, env.analyzer)
    check_every_cell_classified(board, values)
    await test.check_histograms()
    await check_errors(test)


class Script:
    """Injected cells with the class the specification gives each of them."""

    def __init__(self, injector, generator):
        self.injector = injector
        self.random = generator
        self.expected = {}
        self.initial = {}
        self.last = {}
        self.lost = {}

    def flow(self, tag: int, initial: int, lost: int) -> None:
        self.initial[tag] = initial
        self.last[tag] = 0
        self.lost[tag] = lost

    def put(self, port, cycle, tag, offset, klass, length=64, gaps=None) -> int:
        seq = sequence_add(self.initial[tag], offset)
        end = self.injector.cell(port, cycle, tag, seq, length, gaps=gaps)
        # the checker takes cells by the cycle of their last beat
        self.expected.setdefault(tag, []).append((end - 1, port, seq, klass))
        self.last[tag] = max(self.last[tag], offset)
        return end

    def stream(self, port, cycle, tag, items, gap=0, lengths=LENGTHS) -> int:
        for offset, klass in items:
            cycle = self.put(port, cycle, tag, offset, klass, self.random.choice(lengths)) + gap
        return cycle

    def sent(self):
        return {tag: last + 1 for tag, last in self.last.items()}

    def check_model(self, analyzer, board):
        """The model agrees with the classes written down from the specification."""
        for tag, planned in self.expected.items():
            want = [(seq, klass) for _, _, seq, klass in sorted(planned)]
            got = [(verdict.seq, verdict.klass) for verdict in analyzer.verdicts if verdict.flow == tag]
            if got != want:
                first = next((index for index, pair in enumerate(zip(got, want)) if pair[0] != pair[1]),
                             min(len(got), len(want)))
                board.error(f"model classes of flow {tag} differ from the written ones at arrival {first}:"
                            f" model {got[first:first + 3]}, written {want[first:first + 3]}")
            lost = analyzer.stats[tag].lost
            board.expect(lost == self.lost[tag], f"model lost of flow {tag}: {lost}, written {self.lost[tag]}")


@pyuvm.test()
class SequenceCorners(JtgTest):
    """Wrap inside the window, both window edges, late copies of lost cells and misdelivery between back-to-back cells."""

    CYCLE_LIMIT = 60_000
    SEED = 41

    async def scenario(self):
        env = self.env
        ports = env.num_ports
        per_port = env.flows_per_port
        window = env.window
        generator = random.Random(self.SEED)
        await self.wait_init()
        for port in range(ports):
            await self.set_histogram(port, 0, 19 + port % 2)
        await self.set_rx_corr(0, -1234)

        self.injector = Injector(self.bench, env.timebase, per_port, seed=self.SEED)
        script = self.script = Script(self.injector, generator)
        tag_wrap = 5
        tag_jump = per_port + 6
        tag_edge = (ports - 1) * per_port + 17
        tag_home = per_port + 40
        tag_visitor = 41
        tag_split = 60
        tag_lower = per_port + 50
        script.flow(tag_wrap, 0xFFFF_FFF0, 1)
        script.flow(tag_jump, 0xFFFF_FFFC, 8)
        script.flow(tag_edge, 1000, 2 * window + 2)
        script.flow(tag_home, 0, 0)
        script.flow(tag_visitor, 0, 0)
        script.flow(tag_split, 0, 0)
        script.flow(tag_lower, 0, 0)
        for tag in (tag_wrap, tag_jump, tag_edge):
            await self.write_rx_flow(tag, script.initial[tag])

        start = self.cycle + 40
        # reordered and duplicate across the wrap, then offset 2 arrives twice after it was declared lost
        items = [(0, IN_ORDER), (1, IN_ORDER)] + [(offset, IN_ORDER) for offset in range(3, 14)]
        items += [(15, IN_ORDER), (16, IN_ORDER), (17, IN_ORDER), (18, IN_ORDER), (14, REORDERED), (15, DUPLICATE)]
        items += [(offset, IN_ORDER) for offset in range(19, window + 5)]
        items += [(2, BEYOND), (2, BEYOND)]
        end_wrap = script.stream(0, start, tag_wrap, items)

        # a jump across the wrap, then a skip of more than a window
        items = [(0, IN_ORDER), (1, IN_ORDER), (9, IN_ORDER), (3, REORDERED), (6, REORDERED), (9, DUPLICATE),
                 (window + 12, IN_ORDER)]
        end_jump = script.stream(1, start, tag_jump, items)

        # d = -WINDOW is reordered, d = -WINDOW - 1 is beyond, then skips of WINDOW - 1, WINDOW and WINDOW + 1
        items = [(offset, IN_ORDER) for offset in range(4)]
        items += [(offset, IN_ORDER) for offset in range(5, window + 4)] + [(4, REORDERED)]
        items += [(offset, IN_ORDER) for offset in range(window + 5, 2 * window + 5)] + [(window + 4, BEYOND)]
        jump = 2 * window + 5
        items += [(jump + window - 1, IN_ORDER), (jump + 2 * window, IN_ORDER), (jump + 3 * window + 2, IN_ORDER)]
        items += [(0, BEYOND)]
        edge_port = ports - 1
        end_edge = script.stream(edge_port, end_jump if edge_port == 1 else start, tag_edge, items)

        # background on the other ports
        for port in range(2, ports - 1):
            background = port * per_port + 30
            script.flow(background, 0, 0)
            script.stream(port, start, background, [(offset, IN_ORDER) for offset in range(window + 40)], gap=2)

        cycle = max(end_wrap, end_edge, *script.injector.free) + 8
        cycle = self.back_to_back_with_visitor(cycle, tag_home, tag_visitor)
        cycle = self.split_across_ports(cycle + 8, tag_split)
        self.lower_port_first(cycle + 8, tag_lower)
        self.sent = script.sent()

        await self.drain()
        self.replay()
        await self.check_everything()

    def back_to_back_with_visitor(self, start, tag_home, tag_visitor):
        """Port 1 carries back-to-back cells of its own flow with cells of a bank 0 flow between them.

        Port 0 sends the bank 0 flow in the cycles left free, so that flow is back to back across both ports.
        """
        script = self.script
        home = 0
        visitor = 0
        for slot in range(12):
            cycle = start + 2 * slot
            if slot % 4 == 3:
                script.put(1, cycle, tag_visitor, visitor, IN_ORDER)
            else:
                script.put(1, cycle, tag_home, home, IN_ORDER)
                script.put(0, cycle, tag_visitor, visitor, IN_ORDER)
                home += 1
            visitor += 1
        return start + 24

    def split_across_ports(self, t, tag):
        """One bank 0 flow arrives on every port, some of its cells in the same cycle."""
        script = self.script
        put = script.put
        put(0, t, tag, 0, IN_ORDER)
        put(0, t + 2, tag, 1, IN_ORDER)
        put(1, t + 3, tag, 2, IN_ORDER)
        put(0, t + 4, tag, 3, IN_ORDER)
        put(0, t + 6, tag, 6, IN_ORDER)
        put(1, t + 6, tag, 5, REORDERED)
        put(0, t + 8, tag, 7, IN_ORDER)
        put(1, t + 8, tag, 4, REORDERED)
        put(0, t + 10, tag, 9, IN_ORDER)
        put(1, t + 10, tag, 8, REORDERED)
        put(0, t + 12, tag, 10, IN_ORDER)
        put(1, t + 12, tag, 11, IN_ORDER)
        if self.env.num_ports > 2:
            put(0, t + 14, tag, 14, IN_ORDER)
            put(2, t + 14, tag, 13, REORDERED)
            put(3, t + 14, tag, 12, REORDERED)
            put(0, t + 16, tag, 15, IN_ORDER)
            put(2, t + 16, tag, 16, IN_ORDER)
            put(3, t + 16, tag, 17, IN_ORDER)
        return t + 18

    def lower_port_first(self, t, tag):
        """A bank 1 flow misdelivered to port 0 in the cycles its own cells reach port 1."""
        put = self.script.put
        put(1, t, tag, 0, IN_ORDER)
        put(1, t + 2, tag, 2, IN_ORDER)
        put(0, t + 2, tag, 1, IN_ORDER)
        put(1, t + 4, tag, 3, REORDERED)
        put(0, t + 4, tag, 4, IN_ORDER)
        return t + 6

    async def check_everything(self):
        await check_scripted(self)


@pyuvm.test()
class LostSaturates(JtgTest):
    """Skips of 2**31 - 1 sequence numbers drive a flow's lost counter to its ceiling, where it stays."""

    CYCLE_LIMIT = 20_000
    SEED = 43
    INITIAL = 0x9000_0000

    async def saturate(self):
        """Three largest skips on the last port, with the live counters read at the ceiling.

        Returns the port, the saturated flow and a neighbour flow of the same bank. The
        saturated flow then expects the offset HALF + 1, with every bitmap bit but bit 0 clear.
        """
        env = self.env
        board = self.scoreboard
        port = env.num_ports - 1
        tag = port * env.flows_per_port + 3
        neighbour = tag + 1
        await self.wait_init()

        self.injector = Injector(self.bench, env.timebase, env.flows_per_port, seed=self.SEED)
        script = self.script = Script(self.injector, random.Random(self.SEED))
        script.flow(tag, self.INITIAL, SAT32)
        script.flow(neighbour, 0, 0)
        await self.write_rx_flow(tag, self.INITIAL)

        # offsets from the initial sequence, modulo 2**32
        items = [(0, IN_ORDER), (HALF, IN_ORDER), (1, BEYOND), (HALF - 2, REORDERED), (HALF - 2, DUPLICATE),
                 (0, IN_ORDER), (HALF, IN_ORDER)]
        end = script.stream(port, self.cycle + 40, tag, items, gap=3)
        end = script.stream(port, end, neighbour, [(offset, IN_ORDER) for offset in range(4)], gap=1)
        await self.bench.wait_cycle(end + COUNT_LAG)

        reached = env.analyzer.snapshot(self.bench.arrivals(), self.cycle)
        declared = sum(verdict.lost for verdict in reached.verdicts if verdict.flow == tag)
        board.expect(declared > SAT32, f"the model declares {declared} lost cells, short of saturation")
        words = await self.regs.table_read("STATS_LIVE", tag)
        board.expect(words[4] == SAT32, f"lost counter after three largest skips: {words[4]:#010x}")
        board.check_flow_stats(tag, words, reached)
        return port, tag, neighbour

    async def scenario(self):
        port, tag, neighbour = await self.saturate()

        # more loss at the ceiling, and d = -2**31 once more
        items = [(HALF + 6, IN_ORDER), (HALF + 4, REORDERED), (6, IN_ORDER), (HALF + 7, BEYOND), (7, IN_ORDER)]
        self.script.stream(port, self.cycle + 40, tag, items, gap=2)

        await self.drain()
        self.replay()
        await self.check_live(port, tag, neighbour)

    async def check_live(self, port, tag, neighbour):
        """Schedule, model classes, both flows, the port's live counters and ERR."""
        env = self.env
        board = self.scoreboard
        self.injector.check_schedule(board)
        self.script.check_model(env.analyzer, board)
        await check_receive_flows(self, [tag])
        await check_receive_flows(self, [neighbour], {neighbour: 4})
        row = []
        for ident in range(NUM_PORT_COUNTERS):
            value = await self.regs.table_read("PORT_LIVE", NUM_PORT_COUNTERS * port + ident, 2)
            row.append(value[0] | (value[1] << 32))
            board.check_port_counter(port, ident, row[-1], env.analyzer)
        check_every_cell_classified(board, [row])
        await check_errors(self)


@pyuvm.test()
class SnapshotOfSaturatedLost(LostSaturates):
    """A snapshot of a flow whose lost counter is saturated holds the ceiling, and later loss leaves it there."""

    SNAP_LEAD = 300

    async def scenario(self):
        env = self.env
        board = self.scoreboard
        regs = self.regs
        port, tag, neighbour = await self.saturate()

        time = env.timebase.time(self.cycle + self.SNAP_LEAD)
        await regs.write64("SNAP_TIME_LO", time)
        armed = await regs.control("ARM_SNAPSHOT")
        fire = env.timebase.fire_cycle(armed, time)

        # loss at the ceiling just before the snapshot and in its cycle, then a fourth largest skip
        script = self.script
        script.put(port, fire - 4, tag, HALF + 3, IN_ORDER)
        script.put(port, fire, tag, HALF + 6, IN_ORDER)
        items = [(HALF + 4, REORDERED), (HALF + 6, DUPLICATE), (5, IN_ORDER), (HALF + 4, IN_ORDER)]
        script.stream(port, fire + 40, tag, items, gap=2)

        await self.drain()
        await regs.wait_status_clear("SNAP_BUSY")
        self.replay()
        frozen = env.analyzer.snapshot(self.bench.arrivals(), fire)
        board.notes.append(f"snapshot fired in cycle {fire}")
        board.expect(frozen.stats[tag].lost == SAT32 and frozen.stats[tag].cells < env.analyzer.stats[tag].cells,
                     f"model snapshot of flow {tag}: lost {frozen.stats[tag].lost:#x}, cells"
                     f" {frozen.stats[tag].cells} of {env.analyzer.stats[tag].cells}")

        words = await regs.table_read("STATS_SNAP", tag)
        board.expect(words[4] == SAT32, f"snapshot lost counter: {words[4]:#010x}")
        board.check_flow_stats(tag, words, frozen, "snapshot")
        words = await regs.table_read("STATS_SNAP", neighbour)
        board.check_flow_stats(neighbour, words, frozen, "snapshot")
        for ident in range(NUM_PORT_COUNTERS):
            value = await regs.table_read("PORT_SNAP", NUM_PORT_COUNTERS * port + ident, 2)
            board.check_port_counter(port, ident, value[0] | (value[1] << 32), frozen, "snapshot")
        await self.check_histograms("HIST_SNAP", frozen, ports=[port])

        words = await regs.table_read("STATS_LIVE", tag)
        board.expect(words[4] == SAT32, f"live lost counter after the snapshot: {words[4]:#010x}")
        await self.check_live(port, tag, neighbour)
        err = await regs.read("ERR")
        board.expect(err & regs.map.mask("ERR", "SNAP_DONE"), f"ERR {err:#x} without SNAP_DONE")


def classification_rank(cells):
    """Offsets of (port, cycle, tag, length, gaps) cells, numbered per flow in the order the checker takes them."""
    ends = [cycle + beat_count(length) - 1 + (sum(gaps) if gaps else 0) for _, cycle, _, length, gaps in cells]
    offsets = {}
    numbered = [None] * len(cells)
    for index in sorted(range(len(cells)), key=lambda index: (ends[index], cells[index][0])):
        tag = cells[index][2]
        numbered[index] = offsets.get(tag, 0)
        offsets[tag] = numbered[index] + 1
    return numbered


def first_beat_order_differs(cells, tag) -> bool:
    """Whether the flow's cells taken by first beat would come in another order than by last beat."""
    offsets = classification_rank(cells)
    ranked = sorted((cycle, port, offset) for (port, cycle, flow, _, _), offset in zip(cells, offsets) if flow == tag)
    return [offset for *_, offset in ranked] != sorted(offset for *_, offset in ranked)


class SpreadCells(JtgTest):
    """Injected cells whose beats are spread by idle cycles, numbered in the order the checker takes them."""

    CYCLE_LIMIT = 30_000

    def place(self, cells):
        """Injects the cells in cycle order per port, each numbered to arrive in order at its flow."""
        script = self.script
        for tag in {cell[2] for cell in cells}:
            if tag not in script.initial:
                script.flow(tag, 0, 0)
        offsets = classification_rank(cells)
        for (port, cycle, tag, length, gaps), offset in sorted(zip(cells, offsets), key=lambda item: item[0][:2]):
            script.put(port, cycle, tag, offset, IN_ORDER, length, gaps)
        self.sent = script.sent()

    async def begin(self):
        env = self.env
        await self.wait_init()
        for port in range(env.num_ports):
            await self.set_histogram(port, 0, 20)
        self.injector = Injector(self.bench, env.timebase, env.flows_per_port, seed=self.SEED)
        self.script = Script(self.injector, random.Random(self.SEED))

    async def check_live(self):
        await check_scripted(self)


@pyuvm.test()
class SpreadCellsBesideMisdelivery(SpreadCells):
    """Misdelivered 248-byte cells with nine idle cycles before each later beat, between own cells of both banks."""

    SEED = 45
    ROUNDS = 40
    SPREAD_GAP = 9
    HOME_RUN = 9

    async def scenario(self):
        await self.begin()
        per_port = self.env.flows_per_port
        shared = per_port + 9
        bank_one = [shared, per_port + 10, per_port + 11]
        home = [4, 5, 6]

        # port 0 misdelivers one cell in ten, port 1 sends its own bank back to back
        start = self.cycle + 40
        cells = []
        cycle = start
        for _ in range(self.ROUNDS):
            cells.append((0, cycle, shared, 248, [self.SPREAD_GAP] * 7))
            cycle += 8 + 7 * self.SPREAD_GAP
            for index in range(self.HOME_RUN):
                cells.append((0, cycle, home[index % len(home)], 64, None))
                cycle += 2
        cells += [(1, slot, bank_one[(slot - start) // 2 % len(bank_one)], 64, None) for slot in range(start, cycle, 2)]
        self.scoreboard.expect(first_beat_order_differs(cells, shared),
                               "stimulus: the shared flow's first beats come in the order of its last beats")
        self.place(cells)

        await self.drain()
        self.replay()
        await self.check_live()


@pyuvm.test()
class LongCellsOfTheOwnBank(SpreadCells):
    """Own cells of port 0 whose last beat comes 11 to 20 cycles after the first, with misdelivered cells of the same flow."""

    SEED = 47
    # (length, idle cycles before each later beat)
    SPANS = ((256, [0] * 6 + [4]), (256, [0] * 6 + [5]), (128, [3, 3, 3]), (64, [19]))
    OFFSETS = (1, 4, 9, 13)
    TRIAL = 40

    async def scenario(self):
        await self.begin()
        per_port = self.env.flows_per_port
        own = 7
        neighbour = 8
        visitor_home = per_port + 20

        start = self.cycle + 40
        cells = []
        trial = start
        for length, gaps in self.SPANS:
            for offset in self.OFFSETS:
                end = trial + beat_count(length) + sum(gaps)
                cells.append((0, trial, own, length, gaps))
                cells.append((0, end, neighbour, 64, None))
                cells.append((0, end + 2, own, 64, None))
                misdelivered = trial + offset
                slots = [cycle for cycle in range(trial, trial + self.TRIAL, 2)
                         if not misdelivered - 1 <= cycle <= misdelivered + 1]
                cells.append((1, misdelivered, own, 64, None))
                cells += [(1, cycle, visitor_home, 64, None) for cycle in slots]
                trial += self.TRIAL
        self.scoreboard.expect(first_beat_order_differs(cells, own),
                               "stimulus: the own flow's first beats come in the order of its last beats")
        self.place(cells)

        await self.drain()
        self.replay()
        await self.check_live()


@pyuvm.test()
class SnapshotInsideASpreadCell(SpreadCells):
    """A snapshot fires between the first and the last beat of cells with idle cycles between their beats."""

    SEED = 49
    SNAP_LEAD = 300

    async def scenario(self):
        env = self.env
        board = self.scoreboard
        regs = self.regs
        await self.begin()
        per_port = env.flows_per_port
        near = 12
        far = per_port + 12

        time = env.timebase.time(self.cycle + self.SNAP_LEAD)
        await regs.write64("SNAP_TIME_LO", time)
        armed = await regs.control("ARM_SNAPSHOT")
        p = env.timebase.fire_cycle(armed, time)

        # cells ending just before p, in p and after it, some of them begun well before p
        cells = [(0, p - 60, near, 64, None), (0, p - 30, near, 96, None),
                 (0, p - 20, near, 128, [4, 4, 4]), (0, p - 4, near, 256, [2] * 7), (0, p + 18, near, 64, None),
                 (1, p - 40, far, 64, None), (1, p - 30, near, 64, [12]), (1, p - 16, near, 64, [4]),
                 (1, p - 9, far, 96, [4, 3]), (1, p + 1, far, 64, None), (1, p + 4, near, 128, [1, 0, 2])]
        if env.num_ports > 2:
            cells += [(2, p - 7, 2 * per_port + 3, 64, [6]), (3, p - 1, 3 * per_port + 3, 64, [3])]
        self.place(cells)

        await self.drain()
        await regs.wait_status_clear("SNAP_BUSY")
        self.replay()
        arrivals = self.bench.arrivals()
        across = [arrival for arrival in arrivals if arrival.cycle < p <= arrival.last_cycle]
        board.notes.append(f"snapshot fired in cycle {p}, {len(across)} cells across it")
        board.expect(len(across) >= 2, f"stimulus: only {len(across)} cells begin before and end after {p}")
        frozen = env.analyzer.snapshot(arrivals, p)
        for tag in sorted(self.sent):
            board.check_flow_stats(tag, await regs.table_read("STATS_SNAP", tag), frozen, "snapshot")
        values = await read_port_counters(regs, env.num_ports, "PORT_SNAP")
        check_port_counters(board, values, frozen, "snapshot")
        await self.check_histograms("HIST_SNAP", frozen)
        err = await regs.read("ERR")
        board.expect(err & regs.map.mask("ERR", "SNAP_DONE"), f"ERR {err:#x} without SNAP_DONE")
        await self.check_live()
