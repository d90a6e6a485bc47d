import random
from collections import Counter

from dv.model.cell import (
    BEAT_BYTES, CHECK_BYTE, HEADER_BYTES, MASK32, MASK64, MAX_BEATS, TIME_BYTE, crc16_ccitt_false, crc32,
    encode_cell, header_check_ok, to_beats,
)
from dv.model.fabric import MISDELIVERY_SPAN, Delivery
from dv.model.receive import (
    FRAMING_ERROR, HEADER_ERROR, LATE_MERGE, NUM_PORT_COUNTERS, OVERRUN, RX_BEYOND, RX_CELLS, RX_DUPLICATE,
    RX_IN_ORDER, RX_REORDERED,
)

FULL_KEEP = (1 << BEAT_BYTES) - 1
# time units of one cycle at the reset increment
CYCLE_UNITS = 170_667
RECEIVE_ERRORS = ("HEADER", "FRAMING", "CRC", "STALE")

# damage to an injected cell
FLIP_HEADER = "flip_header"
FLIP_PAYLOAD = "flip_payload"
FLIP_TRAILER = "flip_trailer"
FLIP_STAMP = "flip_stamp"
STALE = "stale"
TRUNCATE = "truncate"
BAD_KEEP = "bad_keep"
OVERLONG = "overlong"
BAD_LENGTH = "bad_length"
BAD_TAG = "bad_tag"


def flip_bit(data: bytes, low: int, high: int, generator) -> bytes:
    """Inverts one bit chosen in bytes low to high - 1."""
    cell = bytearray(data)
    bit = generator.randrange(8 * low, 8 * high)
    cell[bit // 8] ^= 1 << (bit % 8)
    return bytes(cell)


def damaged_beats(cell: bytes, damage, generator):
    length = len(cell)
    if FLIP_HEADER in damage:
        cell = flip_bit(cell, 0, CHECK_BYTE, generator)
    if FLIP_PAYLOAD in damage:
        cell = flip_bit(cell, HEADER_BYTES, length - 4, generator)
    if FLIP_TRAILER in damage:
        cell = flip_bit(cell, length - 4, length, generator)
    if FLIP_STAMP in damage:
        cell = flip_bit(cell, TIME_BYTE, HEADER_BYTES, generator)
    beats = to_beats(cell)
    if TRUNCATE in damage and len(beats) > 1:
        beats = beats[:-1]
        beats[-1] = (beats[-1][0], beats[-1][1], True)
    if BAD_KEEP in damage:
        tdata, tkeep, tlast = beats[-1]
        beats[-1] = (tdata, tkeep >> 1 if tkeep != 1 else FULL_KEEP, tlast)
    if OVERLONG in damage:
        tdata, _, _ = beats[-1]
        beats[-1] = (tdata, FULL_KEEP, False)
        while len(beats) < MAX_BEATS + 2:
            beats.append((0, FULL_KEEP, False))
        beats[-1] = (0, FULL_KEEP, True)
    return beats


class Injector:
    """Builds cells from the cell format and places each on a receiver in a chosen cycle.

    Cells of one port must be planned in cycle order and must not overlap. Every cell is
    stamped with the time base model, so its latency is the given number of time units.
    A given epoch replaces that of the first-beat cycle in the epoch field.
    """

    def __init__(self, bench, timebase, flows_per_port: int, seed: int = 1):
        self.bench = bench
        self.timebase = timebase
        self.flows_per_port = flows_per_port
        self.random = random.Random(seed)
        self.free = [0] * bench.num_ports
        self.planned = []

    def cell(self, port: int, cycle: int, tag: int, seq: int, length: int = 64, latency: int = None,
             damage=(), channel: int = 0, epoch: int = None, gaps=None) -> int:
        """Queues one cell whose first beat is presented in cycle; returns the cycle after its last beat.

        gaps gives the idle cycles before each beat after the first, one number for every such beat
        or a list of them.
        """
        if cycle < self.free[port]:
            raise ValueError(f"port {port}: a cell in cycle {cycle} overlaps the one before it")
        if self.bench.cycle is not None and cycle <= self.bench.cycle + 1:
            raise ValueError(f"port {port}: cycle {cycle} is planned too late (now {self.bench.cycle})")
        if latency is None:
            latency = self.random.randint(4 * CYCLE_UNITS, 40 * CYCLE_UNITS)
        stamp = (self.timebase.time(cycle) - latency) & MASK64
        epoch = self.timebase.epoch(cycle) if epoch is None else epoch & 0xFF
        if STALE in damage:
            epoch = (epoch - 4 - self.random.randint(0, 200)) & 0xFF
        if BAD_TAG in damage:
            tag = self.bench.num_ports * self.flows_per_port + self.random.randint(0, 7)
        cell = encode_cell(tag, length, seq, channel, epoch, stamp)
        if BAD_LENGTH in damage:
            # a good header check over a length no cell may carry
            cell = with_length_field(cell, length + 2)
        beats = damaged_beats(cell, damage, self.random)
        bank = tag // self.flows_per_port
        if isinstance(gaps, int):
            gaps = [gaps] * (len(beats) - 1)
        gaps = tuple(gaps) if gaps is not None else (0,) * (len(beats) - 1)
        if len(gaps) != len(beats) - 1:
            raise ValueError(f"port {port}: {len(gaps)} gaps for a cell of {len(beats)} beats")
        self.bench.rx_queues[port].append(Delivery(port, cycle, beats, tag, seq, tuple(damage), bank, gaps=gaps))
        last = cycle + len(beats) - 1 + sum(gaps)
        self.free[port] = last + 1
        # the framer closes an overlong cell at its eighth beat, so only its start is checked
        self.planned.append((port, cycle, tag, seq, tuple(damage), None if OVERLONG in damage else last))
        return self.free[port]

    def check_schedule(self, scoreboard) -> None:
        """Every planned cell started and ended in its cycles, so the receiver held tready high."""
        seen = {(arrival.port, arrival.cycle) for arrival in self.bench.arrivals()}
        seen |= {(arrival.port, arrival.cycle, arrival.last_cycle) for arrival in self.bench.arrivals()}
        late = [(port, cycle) for port, cycle, *_, last in self.planned
                if ((port, cycle) if last is None else (port, cycle, last)) not in seen]
        for port, cycle in late[:5]:
            scoreboard.error(f"port {port}: the cell planned for cycle {cycle} did not start or end as planned")
        if late:
            scoreboard.error(f"{len(late)} of {len(self.planned)} injected cells were not accepted when presented")


def with_length_field(cell: bytes, length: int) -> bytes:
    """The cell with another length field, header check and trailer recomputed."""
    raw = bytearray(cell)
    raw[2:4] = length.to_bytes(2, "little")
    raw[CHECK_BYTE:CHECK_BYTE + 2] = crc16_ccitt_false(bytes(raw[:CHECK_BYTE])).to_bytes(2, "little")
    end = len(raw) - 4
    raw[end:] = crc32(bytes(raw[:end])).to_bytes(4, "little")
    return bytes(raw)


def echo_credits(bench, delay: int = 8) -> None:
    """Returns one credit per transmitted cell and forwards no cell to the receivers."""
    bench.fabric = None

    def returned(record):
        channel = record["data"][8] & 7
        bench.credit.add(record["last"] + delay, record["port"], channel, 1)

    bench.tx.listeners.append(returned)


def misdelivery_peaks(arrivals, num_ports: int, flows_per_port: int):
    """Largest count of misdelivered cells in any run of MISDELIVERY_SPAN cells, per port."""
    peaks = []
    for port in range(num_ports):
        marks = []
        for arrival in sorted((item for item in arrivals if item.port == port), key=lambda item: item.cycle):
            first = arrival.beats[0][0].to_bytes(BEAT_BYTES, "little")
            tag = int.from_bytes(first[0:2], "little")
            good = header_check_ok(first) and tag < num_ports * flows_per_port
            marks.append(int(good and tag // flows_per_port != port))
        peak = 0
        total = 0
        for index, mark in enumerate(marks):
            total += mark
            if index >= MISDELIVERY_SPAN:
                total -= marks[index - MISDELIVERY_SPAN]
            peak = max(peak, total)
        peaks.append(peak)
    return peaks


async def read_rx_flow(regs, tag: int):
    return await regs.table_read("RX_FLOW", tag, 5)


def check_sequence_state(scoreboard, tag: int, words, analyzer, window: int) -> None:
    state = analyzer.sequence[tag]
    mask = (1 << window) - 1
    bitmap = 0
    for index in range(4):
        bitmap |= words[1 + index] << (32 * index)
    if words[0] != state.next:
        scoreboard.error(f"receive flow {tag}: next {words[0]:#010x}, model {state.next:#010x}")
    if bitmap & mask != state.bitmap & mask:
        scoreboard.error(f"receive flow {tag}: bitmap {bitmap & mask:#x}, model {state.bitmap & mask:#x}")


async def check_receive_flows(test, tags, sent=None) -> None:
    """Live statistics and window state of every tag, and the conservation of cells when sent is given."""
    analyzer = test.env.analyzer
    for tag in tags:
        words = await test.regs.table_read("STATS_LIVE", tag)
        test.scoreboard.check_flow_stats(tag, words, analyzer)
        rx_words = await read_rx_flow(test.regs, tag)
        check_sequence_state(test.scoreboard, tag, rx_words, analyzer, test.env.window)
        if sent is not None:
            test.scoreboard.check_conservation(tag, sent.get(tag, 0), analyzer.initial_sequence.get(tag, 0),
                                               words, rx_words, test.env.window)


async def read_port_counters(regs, num_ports: int, table: str = "PORT_LIVE"):
    values = []
    for port in range(num_ports):
        row = []
        for ident in range(NUM_PORT_COUNTERS):
            words = await regs.table_read(table, 16 * port + ident, 2)
            row.append(words[0] | (words[1] << 32))
        values.append(row)
    return values


def check_port_counters(scoreboard, values, analyzer, table: str = "live") -> None:
    for port, row in enumerate(values):
        for ident, value in enumerate(row):
            scoreboard.check_port_counter(port, ident, value, analyzer, table)


def check_every_cell_classified(scoreboard, values) -> None:
    """Received cells equal header and framing errors plus the four classes, summed over ports."""
    received = sum(row[RX_CELLS] for row in values)
    errors = sum(row[HEADER_ERROR] + row[FRAMING_ERROR] for row in values)
    classified = sum(row[RX_IN_ORDER] + row[RX_REORDERED] + row[RX_DUPLICATE] + row[RX_BEYOND] for row in values)
    if received != errors + classified:
        scoreboard.error(f"RX_CELLS {received} != header and framing errors {errors} + classified {classified}")
    for port, row in enumerate(values):
        if row[OVERRUN] or row[LATE_MERGE]:
            scoreboard.error(f"port {port}: OVERRUN {row[OVERRUN]}, LATE_MERGE {row[LATE_MERGE]} within the limit")


async def check_errors(test) -> int:
    """ERR receive bits against the model, and neither late merge nor overrun; returns ERR."""
    regs = test.regs
    err = await regs.read("ERR")
    mask = sum(regs.map.mask("ERR", name) for name in RECEIVE_ERRORS)
    want = test.env.analyzer.errors
    test.scoreboard.expect(err & mask == want, f"ERR receive bits {err & mask:#x}, model {want:#x}")
    late = regs.map.mask("ERR", "LATE_MERGE") | regs.map.mask("ERR", "SLOW_OVERRUN")
    test.scoreboard.expect(not err & late, f"ERR {err:#x}: late merge or overrun within the misdelivery limit")
    return err


def class_counts(analyzer, tags=None) -> Counter:
    counts = Counter()
    for verdict in analyzer.verdicts:
        if tags is not None and verdict.flow not in tags:
            continue
        counts[verdict.kind if verdict.kind != "classified" else verdict.klass] += 1
        if verdict.misdelivered:
            counts["misdelivered"] += 1
        if verdict.kind == "classified" and not verdict.crc_ok:
            counts["crc"] += 1
        if verdict.stale:
            counts["stale"] += 1
        if verdict.lost:
            counts["lost"] += verdict.lost
    return counts


def sequence_add(seq: int, offset: int) -> int:
    return (seq + offset) & MASK32
