from dataclasses import dataclass

from .cell import (
    BEAT_BYTES, MAX_BEATS, MASK32, MASK64, beat_count, decode_header, from_beats,
    header_check_ok, keep_of, payload_bit_errors, trailer_ok,
)
from .timebase import TimeBase, to_signed64

LATENCY_MAX = (1 << 40) - 1
HIST_BINS = 64
SAT32 = MASK32
SAT48 = (1 << 48) - 1
NUM_PORT_COUNTERS = 16
STALE_DISTANCE = 4

# port counter identifiers
TX_CELLS = 0
TX_BYTES = 1
RX_IN_ORDER = 2
RX_REORDERED = 3
RX_DUPLICATE = 4
RX_BEYOND = 5
HEADER_ERROR = 6
FRAMING_ERROR = 7
CRC_ERROR = 8
STALE_EPOCH = 9
OVERRUN = 10
LATE_MERGE = 11
MISDELIVERED = 12
CREDIT_OVERFLOW = 13
TX_DROPPED = 14
RX_CELLS = 15

IN_ORDER = "in_order"
REORDERED = "reordered"
DUPLICATE = "duplicate"
BEYOND = "beyond"
CLASS_COUNTER = {IN_ORDER: RX_IN_ORDER, REORDERED: RX_REORDERED, DUPLICATE: RX_DUPLICATE, BEYOND: RX_BEYOND}

ERR_SNAP_REFUSED = 4
ERR_TABLE = 6
ERR_HEADER = 7
ERR_FRAMING = 8
ERR_CRC = 9
ERR_STALE = 10


@dataclass
class Arrival:
    """A framed cell as the receiver saw it.

    cycle is that of the first beat, which gives the receive time. last_cycle is
    the arrival cycle, that of the beat with tlast, or of the eighth beat of a
    cell cut off there.
    """
    port: int
    cycle: int
    beats: list
    overlong: bool = False
    last_cycle: int = None

    def __post_init__(self):
        # a cell built without its last cycle took its beats back to back
        if self.last_cycle is None:
            self.last_cycle = self.cycle + len(self.beats) - 1


@dataclass
class Verdict:
    port: int
    cycle: int
    kind: str
    flow: int = None
    seq: int = None
    length: int = None
    crc_ok: bool = True
    bit_errors: int = 0
    stale: bool = False
    latency: int = None
    misdelivered: bool = False
    epoch_distance: int = 0
    klass: str = None
    lost: int = 0


@dataclass
class FlowStats:
    cells: int = 0
    bytes: int = 0
    lost: int = 0
    duplicated: int = 0
    reordered: int = 0
    beyond: int = 0
    misdelivered: int = 0
    bit_errors: int = 0
    latency_min: int = LATENCY_MAX
    latency_max: int = 0
    latency_sum: int = 0

    def to_words(self):
        return [
            self.cells & MASK32, self.cells >> 32,
            self.bytes & MASK32, self.bytes >> 32,
            self.lost, self.duplicated, self.reordered, self.beyond,
            self.misdelivered, self.bit_errors,
            self.latency_min & MASK32, self.latency_min >> 32,
            self.latency_max & MASK32, self.latency_max >> 32,
            self.latency_sum & MASK32, self.latency_sum >> 32,
        ]

    @classmethod
    def from_words(cls, words):
        return cls(
            words[0] | ((words[1] & 0xFFFF) << 32), words[2] | ((words[3] & 0xFFFF) << 32),
            words[4], words[5], words[6], words[7], words[8], words[9],
            words[10] | ((words[11] & 0xFF) << 32), words[12] | ((words[13] & 0xFF) << 32),
            words[14] | (words[15] << 32),
        )


@dataclass
class SequenceState:
    next: int = 0
    bitmap: int = -1

    def open_bits(self, window: int) -> int:
        return window - bin(self.bitmap & ((1 << window) - 1)).count("1")


class Framer:
    """Groups accepted beats of one receiver into cells by tlast."""

    def __init__(self, port: int):
        self.port = port
        self.beats = []
        self.first_cycle = None
        self.discarding = False
        self.cells = []

    def beat(self, cycle: int, tdata: int, tkeep: int, tlast: bool) -> None:
        if self.discarding:
            if tlast:
                self.discarding = False
            return
        if not self.beats:
            self.first_cycle = cycle
        self.beats.append((tdata, tkeep, bool(tlast)))
        if tlast:
            self.cells.append(Arrival(self.port, self.first_cycle, self.beats, last_cycle=cycle))
            self.beats = []
        elif len(self.beats) == MAX_BEATS:
            self.cells.append(Arrival(self.port, self.first_cycle, self.beats, overlong=True, last_cycle=cycle))
            self.beats = []
            self.discarding = True


def classification_order(arrival: Arrival):
    return arrival.last_cycle, arrival.port


def framing_ok(arrival: Arrival, length: int) -> bool:
    if arrival.overlong:
        return False
    if length % 4 or not 64 <= length <= 256:
        return False
    if len(arrival.beats) != beat_count(length):
        return False
    return all((tkeep & MASK32) == keep_of(length, index) for index, (_, tkeep, _) in enumerate(arrival.beats))


class Analyzer:
    """Verifier, sequence checkers, flow statistics, histograms and port counters."""

    def __init__(self, num_ports: int, flows_per_port: int, window: int, timebase: TimeBase):
        self.num_ports = num_ports
        self.flows_per_port = flows_per_port
        self.window = window
        self.timebase = timebase
        self.num_flows = num_ports * flows_per_port
        self.rx_corr = [0] * num_ports
        self.hist_base = [0] * num_ports
        self.hist_shift = [0] * num_ports
        self.sequence = [SequenceState() for _ in range(self.num_flows)]
        self.stats = [FlowStats() for _ in range(self.num_flows)]
        self.histogram = [[0] * HIST_BINS for _ in range(num_ports)]
        self.counters = [[0] * NUM_PORT_COUNTERS for _ in range(num_ports)]
        self.errors = 0
        self.verdicts = []
        self.initial_sequence = {}

    def write_rx_flow(self, flow: int, next_seq: int) -> None:
        self.sequence[flow] = SequenceState(next_seq & MASK32, -1)
        self.initial_sequence[flow] = next_seq & MASK32

    def bank_of(self, flow: int) -> int:
        return flow // self.flows_per_port

    # verifier
    def verify(self, arrival: Arrival) -> Verdict:
        first = arrival.beats[0][0].to_bytes(BEAT_BYTES, "little")
        header = decode_header(first)
        verdict = Verdict(arrival.port, arrival.cycle, "classified")
        if not header_check_ok(first) or header.tag >= self.num_flows:
            verdict.kind = "header"
            return verdict
        if not framing_ok(arrival, header.length):
            verdict.kind = "framing"
            return verdict

        data = from_beats(arrival.beats)
        length = header.length
        verdict.flow = header.tag
        verdict.seq = header.seq
        verdict.length = length
        verdict.crc_ok = trailer_ok(data, length)
        verdict.bit_errors = payload_bit_errors(data, header.tag, header.seq, length)
        verdict.misdelivered = self.bank_of(header.tag) != arrival.port

        cycle = arrival.cycle
        received = (self.timebase.time(cycle) - self.rx_corr[arrival.port]) & MASK64
        epoch_now = self.timebase.epoch_unwrapped(cycle)
        distance = (epoch_now - header.epoch) & 0xFF
        verdict.epoch_distance = distance
        if distance >= STALE_DISTANCE:
            verdict.stale = True
        else:
            # a corrupted epoch can reach back before the first step, whose history reads zero
            correction = sum(self.timebase.step_for_epoch(epoch_now - back)
                             for back in range(distance) if epoch_now - back >= 1)
            latency = to_signed64(received - header.timestamp - correction)
            latency = min(max(latency, 0), LATENCY_MAX)
            if verdict.crc_ok:
                verdict.latency = latency
        return verdict

    # sequence checker
    def classify(self, flow: int, seq: int):
        state = self.sequence[flow]
        window_mask = (1 << self.window) - 1
        delta = (seq - state.next) & MASK32
        if delta >> 31:
            delta -= 1 << 32
        if delta >= 0:
            shift = delta + 1
            if shift >= self.window:
                shifted_out = state.bitmap & window_mask
                lost = self.window - bin(shifted_out).count("1")
            else:
                shifted_out = (state.bitmap & window_mask) >> (self.window - shift)
                lost = shift - bin(shifted_out).count("1")
            lost += max(0, delta + 1 - self.window)
            # a skip of up to 2**31 - 1 would otherwise shift a two-gigabit integer
            kept = state.bitmap << shift if shift < self.window else 0
            state.bitmap = (kept | 1) & window_mask
            state.next = (seq + 1) & MASK32
            return IN_ORDER, lost
        if delta >= -self.window:
            bit = 1 << (-delta - 1)
            if state.bitmap & bit:
                return DUPLICATE, 0
            state.bitmap |= bit
            return REORDERED, 0
        return BEYOND, 0

    def process(self, arrivals) -> None:
        """Every framed cell, any order: they are taken by arrival cycle, then port."""
        for arrival in sorted(arrivals, key=classification_order):
            self._count(arrival)

    def _count(self, arrival: Arrival) -> None:
        verdict = self.verify(arrival)
        self.verdicts.append(verdict)
        counters = self.counters[arrival.port]
        counters[RX_CELLS] += 1
        if verdict.kind == "header":
            counters[HEADER_ERROR] += 1
            self.errors |= 1 << ERR_HEADER
            return
        if verdict.kind == "framing":
            counters[FRAMING_ERROR] += 1
            self.errors |= 1 << ERR_FRAMING
            return
        if not verdict.crc_ok:
            counters[CRC_ERROR] += 1
            self.errors |= 1 << ERR_CRC
        if verdict.stale:
            counters[STALE_EPOCH] += 1
            self.errors |= 1 << ERR_STALE
        if verdict.misdelivered:
            counters[MISDELIVERED] += 1

        bank = self.bank_of(verdict.flow)
        klass, lost = self.classify(verdict.flow, verdict.seq)
        verdict.klass = klass
        verdict.lost = lost
        self.counters[bank][CLASS_COUNTER[klass]] += 1

        stats = self.stats[verdict.flow]
        stats.cells = min(stats.cells + 1, SAT48)
        stats.bytes = min(stats.bytes + verdict.length, SAT48)
        stats.lost = min(stats.lost + lost, SAT32)
        if klass == DUPLICATE:
            stats.duplicated = min(stats.duplicated + 1, SAT32)
        elif klass == REORDERED:
            stats.reordered = min(stats.reordered + 1, SAT32)
        elif klass == BEYOND:
            stats.beyond = min(stats.beyond + 1, SAT32)
        if verdict.misdelivered:
            stats.misdelivered = min(stats.misdelivered + 1, SAT32)
        stats.bit_errors = min(stats.bit_errors + verdict.bit_errors, SAT32)
        if verdict.latency is not None:
            stats.latency_min = min(stats.latency_min, verdict.latency)
            stats.latency_max = max(stats.latency_max, verdict.latency)
            stats.latency_sum = (stats.latency_sum + verdict.latency) & MASK64
            self.histogram[bank][self.bin_of(bank, verdict.latency)] += 1

    def clear(self, snapshot_busy: bool) -> bool:
        """A statistics clear, taken once every cell before it has been counted; returns whether it cleared.

        A clear while a snapshot is busy, the cycle in which a snapshot fires and
        is accepted included, is refused and sets ERR.TABLE. A refused snapshot
        is never busy.
        """
        if snapshot_busy:
            self.errors |= 1 << ERR_TABLE
            return False
        self.stats = [FlowStats() for _ in range(self.num_flows)]
        self.histogram = [[0] * HIST_BINS for _ in range(self.num_ports)]
        self.counters = [[0] * NUM_PORT_COUNTERS for _ in range(self.num_ports)]
        return True

    def snapshot_taken(self, snapshot_busy: bool, clear_busy: bool) -> bool:
        """Whether a snapshot firing now starts a copy and sets SNAP_BUSY from its cycle on.

        A snapshot while another is busy or while a clear is busy is refused,
        sets ERR.SNAP_REFUSED and never shows as busy.
        """
        if snapshot_busy or clear_busy:
            self.errors |= 1 << ERR_SNAP_REFUSED
            return False
        return True

    def overruns(self, bank: int, applied: int) -> int:
        """OVERRUN of a bank beyond the misdelivery limit, given how many of its cells it applied.

        The model cannot tell which records a full queue drops, but every
        classified cell of the bank's flows is either applied, and counted by
        class, or dropped and counted as an overrun.
        """
        cells = sum(1 for verdict in self.verdicts
                    if verdict.kind == "classified" and self.bank_of(verdict.flow) == bank)
        return cells - applied

    def bin_of(self, bank: int, latency: int) -> int:
        offset = latency - self.hist_base[bank]
        if offset < 0:
            return 0
        return min(offset >> self.hist_shift[bank], HIST_BINS - 1)

    def add_transmit(self, emitter, before: int = None) -> None:
        """Transmit-side port counters of an emitter, events before a cycle only."""
        for port in range(self.num_ports):
            for cycle, length in emitter.port_tx_cells[port]:
                if before is None or cycle < before:
                    self.counters[port][TX_CELLS] += 1
                    self.counters[port][TX_BYTES] += length
            for cycle in emitter.tx_dropped[port]:
                if before is None or cycle < before:
                    self.counters[port][TX_DROPPED] += 1
            for cycle in emitter.credit_overflow[port]:
                if before is None or cycle < before:
                    self.counters[port][CREDIT_OVERFLOW] += 1

    def snapshot(self, arrivals, cycle: int, emitter=None) -> "Analyzer":
        """Counters as a snapshot firing in cycle holds them.

        Receive counters hold the cells whose arrival (last-beat) cycle is before
        the snapshot, transmit counters the first beats accepted before it. This
        is exact within the misdelivery limit only. Beyond it, a record applied
        as LATE_MERGE after its flow was copied, or dropped as OVERRUN after the
        snapshot, is missing from it.
        """
        frozen = Analyzer(self.num_ports, self.flows_per_port, self.window, self.timebase)
        frozen.rx_corr = list(self.rx_corr)
        frozen.hist_base = list(self.hist_base)
        frozen.hist_shift = list(self.hist_shift)
        for flow, next_seq in self.initial_sequence.items():
            frozen.write_rx_flow(flow, next_seq)
        frozen.process([arrival for arrival in arrivals if arrival.last_cycle < cycle])
        if emitter is not None:
            frozen.add_transmit(emitter, before=cycle)
        return frozen
