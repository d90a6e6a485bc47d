"""Checker banks and the misdelivery slow path against a model of the window classification."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

TOPLEVEL = "jtg_checker_harness"
SOURCES = [
    "rtl/jtg_pkg.sv",
    "rtl/jtg_fifo.sv",
    "rtl/jtg_ram_1r1w.sv",
    "rtl/check/jtg_checker_pkg.sv",
    "rtl/check/jtg_checker_queue.sv",
    "rtl/check/jtg_checker_window.sv",
    "rtl/check/jtg_checker_lost.sv",
    "rtl/check/jtg_checker.sv",
    "rtl/check/jtg_slowpath.sv",
    "dv/tests/unit/jtg_checker_harness.sv",
    "formal/jtg_fifo_props.sv",
    "formal/jtg_checker_queue_props.sv",
    "formal/jtg_slowpath_props.sv",
    "formal/jtg_checker_window_props.sv",
    "formal/jtg_checker_window_bind.sv",
]
INCLUDES = ["rtl", "formal"]
PARAMETER_SETS = [
    dict(NUM_PORTS=8, FLOWS_PER_PORT=64, WINDOW=64),
    dict(NUM_PORTS=4, FLOWS_PER_PORT=64, WINDOW=32),
    dict(NUM_PORTS=8, FLOWS_PER_PORT=64, WINDOW=128),
]
TIMEOUT_S = 1200

CLOCK_PS = 2604
MASK32 = (1 << 32) - 1
MERGE_DELAY = 64
TABLE_LIMIT = 256
# The verifier presents a record this many cycles after its arrival cycle,
# the cycle of the last beat, however the beats are spaced.
RECORD_DELAY = 6
# the longest record delay at which an aligned burst of eight ports still
# meets the merge deadline, within the slow path's bound of 16
RECORD_DELAY_MAX = 12
MISDELIVERY_LIMIT = 8
STAGE_PER_PORT = 8
MISDELIVERY_SPAN = 64
# drain after the last record: merge delay plus the largest bank backlog
DRAIN = 400
# a hold in cycle t stops the merge from t + 1, and a record merged in t
# leaves the bank in t + 5
HOLD_LAG = 6

RECORD_FIELDS = (
    ("flow", 16), ("seq", 32), ("length", 9), ("latency", 40), ("latency_valid", 1),
    ("crc_ok", 1), ("stale", 1), ("bit_errors", 11), ("arrival_port", 3),
    ("arrival_cycle", 48), ("misdelivered", 1),
)
UPDATE_FIELDS = (
    ("flow", 16), ("cls", 3), ("lost", 32), ("length", 9), ("latency", 40),
    ("latency_valid", 1), ("bit_errors", 11), ("misdelivered", 1), ("arrival_cycle", 48),
)
RECORD_BITS = sum(width for _, width in RECORD_FIELDS)
UPDATE_BITS = sum(width for _, width in UPDATE_FIELDS)

IN_ORDER, REORDERED, DUPLICATE, BEYOND = 0, 1, 2, 3
# records a bank may drop in one cycle, as one count
OVERRUN_BITS = 4
TABLE_RX_FLOW = 3


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


# --- model -----------------------------------------------------------------

class Window:
    """Receive flow state: next expected sequence and the received bitmap."""

    def __init__(self, width, next_seq=0):
        self.width = width
        self.next = next_seq
        self.bitmap = (1 << width) - 1

    def classify(self, seq):
        """Class and lost count of an arrival, with the state updated."""
        distance = (seq - self.next) & MASK32
        if distance >= 1 << 31:
            distance -= 1 << 32
        full = (1 << self.width) - 1
        if distance >= 0:
            shifted = min(distance + 1, self.width)
            out_bits = self.bitmap >> (self.width - shifted)
            lost = shifted - bin(out_bits).count("1") + max(0, distance + 1 - self.width)
            if distance + 1 >= self.width:
                self.bitmap = 1
            else:
                self.bitmap = ((self.bitmap << (distance + 1)) | 1) & full
            self.next = (seq + 1) & MASK32
            return IN_ORDER, lost
        if distance >= -self.width:
            index = -distance - 1
            if (self.bitmap >> index) & 1:
                return DUPLICATE, 0
            self.bitmap |= 1 << index
            return REORDERED, 0
        return BEYOND, 0


def expected_update(record, cls, lost):
    return {
        "flow": record["flow"], "cls": cls, "lost": lost, "length": record["length"],
        "latency": record["latency"], "latency_valid": record["latency_valid"],
        "bit_errors": record["bit_errors"], "misdelivered": record["misdelivered"],
        "arrival_cycle": record["arrival_cycle"],
    }


class SequenceSource:
    """Sequence numbers of one flow, with the fabric's impairments."""

    def __init__(self, rng, first, width, impaired):
        self.rng = rng
        self.high = first
        self.width = width
        self.impaired = impaired
        self.skipped = []

    def take(self):
        high = self.high
        if not self.impaired:
            self.high = (high + 1) & MASK32
            return high
        width = self.width
        choice = self.rng.random()
        if choice < 0.55:
            seq = high
        elif choice < 0.65:
            gap = self.rng.randint(1, 4)
            self.skipped += [(high + k) & MASK32 for k in range(gap)]
            seq = (high + gap) & MASK32
        elif choice < 0.75 and self.skipped:
            # a held cell, reordered within the window or already lost
            seq = self.skipped.pop(self.rng.randrange(len(self.skipped)))
            return seq
        elif choice < 0.83:
            return (high - 1 - self.rng.randint(0, 3)) & MASK32
        elif choice < 0.88:
            return (high - self.rng.randint(1, width)) & MASK32
        elif choice < 0.93:
            return (high - width - self.rng.randint(1, 40)) & MASK32
        elif choice < 0.98:
            gap = self.rng.randint(width - 4, 3 * width)
            self.skipped += [(high + k) & MASK32 for k in self.rng.sample(range(gap), 2)]
            seq = (high + gap) & MASK32
        else:
            seq = (high + self.rng.randint(1000, 1 << 20)) & MASK32
        self.skipped = self.skipped[-8:]
        self.high = (seq + 1) & MASK32
        return seq


class PlannedSequence:
    """Sequence numbers given in advance."""

    def __init__(self, plan):
        self.plan = iter(plan)

    def take(self):
        return next(self.plan)


# --- traffic -----------------------------------------------------------------

class Cell:
    def __init__(self, port, first, length, bank, local, idle=0):
        self.port = port
        self.first = first
        self.length = length
        self.beats = (length + 31) // 32
        self.last = first + self.beats - 1 + idle
        self.bank = bank
        self.local = local
        self.record = None


class PortTimeline:
    """Back-to-back cells of one port and its misdelivery history."""

    def __init__(self, port, start):
        self.port = port
        self.free = start
        self.history = collections.deque(maxlen=MISDELIVERY_SPAN - 1)

    def may_misdeliver(self):
        return sum(self.history) < MISDELIVERY_LIMIT

    def add(self, cells, length, bank, local, gap=0, idle=0):
        """A cell after gap idle cycles, with idle cycles between its own beats."""
        cell = Cell(self.port, self.free + gap, length, bank, local, idle)
        self.free = cell.last + 1
        self.history.append(bank != self.port)
        cells.append(cell)
        return cell


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        params = dut.params_o.value.to_unsigned()
        self.ports = params & 0xFF
        self.flows = (params >> 8) & 0xFFFF
        self.window = params >> 24
        self.cycle = 0
        self.emissions = collections.defaultdict(list)
        self.records = [[] for _ in range(self.ports)]
        self.updates = [[] for _ in range(self.ports)]
        self.slow_overruns = [0] * self.ports
        self.own_overruns = [0] * self.ports
        self.late_merges = [0] * self.ports
        self.initial = [dict() for _ in range(self.ports)]
        self.next_id = 1
        self.last_emission = 0
        self.table_queue = collections.deque()
        self.table_busy = None
        self.table_latencies = []
        self.held = collections.defaultdict(int)
        self.update_cycles = [[] for _ in range(self.ports)]

    async def start(self):
        dut = self.dut
        dut.reset_ni.value = 0
        dut.record_valid_i.value = 0
        dut.record_i.value = 0
        dut.table_valid_i.value = 0
        dut.table_bank_i.value = 0
        dut.table_id_i.value = TABLE_RX_FLOW
        dut.table_write_i.value = 0
        dut.table_index_i.value = 0
        dut.table_next_i.value = 0
        dut.update_hold_i.value = 0
        Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.reset_ni.value = 1
        await FallingEdge(dut.clk_i)
        self.cycle = dut.cycle_o.value.to_unsigned()
        while not dut.init_done_o.value:
            await self.step()

    # one cycle: inputs of the current cycle, outputs registered in it
    async def step(self):
        dut = self.dut
        valid = 0
        data = 0
        for port, record in self.emissions.pop(self.cycle, ()):
            valid |= 1 << port
            data |= pack(RECORD_FIELDS, record) << (port * RECORD_BITS)
        dut.record_valid_i.value = valid
        if valid:
            dut.record_i.value = data
        dut.update_hold_i.value = self.held.get(self.cycle, 0)
        self.drive_table()

        updates = dut.update_valid_o.value.to_unsigned()
        if updates:
            word = dut.update_o.value.to_unsigned()
            for bank in range(self.ports):
                if (updates >> bank) & 1:
                    self.updates[bank].append(
                        unpack(UPDATE_FIELDS, word >> (bank * UPDATE_BITS)))
                    self.update_cycles[bank].append(self.cycle)
        for counts, signal, width in ((self.slow_overruns, dut.slow_overrun_o, OVERRUN_BITS),
                                      (self.own_overruns, dut.own_overrun_o, OVERRUN_BITS),
                                      (self.late_merges, dut.late_merge_o, 1)):
            events = signal.value.to_unsigned()
            for bank in range(self.ports):
                counts[bank] += (events >> (bank * width)) & ((1 << width) - 1)
        await FallingEdge(dut.clk_i)
        self.cycle += 1

    async def run_until(self, cycle):
        while self.cycle < cycle:
            await self.step()

    async def drain(self):
        await self.run_until(self.last_emission + DRAIN)
        while self.table_queue or self.table_busy:
            await self.step()
        assert self.dut.cycle_o.value.to_unsigned() == self.cycle

    def hold(self, bank, first, cycles):
        """Raises the statistics hold of a bank for cycles from first on."""
        for cycle in range(first, first + cycles):
            self.held[cycle] |= 1 << bank

    # table operations, one at a time
    def table(self, bank, write, index, next_seq=0, result=None):
        self.table_queue.append((bank, write, index, next_seq, result))

    def drive_table(self):
        dut = self.dut
        dut.table_valid_i.value = 0
        if self.table_busy is not None:
            issued, result = self.table_busy
            if self.cycle > issued + 1 and dut.table_done_o.value:
                self.table_latencies.append(self.cycle - issued)
                assert not dut.table_error_o.value
                if result is not None:
                    data = dut.table_data_o.value.to_unsigned()
                    result.append((self.cycle, data & MASK32, data >> 32))
                self.table_busy = None
            else:
                assert self.cycle - issued <= TABLE_LIMIT, "table operation took too long"
                return
        if self.table_queue:
            bank, write, index, next_seq, result = self.table_queue.popleft()
            dut.table_valid_i.value = 1
            dut.table_bank_i.value = bank
            dut.table_write_i.value = int(write)
            dut.table_index_i.value = bank * self.flows + index
            dut.table_next_i.value = next_seq
            self.table_busy = (self.cycle, result)

    async def set_flows(self, starts):
        """Writes next sequences, {(bank, local): next}, before any traffic."""
        for (bank, local), next_seq in starts.items():
            self.table(bank, True, local, next_seq)
            self.initial[bank][local] = next_seq
        while self.table_queue or self.table_busy:
            await self.step()

    # records
    def send(self, cells, sources, delay=RECORD_DELAY):
        """Sequences in arrival order, then one record a cell at its verifier time."""
        assert delay <= 16
        for cell in sorted(cells, key=lambda c: (c.last, c.port)):
            assert cell.first > self.cycle + 2, "cells must be built ahead of time"
            source = sources[(cell.bank, cell.local)]
            record = {
                "flow": cell.bank * self.flows + cell.local,
                "seq": source.take(),
                "length": cell.length,
                "latency": self.next_id,
                "latency_valid": self.rng.getrandbits(1),
                "crc_ok": self.rng.getrandbits(1),
                "stale": 0,
                "bit_errors": self.rng.getrandbits(9),
                "arrival_port": cell.port,
                "arrival_cycle": cell.last,
                "misdelivered": int(cell.bank != cell.port),
            }
            self.next_id += 1
            emission = cell.last + delay
            self.emissions[emission].append((cell.port, record))
            self.last_emission = max(self.last_emission, emission)
            self.records[cell.bank].append(record)
            cell.record = record

    def sources(self, cells, impaired):
        sources = {}
        for cell in cells:
            key = (cell.bank, cell.local)
            if key not in sources:
                first = self.initial[cell.bank].get(cell.local, 0)
                sources[key] = SequenceSource(self.rng, first, self.window, impaired)
        return sources

    # checks
    def expected(self, bank, order=None):
        """Model updates of a bank in arrival order, or in the order given."""
        records = self.records[bank]
        if order is None:
            order = sorted(records, key=lambda r: (r["arrival_cycle"], r["arrival_port"]))
        windows = {}
        result = []
        for record in order:
            local = record["flow"] % self.flows
            if local not in windows:
                windows[local] = Window(self.window, self.initial[bank].get(local, 0))
            cls, lost = windows[local].classify(record["seq"])
            result.append(expected_update(record, cls, lost))
        return result

    def check_exact(self):
        """Within the misdelivery limit: every record classified in arrival order."""
        for bank in range(self.ports):
            assert self.slow_overruns[bank] == 0, f"bank {bank}: slow path overrun"
            assert self.own_overruns[bank] == 0, f"bank {bank}: delay buffer overrun"
            assert self.late_merges[bank] == 0, f"bank {bank}: late merge"
            expected = self.expected(bank)
            observed = self.updates[bank]
            assert len(observed) == len(expected), (bank, len(observed), len(expected))
            for index, (seen, wanted) in enumerate(zip(observed, expected)):
                assert seen == wanted, (bank, index, seen, wanted)

    def flow_states(self, bank, local):
        """Every state a flow passes through, in arrival order."""
        window = Window(self.window, self.initial[bank].get(local, 0))
        states = {(window.next, window.bitmap)}
        for record in sorted(self.records[bank], key=lambda r: (r["arrival_cycle"], r["arrival_port"])):
            if record["flow"] % self.flows == local:
                window.classify(record["seq"])
                states.add((window.next, window.bitmap))
        return states

    def check_reads(self, reads):
        for bank, local, result in reads:
            assert len(result) == 1
            _, next_seq, bitmap = result[0]
            assert (next_seq, bitmap) in self.flow_states(bank, local), (bank, local)

    def class_counts(self):
        counts = collections.Counter()
        for bank in range(self.ports):
            for update in self.updates[bank]:
                counts[update["cls"]] += 1
                counts["lost"] += update["lost"]
        return counts


def line_rate_cells(bench, start, cycles, pick, offsets=None):
    """64-byte cells back to back on every port; pick(timeline, index) -> (bank, local)."""
    cells = []
    for port in range(bench.ports):
        offset = offsets[port] if offsets else 0
        timeline = PortTimeline(port, start + offset)
        index = 0
        while timeline.free + 2 <= start + cycles:
            bank, local = pick(timeline, index)
            timeline.add(cells, 64, bank, local)
            index += 1
    return cells


def random_cells(bench, start, cycles, misdeliver, flows_in_use, rng):
    """Cells of random length and spacing, misdelivered within the limit."""
    cells = []
    for port in range(bench.ports):
        timeline = PortTimeline(port, start)
        while True:
            length = rng.choice((64, 64, 64, 96, 128, 192, 256))
            gap = 0 if rng.random() < 0.8 else rng.randint(1, 6)
            idle = 0 if rng.random() < 0.85 else rng.choice((1, 4, 12, 30))
            if timeline.free + gap + idle + (length + 31) // 32 > start + cycles:
                break
            bank = port
            if bench.ports > 1 and timeline.may_misdeliver() and rng.random() < misdeliver:
                bank = rng.choice([b for b in range(bench.ports) if b != port])
            local = rng.randrange(flows_in_use)
            timeline.add(cells, length, bank, local, gap, idle)
    return cells


def check_applied_or_dropped(bench, bank):
    """Beyond the limit: each record applied once or counted as an overrun; returns (late, overruns)."""
    by_id = {r["latency"]: r for r in bench.records[bank]}
    observed = bench.updates[bank]
    ids = [u["latency"] for u in observed]
    assert len(ids) == len(set(ids)), f"bank {bank}: a record applied twice"
    overruns = bench.slow_overruns[bank] + bench.own_overruns[bank]
    assert len(observed) + overruns == len(by_id), (bank, len(observed), overruns, len(by_id))

    # late merges are the records applied after a later one
    order = [by_id[i] for i in ids]
    latest = None
    late = 0
    for record in order:
        key = (record["arrival_cycle"], record["arrival_port"])
        if latest is not None and key < latest:
            late += 1
        else:
            latest = key
    assert late == bench.late_merges[bank], (bank, late, bench.late_merges[bank])

    # classification in the order the bank applied them
    expected = bench.expected(bank, order)
    for index, (seen, wanted) in enumerate(zip(observed, expected)):
        assert seen == wanted, (bank, index, seen, wanted)
    return late, overruns


async def begin(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


# --- tests -----------------------------------------------------------------

@cocotb.test()
async def test_sweep_and_table(dut):
    """The sweep leaves next 0 and a full bitmap; writes and reads of the receive flow table."""
    bench = await begin(dut, 11)
    full = (1 << bench.window) - 1
    results = []
    for bank in range(bench.ports):
        for local in (0, bench.flows - 1, bench.rng.randrange(bench.flows)):
            bench.table(bank, False, local, result=results)
    await bench.drain()
    assert len(results) == 3 * bench.ports
    for _, next_seq, bitmap in results:
        assert next_seq == 0 and bitmap == full, (next_seq, hex(bitmap))

    # a write sets next and every bit, and leaves its neighbours alone
    results.clear()
    bench.table(1, True, 5, 0xDEADBEEF)
    bench.table(1, False, 5, result=results)
    bench.table(1, False, 6, result=results)
    await bench.drain()
    assert [(n, b) for _, n, b in results] == [(0xDEADBEEF, full), (0, full)]
    assert max(bench.table_latencies) <= 8


@cocotb.test()
async def test_classes_directed(dut):
    """Each class, lost counts, a wrap inside the window and a late copy of a lost cell."""
    bench = await begin(dut, 12)
    width = bench.window
    near_wrap = (MASK32 - 4) & MASK32
    await bench.set_flows({(0, 3): 100, (1, 7): near_wrap})
    plans = {
        (0, 3): [100, 102, 101, 101, 104, 100 + width + 10, 103, 100 + width + 9,
                 100 + width + 12, 99, 100 + 3 * width, 100 + 2 * width + 1, 100 + 2 * width],
        (1, 7): [(near_wrap + k) & MASK32 for k in (0, 1, 3, 5, 2, 4, 4, 6, 7, 9, 8)],
    }
    cells = []
    start = bench.cycle + 20
    for (bank, local), plan in plans.items():
        timeline = PortTimeline(bank, start)
        for seq in plan:
            timeline.add(cells, 64, bank, local, gap=1)
    bench.send(cells, {key: PlannedSequence(plan) for key, plan in plans.items()})
    await bench.drain()
    bench.check_exact()

    # 103 is skipped, declared lost by the jump and beyond the window when it
    # comes; the last two sit just inside and just outside the window
    classes = [u["cls"] for u in bench.updates[0]]
    assert classes == [IN_ORDER, IN_ORDER, REORDERED, DUPLICATE, IN_ORDER, IN_ORDER, BEYOND,
                       REORDERED, IN_ORDER, BEYOND, IN_ORDER, REORDERED, BEYOND]
    assert bench.updates[0][5]["lost"] == 1 + 6
    assert bench.updates[0][10]["lost"] == 2 * width - 15
    wrapped = [u["cls"] for u in bench.updates[1]]
    assert wrapped == [IN_ORDER, IN_ORDER, IN_ORDER, IN_ORDER, REORDERED, REORDERED,
                       DUPLICATE, IN_ORDER, IN_ORDER, IN_ORDER, REORDERED]


@cocotb.test()
async def test_random_within_limit(dut):
    """Random lengths, gaps, impairments and misdelivery up to the limit, in arrival order."""
    bench = await begin(dut, 13)
    rng = bench.rng
    flows_in_use = 6
    starts = {}
    for bank in range(bench.ports):
        for local in range(flows_in_use):
            starts[(bank, local)] = rng.choice(
                (0, rng.getrandbits(32), (MASK32 - rng.randint(0, bench.window)) & MASK32))
    await bench.set_flows(starts)
    start = bench.cycle + 20
    cells = random_cells(bench, start, 5000, 0.3, flows_in_use, rng)
    bench.send(cells, bench.sources(cells, impaired=True))

    # reads of busy flows during the traffic see a state the flow passes through
    await bench.run_until(start + 300)
    reads = []
    for _ in range(30):
        reads.append((rng.randrange(bench.ports), rng.randrange(flows_in_use), []))
        bench.table(reads[-1][0], False, reads[-1][1], result=reads[-1][2])
        await bench.run_until(bench.cycle + 150)
    await bench.drain()
    bench.check_exact()
    bench.check_reads(reads)

    counts = bench.class_counts()
    for cls in (IN_ORDER, REORDERED, DUPLICATE, BEYOND):
        assert counts[cls] > 0, counts
    assert counts["lost"] > 0
    assert max(bench.table_latencies) <= TABLE_LIMIT
    dut._log.info("classes %s, table latency max %d", dict(counts), max(bench.table_latencies))


@cocotb.test()
async def test_misdelivered_between(dut):
    """A misdelivered cell between back-to-back cells of one flow, other ports misdelivering hard."""
    bench = await begin(dut, 14)
    ports = bench.ports
    start = bench.cycle + 20
    target = 5

    def pick(timeline, index):
        port = timeline.port
        if port == 0:
            return 0, target
        phase = index % MISDELIVERY_SPAN
        if port == 1:
            # odd cycles, between the own cells of port 0
            return (0, target) if phase < MISDELIVERY_LIMIT else (1, index % 8)
        window_start = (port * 7) % (MISDELIVERY_SPAN - MISDELIVERY_LIMIT)
        if window_start <= phase < window_start + MISDELIVERY_LIMIT:
            return 0, 8 + (index + port) % 8
        return port, index % 8

    offsets = [0, 1] + [0] * (ports - 2)
    cells = line_rate_cells(bench, start, 1600, pick, offsets)
    bench.send(cells, bench.sources(cells, impaired=False))
    await bench.drain()
    bench.check_exact()
    flow = [u for u in bench.updates[0] if u["flow"] == target]
    assert len(flow) > 100
    assert all(u["cls"] == IN_ORDER and u["lost"] == 0 for u in flow)
    assert sum(u["misdelivered"] for u in flow) >= 8 * (1600 // 128)


@cocotb.test()
async def test_moves_far_apart(dut):
    """Two misdelivered cells of a port more than half the order-cycle range apart."""
    bench = await begin(dut, 19)
    start = bench.cycle + 20
    gap = 1400
    cells = []

    # port 1 is idle in between, port 2 keeps sending its own cells
    quiet = PortTimeline(1, start)
    quiet.add(cells, 64, 0, 9)
    quiet.add(cells, 64, 0, 9, gap=gap)
    busy = PortTimeline(2, start + 1)
    busy.add(cells, 64, 3, 5)
    while busy.free < start + gap:
        busy.add(cells, 64, 2, 4, gap=6)
    busy.add(cells, 64, 3, 5, gap=1)
    own = PortTimeline(0, start + 2)
    for _ in range(4):
        own.add(cells, 64, 0, 9, gap=3)
    bench.send(cells, bench.sources(cells, impaired=False))
    await bench.drain()
    bench.check_exact()
    assert [u["cls"] for u in bench.updates[0]] == [IN_ORDER] * 6
    assert [u["misdelivered"] for u in bench.updates[3]] == [1, 1]


@cocotb.test()
async def test_idle_cycles_inside_cells(dut):
    """Cells spread over many cycles among short cells of other ports, classified by their last beat."""
    bench = await begin(dut, 21)
    start = bench.cycle + 20
    cells = []

    # Port 0 sends 248-byte cells of bank 1 with 9 idle cycles before every
    # beat after the first, each followed by nine 64-byte cells of its own
    # bank. Port 1 sends 64-byte cells of bank 1 back to back.
    spread = PortTimeline(0, start)
    while spread.free < start + 2000:
        spread.add(cells, 248, 1, 3, idle=7 * 9)
        for index in range(9):
            spread.add(cells, 64, 0, index % 4)
    steady = PortTimeline(1, start)
    while steady.free < start + 2000:
        steady.add(cells, 64, 1, 3)

    # own cells whose last beat is more than 11 cycles after the first, each
    # followed at once by another cell, beside misdelivered cells of a third port
    for port in range(2, bench.ports):
        timeline = PortTimeline(port, start)
        index = 0
        while timeline.free < start + 2000:
            if port == 3:
                timeline.add(cells, 64, 2 if index % 10 == 0 else 3, 2, gap=1)
            else:
                timeline.add(cells, 256, port, 1, idle=4)
                timeline.add(cells, 64, port, 1, idle=19)
                timeline.add(cells, 64, port, 1)
            index += 1
    bench.send(cells, bench.sources(cells, impaired=False))
    await bench.drain()
    bench.check_exact()

    # the classification order differs from the order of first beats
    bank_cells = sorted((c for c in cells if c.bank == 1), key=lambda c: (c.last, c.port))
    firsts = [(c.first, c.port) for c in bank_cells]
    assert firsts != sorted(firsts)
    assert all(u["cls"] == IN_ORDER and u["lost"] == 0 for u in bench.updates[1])
    assert sum(u["misdelivered"] for u in bench.updates[1]) > 15
    assert sum(u["misdelivered"] for u in bench.updates[2]) > 15


async def aligned_burst(dut, seed, distinct_banks):
    bench = await begin(dut, seed)
    ports = bench.ports
    start = bench.cycle + 20

    def pick(timeline, index):
        port = timeline.port
        burst = index % MISDELIVERY_SPAN < MISDELIVERY_LIMIT
        if distinct_banks:
            return ((port + 1) % ports if burst else port), index % 8
        if port == 0:
            return 0, index % 8
        return (0, 8 + (index + port) % 16) if burst else (port, index % 8)

    cells = line_rate_cells(bench, start, 1200, pick)
    bench.send(cells, bench.sources(cells, impaired=True), delay=RECORD_DELAY_MAX)

    # table reads of the busiest bank meet its backlog
    reads = []
    for when in range(start + 60, start + 1200, 97):
        await bench.run_until(when)
        reads.append((0, 8 + len(reads) % 16, []))
        bench.table(0, False, reads[-1][1], result=reads[-1][2])
    await bench.drain()
    bench.check_exact()
    bench.check_reads(reads)
    dut._log.info("table latency max %d", max(bench.table_latencies))
    misdelivered = sum(r["misdelivered"] for bank in bench.records for r in bank)
    expected = (ports - (0 if distinct_banks else 1)) * MISDELIVERY_LIMIT * -(-600 // 64)
    assert misdelivered == expected, (misdelivered, expected)


@cocotb.test()
async def test_aligned_burst_one_bank(dut):
    """Every other port sends eight misdelivered cells to bank 0 in 16 cycles, at line rate."""
    await aligned_burst(dut, 15, distinct_banks=False)


@cocotb.test()
async def test_aligned_burst_all_ports(dut):
    """Every port sends eight misdelivered cells at once, each to the next bank."""
    await aligned_burst(dut, 16, distinct_banks=True)


@cocotb.test()
async def test_over_limit(dut):
    """Misdelivery far over the limit: overruns and late merges, each record counted once."""
    bench = await begin(dut, 17)
    rng = bench.rng
    ports = bench.ports
    start = bench.cycle + 20
    share = 0.5 if ports == 8 else 0.9

    def pick(timeline, index):
        port = timeline.port
        if rng.random() < share:
            return rng.choice([b for b in range(ports) if b != port]), rng.randrange(4)
        return port, rng.randrange(4)

    cells = line_rate_cells(bench, start, 1500, pick)
    bench.send(cells, bench.sources(cells, impaired=True))
    await bench.drain()

    total_late = 0
    total_overruns = 0
    for bank in range(ports):
        late, overruns = check_applied_or_dropped(bench, bank)
        total_late += late
        total_overruns += overruns
    dut._log.info("late merges %d, overruns %d", total_late, total_overruns)
    assert total_overruns > 0
    # four ports stage at most 32 records, which all move well inside the
    # merge delay, so only eight ports can make a record late
    if ports * STAGE_PER_PORT > MERGE_DELAY - 8:
        assert total_late > 0


@cocotb.test()
async def test_overrun_every_record(dut):
    """Every other port misdelivers to bank 0 at line rate: each dropped record is counted."""
    bench = await begin(dut, 18)
    rng = bench.rng
    start = bench.cycle + 20

    def pick(timeline, index):
        return 0, rng.randrange(4)

    cells = line_rate_cells(bench, start, 2000, pick)
    bench.send(cells, bench.sources(cells, impaired=False))
    await bench.drain()

    late, overruns = check_applied_or_dropped(bench, 0)
    dut._log.info("bank 0: %d records, %d overruns, %d late merges",
                  len(bench.records[0]), overruns, late)
    assert bench.slow_overruns[0] > 255, bench.slow_overruns[0]
    for bank in range(1, bench.ports):
        assert not bench.records[bank] and not bench.updates[bank]


@cocotb.test()
async def test_statistics_hold(dut):
    """Bank 0 overloaded and held at times: nothing leaves while held, every record applied or counted."""
    bench = await begin(dut, 20)
    rng = bench.rng
    start = bench.cycle + 20
    traffic = 2400

    def pick(timeline, index):
        return 0, rng.randrange(4)

    cells = line_rate_cells(bench, start, traffic, pick)
    bench.send(cells, bench.sources(cells, impaired=True))

    # short holds as the statistics queue gives them, and one long enough to
    # fill the delay buffer
    cycle = start + 150
    while cycle < start + traffic:
        length = rng.choice((1, 2, 3, 5, 9, 17))
        bench.hold(0, cycle, length)
        cycle += length + rng.randint(1, 40)
    long_hold = start + traffic // 2
    bench.hold(0, long_hold, 300)

    # table operations of the held bank take the free slots at once
    reads = []
    for when in (long_hold + 20, long_hold + 150):
        await bench.run_until(when)
        reads.append(len(bench.table_latencies))
        bench.table(0, False, 1)
    await bench.drain()

    for first in reads:
        assert bench.table_latencies[first] <= 8, bench.table_latencies
    held_out = [cycle for cycle in bench.update_cycles[0] if bench.held.get(cycle - HOLD_LAG, 0) & 1]
    assert not held_out, f"updates left bank 0 in cycles {held_out[:5]}, held {HOLD_LAG} cycles before"
    late, overruns = check_applied_or_dropped(bench, 0)
    dut._log.info("bank 0: %d records, %d updates, %d overruns (%d of the delay buffer), %d late merges",
                  len(bench.records[0]), len(bench.updates[0]), overruns, bench.own_overruns[0], late)
    assert bench.own_overruns[0] > 0, "the long hold did not fill the delay buffer"

    # the bank released a record in the cycle after every short hold ended
    resumed = set(bench.update_cycles[0])
    ends = [cycle for cycle in range(start + 200, start + traffic - 200)
            if bench.held.get(cycle - 1, 0) & 1 and not bench.held.get(cycle, 0) & 1]
    assert ends and all(cycle + HOLD_LAG in resumed for cycle in ends), \
        [cycle for cycle in ends if cycle + HOLD_LAG not in resumed][:5]
