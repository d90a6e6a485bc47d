"""Statistics bank (jtg_stats) against a Python model of the counters and the snapshot."""

import copy
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

TOPLEVEL = "jtg_stats"
SOURCES = [
    "rtl/jtg_pkg.sv",
    "rtl/stats/jtg_stats_pkg.sv",
    "rtl/jtg_ram_1r1w.sv",
    "rtl/check/jtg_checker_queue.sv",
    "rtl/stats/jtg_stats_intake.sv",
    "rtl/stats/jtg_stats_flow.sv",
    "rtl/stats/jtg_stats_hist.sv",
    "rtl/stats/jtg_stats_ports.sv",
    "rtl/stats/jtg_stats.sv",
]
INCLUDES = ["rtl"]
PARAMETER_SETS = [
    dict(PORT=1, NUM_PORTS=2, FLOWS_PER_PORT=64),
    dict(PORT=3, NUM_PORTS=4, FLOWS_PER_PORT=512),
]
TIMEOUT_S = 900

CLOCK_PS = 2604
INIT_CYCLES = 1024
SWEEP_LIMIT = 4096
TABLE_LIMIT = 256
# The longest run of back-to-back updates that the bank budget allows, at most
# 15 W / 16 + 50 in any W cycles, and the idle cycles that must follow it.
RUN_ON = 800
RUN_OFF = 54
# a wipe step in every 16-cycle frame, and the last step's way through the pipeline
CLEAR_FRAME = 16
CLEAR_TAIL = 6
# The checker bank registers the hold and stops its merge a cycle later, and
# a record merged then arrives here five cycles after that.
HOLD_LAG = 6
DISPLACED_HOLD = 58

MASK32 = (1 << 32) - 1
MASK40 = (1 << 40) - 1
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1

# packed layouts, most significant field first
UPDATE_FIELDS = (("flow", 16), ("cls", 3), ("lost", 32), ("length", 9), ("latency", 40),
                 ("latency_valid", 1), ("bit_errors", 11), ("misdelivered", 1), ("arrival", 48))
TX_FIELDS = (("cell", 1), ("length", 9), ("dropped", 1), ("credit_overflow", 1))
RX_FIELDS = (("cell", 1), ("header", 1), ("framing", 1), ("crc", 1), ("stale", 1),
             ("misdelivered", 1), ("arrival", 48))
BANK_FIELDS = (("overrun", 4), ("late_merge", 1))
TIME_FIELDS = (("epoch", 8), ("now", 64), ("cycle", 48))
EVENT_FIELDS = (("start", 1), ("stop", 1), ("apply", 1), ("snapshot", 1))
REQUEST_FIELDS = (("valid", 1), ("table", 4), ("write", 1), ("index", 16), ("data", 512))

IN_ORDER, REORDERED, DUPLICATE, BEYOND, NO_CLASS = 0, 1, 2, 3, 7
TABLE_LIVE, TABLE_SNAP, TABLE_HIST_SNAP, TABLE_PORT_LIVE, TABLE_HIST_LIVE, TABLE_PORT_SNAP = 4, 5, 7, 8, 9, 10

# port counter ids
TX_CELLS, TX_BYTES, RX_IN_ORDER = 0, 1, 2
HEADER_ERROR, FRAMING_ERROR, CRC_ERROR, STALE_EPOCH = 6, 7, 8, 9
OVERRUN, LATE_MERGE, MISDELIVERED, CREDIT_OVERFLOW, TX_DROPPED, RX_CELLS = 10, 11, 12, 13, 14, 15

FLOW_INIT = (0, 0, 0, 0, 0, 0, 0, 0, MASK40, 0, 0)
FLOW_NAMES = ("cells", "bytes", "lost", "duplicated", "reordered", "beyond", "misdelivered",
              "bit_errors", "latency_min", "latency_max", "latency_sum")


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def saturate32(value):
    return min(value, MASK32)


def flow_from_words(words):
    return (words[0] | (words[1] & 0xFFFF) << 32, words[2] | (words[3] & 0xFFFF) << 32,
            words[4], words[5], words[6], words[7], words[8], words[9],
            words[10] | (words[11] & 0xFF) << 32, words[12] | (words[13] & 0xFF) << 32,
            words[14] | words[15] << 32)


class Counters:
    """One copy of every counter of the bank."""

    def __init__(self, flows):
        self.flows = [FLOW_INIT] * flows
        self.hist = [0] * 64
        self.ports = [0] * 16

    def update(self, update, hist_bin):
        cells, size, lost, dup, reord, beyond, misdel, errors, low, high, total = \
            self.flows[update["local"]]
        cls = update["cls"]
        cells = (cells + 1) & MASK48
        size = (size + update["length"]) & MASK48
        lost = saturate32(lost + update["lost"])
        dup = saturate32(dup + (cls == DUPLICATE))
        reord = saturate32(reord + (cls == REORDERED))
        beyond = saturate32(beyond + (cls == BEYOND))
        misdel = saturate32(misdel + update["misdelivered"])
        errors = saturate32(errors + update["bit_errors"])
        if update["latency_valid"]:
            latency = update["latency"]
            low = min(low, latency)
            high = max(high, latency)
            total = (total + latency) & MASK64
            self.hist[hist_bin] = saturate32(self.hist[hist_bin] + 1)
        self.flows[update["local"]] = (cells, size, lost, dup, reord, beyond, misdel, errors,
                                       low, high, total)
        if cls in (IN_ORDER, REORDERED, DUPLICATE, BEYOND):
            self.count(RX_IN_ORDER + cls)

    def count(self, counter, amount=1):
        self.ports[counter] = (self.ports[counter] + amount) & MASK64

    def transmit(self, event):
        if event["cell"]:
            self.count(TX_CELLS)
            self.count(TX_BYTES, event["length"])
        if event["dropped"]:
            self.count(TX_DROPPED)
        if event["credit_overflow"]:
            self.count(CREDIT_OVERFLOW)

    def receive(self, event):
        for name, counter in (("cell", RX_CELLS), ("header", HEADER_ERROR), ("framing", FRAMING_ERROR),
                              ("crc", CRC_ERROR), ("stale", STALE_EPOCH),
                              ("misdelivered", MISDELIVERED)):
            if event[name]:
                self.count(counter)

    def bank(self, event):
        self.count(OVERRUN, event["overrun"])
        if event["late_merge"]:
            self.count(LATE_MERGE)


class Bench:
    """Drives one cycle at a time and keeps the live and snapshot models in step."""

    def __init__(self, dut):
        self.dut = dut
        self.port = int(dut.PORT.value)
        self.flows = int(dut.FLOWS_PER_PORT.value)
        self.cycle = 0
        self.hist_base = 0
        self.hist_shift = 0
        self.live = Counters(self.flows)
        self.snap = Counters(self.flows)
        self.boundary = None
        self.busy = False
        self.busy_lengths = []
        self.refusals_expected = 0
        self.refusals_seen = 0
        self.traffic = None
        self.forced = {}
        self.last_arrival = 0
        self.last_rx_arrival = 0
        self.recent_flows = [0]
        self.history = {}
        self.updates = {}
        self.request = None
        self.response = None
        self.snapshot_request = False
        self.clear_request = False
        self.clear_at = None
        self.clear_busy = False
        self.clear_refusals_expected = 0
        self.clear_refusals_seen = 0
        self.holds = {}
        self.hold_rises = 0
        self.busy_log = None
        self.done_seen = 0

    async def reset(self, hist_base=0, hist_shift=0):
        dut = self.dut
        self.hist_base = hist_base
        self.hist_shift = hist_shift
        dut.rst_ni.value = 0
        dut.time_i.value = 0
        dut.events_i.value = 0
        dut.update_valid_i.value = 0
        dut.update_i.value = 0
        dut.bank_event_i.value = 0
        dut.tx_event_i.value = 0
        dut.rx_event_i.value = 0
        dut.hist_base_i.value = hist_base
        dut.hist_shift_i.value = hist_shift
        dut.clear_i.value = 0
        dut.snap_others_busy_i.value = 0
        dut.clear_others_busy_i.value = 0
        self.clear_refused = dut.clear_refused_o
        dut.table_req_i.value = 0
        # no rising edge before the inputs above are in place
        Clock(dut.clk_i, CLOCK_PS, unit="ps").start(start_high=False)
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.cycle = 0

    def hist_bin(self, latency):
        if latency < self.hist_base:
            return 0
        return min(63, (latency - self.hist_base) >> self.hist_shift)

    # stimulus of one cycle
    def random_latency(self):
        width = 1 << self.hist_shift
        pick = random.random()
        if pick < 0.05:
            return random.choice((0, MASK40, MASK40 - 1))
        if pick < 0.15:
            return max(0, self.hist_base - random.randint(1, 3))
        edge = self.hist_base + random.randint(0, 66) * width + random.choice((-1, 0, 1))
        return min(max(edge, 0), MASK40)

    def random_update(self):
        mode = self.traffic.get("flows", "mixed")
        if mode == "single":
            local = 0
        elif mode == "listed":
            local = random.choice(self.traffic["locals"])
        elif mode == "mixed" and random.random() < 0.35:
            local = random.choice(self.recent_flows)
        else:
            local = random.randrange(self.flows)
        self.recent_flows = ([local] + self.recent_flows)[:4]
        arrival = max(self.last_arrival, self.cycle - random.randint(4, 150))
        lost = 0
        if random.random() < 0.1:
            lost = random.choice((random.randint(1, 40), (1 << 31) + random.getrandbits(30), MASK32))
        return dict(local=local, cls=random.choice((IN_ORDER, IN_ORDER, REORDERED, DUPLICATE, BEYOND, NO_CLASS)),
                    lost=lost, length=random.randrange(64, 257, 4), latency=self.random_latency(),
                    latency_valid=int(random.random() < 0.85), bit_errors=random.choice((0, 0, 1, 511)),
                    misdelivered=int(random.random() < 0.1), arrival=arrival)

    def stimulus(self):
        update = tx = rx = bank = None
        if self.traffic:
            runs = self.traffic.get("runs")
            if runs is not None:
                first, on, off = runs
                busy = (self.cycle - first) % (on + off) < on
            else:
                busy = random.random() < self.traffic.get("duty", 0.5)
            if self.traffic.get("held") and self.holds.get(self.cycle - HOLD_LAG, False):
                busy = False
            if busy:
                update = self.random_update()
            if random.random() < self.traffic.get("events", 0.3):
                tx = dict(cell=int(random.random() < 0.8), length=random.randrange(64, 257, 4),
                          dropped=int(random.random() < 0.2), credit_overflow=int(random.random() < 0.1))
                rx = dict(cell=int(random.random() < 0.8), header=int(random.random() < 0.1),
                          framing=int(random.random() < 0.1), crc=int(random.random() < 0.1),
                          stale=int(random.random() < 0.1), misdelivered=int(random.random() < 0.1),
                          arrival=max(self.last_rx_arrival, self.cycle - random.randint(1, 40)))
                # a bank can drop a record from every port in one cycle
                overrun = random.choice((1, 1, 2, 9)) if random.random() < 0.2 else 0
                bank = dict(overrun=overrun, late_merge=int(random.random() < 0.2))
        if self.cycle in self.forced:
            update = self.forced.pop(self.cycle)
        return update, tx, rx, bank

    async def step(self):
        dut = self.dut
        cycle = self.cycle
        update, tx, rx, bank = self.stimulus()

        # the snapshot copy of the models is taken before the events of cycle p
        snapshot = self.snapshot_request
        self.snapshot_request = False
        dut.clear_others_busy_i.value = int(self.clear_busy)
        if snapshot:
            if self.busy or self.clear_busy:
                self.refusals_expected += 1
            else:
                self.busy = True
                self.boundary = cycle
                self.snap = copy.deepcopy(self.live)

        def inside(event_cycle, strict=True):
            if self.boundary is None:
                return False
            return event_cycle < self.boundary if strict else event_cycle <= self.boundary

        if update is not None:
            assert update["arrival"] < cycle and update["arrival"] >= self.last_arrival
            self.last_arrival = update["arrival"]
            hist_bin = self.hist_bin(update["latency"])
            self.live.update(update, hist_bin)
            if inside(update["arrival"]):
                self.snap.update(update, hist_bin)
            self.history.setdefault(update["local"], []).append(self.live.flows[update["local"]])
            self.updates.setdefault(update["local"], []).append((cycle, update))
            dut.update_valid_i.value = 1
            dut.update_i.value = pack(UPDATE_FIELDS, dict(update, flow=self.port * self.flows + update["local"]))
        else:
            dut.update_valid_i.value = 0
        if tx is not None:
            self.live.transmit(tx)
            if inside(cycle, strict=False):
                self.snap.transmit(tx)
        dut.tx_event_i.value = pack(TX_FIELDS, tx or {})
        if rx is not None:
            self.last_rx_arrival = rx["arrival"]
            self.live.receive(rx)
            if inside(rx["arrival"]):
                self.snap.receive(rx)
        dut.rx_event_i.value = pack(RX_FIELDS, rx or {})
        if bank is not None:
            self.live.bank(bank)
            if inside(cycle):
                self.snap.bank(bank)
        dut.bank_event_i.value = pack(BANK_FIELDS, bank or {})

        # a clear is refused while a snapshot is busy, from its firing cycle on
        if self.clear_at == cycle:
            self.clear_request = True
            self.clear_at = None
        dut.clear_i.value = int(self.clear_request)
        if self.clear_request:
            self.clear_request = False
            if self.busy:
                self.clear_refusals_expected += 1
            else:
                self.live = Counters(self.flows)
                self.history = {}
        dut.events_i.value = pack(EVENT_FIELDS, dict(snapshot=int(snapshot)))
        dut.time_i.value = pack(TIME_FIELDS, dict(cycle=cycle, now=cycle * 170666))
        if self.request is not None:
            table, index, write = self.request
            dut.table_req_i.value = pack(REQUEST_FIELDS, dict(valid=1, table=table, index=index, write=write))
            self.request = None
        else:
            dut.table_req_i.value = 0

        # SNAP_BUSY of this cycle, with the firing of this cycle in it
        if self.busy_log is not None:
            await ReadOnly()
            self.busy_log.append((cycle, snapshot, int(dut.snap_busy_o.value), self.busy))

        await FallingEdge(dut.clk_i)
        self.cycle += 1

        # outputs of the new cycle
        if int(dut.snap_done_o.value):
            assert self.busy, f"done without a snapshot in cycle {self.cycle}"
            self.done_seen += 1
            self.busy = False
            self.busy_lengths.append(self.cycle - self.boundary)
            assert self.cycle - self.boundary <= SWEEP_LIMIT, self.cycle - self.boundary
            self.boundary = None
        if int(dut.snap_refused_o.value):
            self.refusals_seen += 1
        if int(self.clear_refused.value):
            self.clear_refusals_seen += 1
        self.clear_busy = bool(int(dut.clear_busy_o.value))
        hold = bool(int(dut.update_hold_o.value))
        if hold and not self.holds.get(self.cycle - 1, False):
            self.hold_rises += 1
        self.holds[self.cycle] = hold
        response = dut.table_rsp_o.value.to_unsigned()
        if response >> 513:
            self.response = response

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def table(self, table, index, write=False):
        self.request = (table, index, int(write))
        self.response = None
        start = self.cycle
        while self.response is None:
            await self.step()
            assert self.cycle - start <= TABLE_LIMIT, f"table {table} index {index} took too long"
        error = (self.response >> 512) & 1
        data = self.response & ((1 << 512) - 1)
        return error, [(data >> (32 * word)) & MASK32 for word in range(16)]

    async def read_flow(self, table, local):
        error, words = await self.table(table, local)
        assert not error
        return flow_from_words(words)

    async def read_tables(self, snapshot):
        """Every flow, bin and port counter of one side of the bank."""
        flow_table, hist_table, port_table = ((TABLE_SNAP, TABLE_HIST_SNAP, TABLE_PORT_SNAP) if snapshot
                                              else (TABLE_LIVE, TABLE_HIST_LIVE, TABLE_PORT_LIVE))
        flows = [await self.read_flow(flow_table, local) for local in range(self.flows)]
        hist = []
        for index in range(64):
            error, words = await self.table(hist_table, index)
            assert not error
            hist.append(words[0])
        ports = []
        for index in range(16):
            error, words = await self.table(port_table, index)
            assert not error
            ports.append(words[0] | words[1] << 32)
        return flows, hist, ports

    def compare(self, expected, actual, what):
        flows, hist, ports = actual
        for local in range(self.flows):
            if flows[local] != expected.flows[local]:
                fields = {name: (got, want) for name, got, want in
                          zip(FLOW_NAMES, flows[local], expected.flows[local]) if got != want}
                raise AssertionError(f"{what} flow {local}: {fields}")
        for index in range(64):
            assert hist[index] == expected.hist[index], f"{what} bin {index}: {hist[index]} {expected.hist[index]}"
        for index in range(16):
            assert ports[index] == expected.ports[index], \
                f"{what} port counter {index}: {ports[index]} {expected.ports[index]}"

    async def drain(self):
        self.traffic = None
        await self.run(16)

    async def snapshot(self):
        self.snapshot_request = True
        await self.step()

    async def wait_snapshot(self):
        while self.busy:
            await self.step()


async def start(dut, hist_base=1000, hist_shift=4):
    bench = Bench(dut)
    await bench.reset(hist_base, hist_shift)
    await bench.run(INIT_CYCLES)
    return bench


@cocotb.test()
async def test_init(dut):
    """Every table reads its initial value after the sweep, and a write is refused."""
    bench = await start(dut)
    bench.compare(Counters(bench.flows), await bench.read_tables(False), "live")
    bench.compare(Counters(bench.flows), await bench.read_tables(True), "snapshot")
    error, _ = await bench.table(TABLE_LIVE, 0, write=True)
    assert error


@cocotb.test()
async def test_live(dut):
    """Random updates with back-to-back flows, live reads during and after the traffic."""
    bench = await start(dut, hist_base=5000, hist_shift=3)
    bench.traffic = dict(duty=0.8, events=0.4)
    for _ in range(40):
        await bench.run(random.randint(20, 80))
        local = random.choice(bench.recent_flows)
        got = await bench.read_flow(TABLE_LIVE, local)
        # a read falls between two updates of the flow, never inside one
        assert got in [FLOW_INIT] + bench.history.get(local, []), f"flow {local} read {got}"
    await bench.drain()
    bench.compare(bench.live, await bench.read_tables(False), "live")


@cocotb.test()
async def test_snapshot(dut):
    """Snapshots at random points, one inside a run of updates of one flow, one refused."""
    bench = await start(dut, hist_base=200, hist_shift=0)
    bench.traffic = dict(duty=0.7, events=0.5)
    for round_index in range(4):
        await bench.run(random.randint(200, 900))
        if round_index == 1:
            # back-to-back updates of one flow whose arrivals cross the boundary
            p = bench.cycle + 3
            local = random.randrange(bench.flows)
            arrival = max(bench.last_arrival, p - 8)
            for offset, arrival_offset in enumerate((0, 1, 2, 7, 8, 9, 10)):
                update = bench.random_update()
                update.update(local=local, arrival=arrival + arrival_offset, latency_valid=1)
                bench.forced[p - 3 + offset] = update
            await bench.run(3)
        await bench.snapshot()
        if round_index == 2:
            # the copy takes at least a sub-bank's rows, so this one is refused
            await bench.run(random.randint(1, 12))
            await bench.snapshot()
        await bench.wait_snapshot()
        bench.compare(bench.snap, await bench.read_tables(True), f"snapshot {round_index}")
    assert bench.refusals_seen == bench.refusals_expected == 1
    dut._log.info("copy lengths %s", bench.busy_lengths)


@cocotb.test()
async def test_full_load(dut):
    """Sweep length at one update in 16 cycles idle, spread and on a single flow."""
    bench = await start(dut, hist_base=0, hist_shift=8)
    for flows in ("spread", "single"):
        bench.traffic = dict(duty=15 / 16, events=0.5, flows=flows)
        await bench.run(600)
        await bench.snapshot()
        await bench.wait_snapshot()
        dut._log.info("%s flows: copy took %d cycles", flows, bench.busy_lengths[-1])
        assert bench.busy_lengths[-1] <= SWEEP_LIMIT
        bench.compare(bench.snap, await bench.read_tables(True), f"snapshot with {flows} flows")
    await bench.drain()
    bench.compare(bench.live, await bench.read_tables(False), "live")


@cocotb.test()
async def test_quiet_snapshot(dut):
    """Without traffic the copy ends after the settling bound."""
    bench = await start(dut, hist_base=1 << 20, hist_shift=45)
    bench.traffic = dict(duty=0.5, events=0.5)
    await bench.run(500)
    await bench.drain()
    await bench.snapshot()
    await bench.wait_snapshot()
    bench.compare(bench.snap, await bench.read_tables(True), "quiet snapshot")


@cocotb.test()
async def test_clear(dut):
    """A clear wipes every live counter and leaves the snapshot."""
    bench = await start(dut, hist_base=3000, hist_shift=5)
    bench.traffic = dict(duty=0.6, events=0.5)
    await bench.run(800)
    await bench.snapshot()
    await bench.wait_snapshot()
    await bench.drain()
    bench.clear_request = True
    await bench.step()
    while bench.clear_busy:
        await bench.step()
    bench.compare(Counters(bench.flows), await bench.read_tables(False), "cleared")
    bench.compare(bench.snap, await bench.read_tables(True), "snapshot after clear")
    bench.traffic = dict(duty=0.6, events=0.5)
    await bench.run(600)
    await bench.drain()
    bench.compare(bench.live, await bench.read_tables(False), "live after clear")


@cocotb.test()
async def test_clear_during_snapshot(dut):
    """A clear in every cycle from the snapshot's firing to the end of its copy is refused, a later one is taken."""
    bench = await start(dut, hist_base=2000, hist_shift=6)
    locals_used = sorted({0, 1, 2, 3, bench.flows // 2 + 1, bench.flows - 1})
    offset = 0
    longest = 0
    while offset <= longest + 1:
        bench.traffic = dict(duty=0.6, events=0.5, flows="listed", locals=locals_used)
        await bench.run(random.randint(30, 90))
        p = bench.cycle
        bench.clear_at = p + offset
        refused = bench.clear_refusals_expected
        await bench.snapshot()
        while bench.busy:
            await bench.step()
            assert bench.cycle - p <= SWEEP_LIMIT
        longest = max(longest, bench.busy_lengths[-1])

        # a clear after the copy is taken with the traffic stopped, so the model can follow it
        if bench.clear_at is not None:
            await bench.drain()
            while bench.clear_at is not None:
                await bench.step()
            await bench.step()
            while bench.clear_busy:
                await bench.step()
            assert bench.clear_refusals_expected == refused
        else:
            assert bench.clear_refusals_expected == refused + 1, offset
        assert bench.clear_refusals_seen == bench.clear_refusals_expected, offset

        for local in locals_used:
            got = await bench.read_flow(TABLE_SNAP, local)
            assert got == bench.snap.flows[local], (offset, local, got, bench.snap.flows[local])
        offset += 1
    dut._log.info("clears at offsets 0 to %d, longest copy %d cycles", offset - 1, longest)
    bench.compare(bench.snap, await bench.read_tables(True), "last snapshot")
    await bench.drain()
    bench.compare(bench.live, await bench.read_tables(False), "live")


@cocotb.test()
async def test_snapshot_during_clear(dut):
    """A snapshot while CLEAR_BUSY is set is refused and leaves the last copy, one after the clear is taken."""
    bench = await start(dut, hist_base=1500, hist_shift=4)
    bench.traffic = dict(duty=0.6, events=0.5)
    await bench.run(700)
    await bench.snapshot()
    await bench.wait_snapshot()
    await bench.drain()
    bench.clear_request = True
    await bench.step()
    assert bench.clear_busy

    # snapshots in the first cycle of the clear and then every 97 cycles of it
    fired = 0
    while bench.clear_busy:
        fired += 1
        await bench.snapshot()
        assert not bench.busy, f"a snapshot was taken with a clear in progress in cycle {bench.cycle - 1}"
        for _ in range(97):
            if not bench.clear_busy:
                break
            await bench.step()
    assert bench.refusals_seen == bench.refusals_expected == fired
    bench.compare(bench.snap, await bench.read_tables(True), "snapshot after refusals")

    # the first snapshot after the clear is taken
    bench.traffic = dict(duty=0.6, events=0.5)
    await bench.run(300)
    await bench.snapshot()
    assert bench.busy
    await bench.wait_snapshot()
    await bench.drain()
    assert bench.refusals_seen == bench.refusals_expected == fired
    bench.compare(bench.snap, await bench.read_tables(True), "snapshot after the clear")
    bench.compare(bench.live, await bench.read_tables(False), "live after the clear")


@cocotb.test()
async def test_refused_snapshot_not_busy(dut):
    """A snapshot refused during a clear never shows as busy, not even in its firing cycle, and refuses no clear."""
    bench = await start(dut, hist_base=800, hist_shift=3)
    bench.traffic = dict(duty=0.6, events=0.5)
    await bench.run(600)
    await bench.snapshot()
    await bench.wait_snapshot()
    await bench.drain()
    done = bench.done_seen
    bench.busy_log = []

    # a clear in cycle b and a snapshot firing in b + delay while it runs,
    # delay 2 being the same CONTROL write
    for delay in (1, 2, 3, 7, 40):
        bench.clear_request = True
        await bench.step()
        await bench.run(delay - 1)
        assert bench.clear_busy
        await bench.snapshot()
        while bench.clear_busy:
            await bench.step()
        await bench.run(4)

    # a second clear in the firing cycle of a refused snapshot is taken
    bench.clear_request = True
    await bench.step()
    await bench.run(20)
    bench.clear_request = True
    await bench.snapshot()
    assert bench.clear_busy
    while bench.clear_busy:
        await bench.step()
    await bench.run(4)

    fired = [(cycle, busy) for cycle, snapshot, busy, _ in bench.busy_log if snapshot]
    assert len(fired) == 6
    assert all(busy == 0 for _, busy in fired), fired
    assert all(busy == model for _, _, busy, model in bench.busy_log)
    assert bench.refusals_seen == bench.refusals_expected == 6
    assert bench.clear_refusals_seen == bench.clear_refusals_expected == 0
    assert bench.done_seen == done
    bench.compare(Counters(bench.flows), await bench.read_tables(False), "cleared")

    # an accepted snapshot is busy from its firing cycle, and a clear then is refused
    bench.busy_log = []
    bench.clear_request = True
    await bench.snapshot()
    assert bench.busy_log[-1][1:3] == (True, 1)
    assert bench.clear_refusals_expected == 1
    await bench.wait_snapshot()
    await bench.step()
    bench.busy_log = None
    assert bench.clear_refusals_seen == 1
    assert bench.done_seen == done + 1
    bench.compare(bench.snap, await bench.read_tables(True), "snapshot after the clears")


@cocotb.test()
async def test_snapshot_during_init(dut):
    """A snapshot firing 50 cycles after reset, in the initialization, is taken and holds the initial values."""
    bench = Bench(dut)
    await bench.reset(hist_base=100, hist_shift=2)
    await bench.run(50)
    bench.busy_log = []
    await bench.snapshot()
    assert bench.busy_log[-1][1:3] == (True, 1)
    bench.busy_log = None
    await bench.wait_snapshot()
    assert bench.refusals_seen == 0 and bench.done_seen == 1
    await bench.run(max(0, INIT_CYCLES - bench.cycle))
    bench.compare(Counters(bench.flows), await bench.read_tables(True), "snapshot in the initialization")

    # the next snapshot under traffic is exact as well
    bench.traffic = dict(duty=0.6, events=0.5)
    await bench.run(400)
    await bench.snapshot()
    await bench.wait_snapshot()
    await bench.drain()
    assert bench.done_seen == 2
    bench.compare(bench.snap, await bench.read_tables(True), "snapshot after the initialization")


@cocotb.test()
async def test_saturated_sub_bank(dut):
    """Runs of updates on one sub-bank as long as the budget allows: live reads within 256 cycles, the copy within 4,096."""
    bench = await start(dut, hist_base=0, hist_shift=8)
    sub_bank = [local for local in range(bench.flows) if local % 4 == 1]
    first = bench.cycle + 100
    period = RUN_ON + RUN_OFF
    bench.traffic = dict(events=0.3, flows="listed", locals=sub_bank, runs=(first, RUN_ON, RUN_OFF))
    await bench.run(120)

    # live reads of the saturated sub-bank back to back, a snapshot in the second run
    p = None
    latencies = []
    while bench.cycle < first + 3 * period:
        if p is None and bench.cycle >= first + period + 20:
            p = bench.cycle
            await bench.snapshot()
        local = random.choice(sub_bank)
        start_cycle = bench.cycle
        got = await bench.read_flow(TABLE_LIVE, local)
        latencies.append(bench.cycle - start_cycle)
        assert got in [FLOW_INIT] + bench.history.get(local, []), f"flow {local} read {got}"
        assert not bench.busy or bench.cycle - p <= SWEEP_LIMIT, bench.cycle - p
    while bench.busy:
        await bench.step()
        assert bench.cycle - p <= SWEEP_LIMIT, bench.cycle - p
    dut._log.info("%d reads, longest %d cycles, copy %d cycles",
                  len(latencies), max(latencies), bench.busy_lengths[-1])
    assert max(latencies) <= TABLE_LIMIT
    assert bench.hold_rises == 0, "the hold rose within the bank budget"
    bench.compare(bench.snap, await bench.read_tables(True), "snapshot")
    await bench.drain()
    bench.compare(bench.live, await bench.read_tables(False), "live")


@cocotb.test()
async def test_clear_under_load(dut):
    """A clear inside runs of updates as long as the budget allows takes a wipe step every frame, each flow once."""
    bench = await start(dut, hist_base=0, hist_shift=8)
    first = bench.cycle + 20
    bench.traffic = dict(events=0.3, flows="spread", runs=(first, RUN_ON, RUN_OFF))
    await bench.run(120)
    bench.updates = {}
    await bench.run(150)
    clear_cycle = bench.cycle
    bench.clear_request = True
    await bench.step()
    assert bench.clear_busy
    while bench.clear_busy:
        await bench.step()
    took = bench.cycle - clear_cycle
    limit = CLEAR_FRAME * bench.flows + CLEAR_TAIL
    dut._log.info("clear took %d cycles under load, limit %d", took, limit)
    assert took <= limit, took
    clear_end = bench.cycle
    await bench.run(RUN_ON + RUN_OFF)
    await bench.drain()

    # Each flow holds the updates from its wipe on. The queue and the pipeline
    # hold an update for at most 80 cycles, so every earlier one was wiped.
    wiped = 0
    for local in range(bench.flows):
        updates = bench.updates.get(local, [])
        got = await bench.read_flow(TABLE_LIVE, local)
        first_kept = len(updates) - got[0]
        earliest = sum(1 for cycle, _ in updates if cycle < clear_cycle - 80)
        latest = sum(1 for cycle, _ in updates if cycle < clear_end)
        assert earliest <= first_kept <= latest, (local, first_kept, earliest, latest)
        wiped += first_kept - earliest
        model = Counters(1)
        for _, update in updates[first_kept:]:
            model.update(dict(update, local=0), 0)
        assert got == model.flows[0], (local, got, model.flows[0])
    dut._log.info("%d updates applied before their flow was wiped", wiped)


@cocotb.test()
async def test_hold_fills_and_drains(dut):
    """Updates in every cycle the hold allows, with a reserved slot claimed in every frame: no update is lost."""
    bench = await start(dut, hist_base=0, hist_shift=8)
    sub_bank = [local for local in range(bench.flows) if local % 4 == 2]
    bench.traffic = dict(duty=1.0, events=0.3, flows="listed", locals=sub_bank, held=True)

    # Reads of the busy sub-bank wait for a reserved slot, so each frame
    # claims one and the queue grows by an entry a frame.
    first_hold = None
    snapshot_at = None
    while bench.cycle < (first_hold or 1 << 30) + 1200:
        local = random.choice(sub_bank)
        got = await bench.read_flow(TABLE_LIVE, local)
        assert got in [FLOW_INIT] + bench.history.get(local, []), f"flow {local} read {got}"
        if first_hold is None and bench.hold_rises:
            first_hold = min(cycle for cycle, hold in bench.holds.items() if hold)
            dut._log.info("hold first raised in cycle %d", first_hold)
        if first_hold is not None and snapshot_at is None and bench.cycle > first_hold + 200:
            snapshot_at = bench.cycle
            await bench.snapshot()
        assert bench.cycle < 16 * (DISPLACED_HOLD + 20) + 4000, "the hold never rose"
    held = sum(1 for cycle, hold in bench.holds.items() if hold and cycle >= first_hold)
    dut._log.info("hold raised %d times, %d cycles held after the first", bench.hold_rises, held)
    assert bench.hold_rises > 1

    # without traffic the queue empties and the hold falls
    bench.traffic = None
    await bench.wait_snapshot()
    await bench.run(100)
    assert not bench.holds[bench.cycle], "the hold stays up without updates"
    bench.compare(bench.snap, await bench.read_tables(True), "snapshot")
    bench.compare(bench.live, await bench.read_tables(False), "live")
