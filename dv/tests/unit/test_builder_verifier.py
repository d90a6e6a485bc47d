"""Cell builder and receive verifier, joined through a path driven from Python."""

import random
import zlib
from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

TOPLEVEL = "jtg_builder_verifier_harness"
SOURCES = [
    "rtl/jtg_pkg.sv",
    "rtl/jtg_cell_pkg.sv",
    "rtl/jtg_builder_pkg.sv",
    "rtl/jtg_run_cycle.sv",
    "rtl/jtg_builder.sv",
    "rtl/jtg_verifier_popcount.sv",
    "rtl/jtg_verifier_latency.sv",
    "rtl/jtg_verifier.sv",
    "dv/tests/unit/jtg_builder_verifier_harness.sv",
    "formal/jtg_verifier_props.sv",
]
INCLUDES = ["rtl", "formal"]
PARAMETER_SETS = [
    dict(PORT=0, NUM_PORTS=2, FLOWS_PER_PORT=64),
    dict(PORT=3, NUM_PORTS=4, FLOWS_PER_PORT=256),
]
TIMEOUT_S = 600

MASK8 = 0xFF
MASK31 = 0x7FFF_FFFF
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1
LATENCY_MAX = (1 << 40) - 1
BEAT_BYTES = 32
MAX_BEATS = 8
LENGTHS = list(range(64, 257, 4))
INC = 0x0002_9AAA  # integer part of the reset increment
DUE_LIMIT_LEAD = 3  # lead of the builder's due limit copy
TX_CORR_DELAY = 2  # cycles from tx_corr_i to the stamp it enters
BIT_ERROR_BITS = 11
RECORD_DELAY = 6  # cycles from a cell's arrival cycle to its record and event

# packed layouts, most significant field first
RECORD_FIELDS = [
    ("flow", 16), ("seq", 32), ("length", 9), ("latency", 40), ("latency_valid", 1),
    ("crc_ok", 1), ("stale", 1), ("bit_errors", BIT_ERROR_BITS), ("arrival_port", 3),
    ("arrival_cycle", 48), ("misdelivered", 1),
]
EVENT_FIELDS = [
    ("cell_valid", 1), ("header_error", 1), ("framing_error", 1), ("crc_error", 1), ("stale", 1),
    ("misdelivered", 1), ("arrival_cycle", 48),
]
TX_EVENT_FIELDS = [("cell_valid", 1), ("length", 9), ("dropped", 1), ("credit_overflow", 1)]


def unpack(value: int, fields) -> dict:
    result = {}
    shift = sum(width for _, width in fields)
    for name, width in fields:
        shift -= width
        result[name] = (value >> shift) & ((1 << width) - 1)
    return result


# references from the cell format

def crc16_ccitt_false(data: bytes) -> int:
    crc = 0xFFFF
    for byte in data:
        for bit in range(7, -1, -1):
            feedback = ((crc >> 15) & 1) ^ ((byte >> bit) & 1)
            crc = ((crc << 1) & 0xFFFF) ^ (0x1021 if feedback else 0)
    return crc


def prbs_seed(tag: int, seq: int) -> int:
    seed = (tag << 15) ^ (seq & MASK31) ^ ((seq >> 31) << 30)
    return seed or MASK31


def prbs_bits(seed: int, count: int) -> np.ndarray:
    """Outputs of p[30] ^ p[27] with p shifted left, oldest register bit first."""
    bits = np.zeros(31 + count, dtype=np.uint8)
    bits[:31] = [(seed >> (30 - j)) & 1 for j in range(31)]
    for start in range(31, 31 + count, 27):
        stop = min(start + 27, 31 + count)
        bits[start:stop] = bits[start - 31 : stop - 31] ^ bits[start - 28 : stop - 28]
    return bits[31:]


def prbs_payload(tag: int, seq: int, count: int) -> bytes:
    bits = prbs_bits(prbs_seed(tag, seq), 8 * count)
    return np.packbits(bits, bitorder="little").tobytes()


def beat_count(length: int) -> int:
    return (length + BEAT_BYTES - 1) // BEAT_BYTES


def header_bytes(tag, length, seq, channel, epoch, stamp, check=None) -> bytearray:
    header = bytearray(BEAT_BYTES)
    header[0:2] = tag.to_bytes(2, "little")
    header[2:4] = length.to_bytes(2, "little")
    header[4:8] = seq.to_bytes(4, "little")
    header[8] = channel & 0x7
    if check is None:
        check = crc16_ccitt_false(bytes(header[0:21]))
    header[21:23] = check.to_bytes(2, "little")
    header[23] = epoch & MASK8
    header[24:32] = (stamp & MASK64).to_bytes(8, "little")
    return header


def cell_bytes(tag, length, seq, channel, epoch, stamp) -> bytes:
    """The L bytes of a cell."""
    beats = beat_count(length)
    body = header_bytes(tag, length, seq, channel, epoch, stamp)
    body += prbs_payload(tag, seq, BEAT_BYTES * (beats - 1))
    message = bytes(body[: length - 4])
    return message + zlib.crc32(message).to_bytes(4, "little")


def to_beats(cell: bytes, length: int = None):
    """(data, keep, last) per beat, the last beat zero past the cell."""
    length = len(cell) if length is None else length
    beats = beat_count(length)
    padded = cell.ljust(BEAT_BYTES * beats, b"\0")
    result = []
    for m in range(beats):
        data = int.from_bytes(padded[BEAT_BYTES * m : BEAT_BYTES * (m + 1)], "little")
        count = length - BEAT_BYTES * m if m == beats - 1 else BEAT_BYTES
        result.append((data, (1 << count) - 1, m == beats - 1))
    return result


def popcount(value: int) -> int:
    return bin(value).count("1")


def signed64(value: int) -> int:
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


def set_count(counter, value: int):
    """Writes a run cycle copy: its count, its output register and the carries into the
    segments above the lowest, whose carry is a constant."""
    value &= MASK48
    counter.count_q.value = value
    counter.out_q.value = value
    steps, below_full = 0, True
    for segment in range(4):
        if below_full:
            steps |= 1 << segment
        below_full = below_full and ((value >> (12 * segment)) & 0xFFF) == 0xFFF
    counter.carry_q.value = steps >> 1


# testbench

@dataclass
class Descriptor:
    flow: int
    tag: int
    length: int
    seq: int
    channel: int = 0
    due_lead: int = 2  # due cycle relative to the transfer cycle
    due: int = None
    cycle: int = None


@dataclass
class TimeWord:
    now: int
    epoch: int
    steps: tuple


@dataclass
class Bench:
    dut: object
    port: int
    num_ports: int
    flows_per_port: int
    tx_corr: int = 0
    rx_corr: int = 0
    corr_rule: object = None
    corr_driven: dict = field(default_factory=dict)
    run_base: int = 0  # run cycle of time cycle 0
    cycle: int = 0
    times: dict = field(default_factory=dict)
    ready_rule: object = None
    forward_rule: object = None
    descriptors: deque = field(default_factory=deque)
    transfers: list = field(default_factory=list)
    accepted: list = field(default_factory=list)
    presented_first: list = field(default_factory=list)
    free_beats: list = field(default_factory=list)
    filling: Descriptor = None
    cells_sent: int = 0
    beats_sent: int = 0
    accept_reports: list = field(default_factory=list)
    tx_events: list = field(default_factory=list)
    rx_queue: deque = field(default_factory=deque)
    rx_log: list = field(default_factory=list)
    records: list = field(default_factory=list)
    events: list = field(default_factory=list)
    step_requests: deque = field(default_factory=deque)
    sending_first: bool = True

    async def start(self):
        dut = self.dut
        # reset is low before the first clock edge, so the checks start disabled
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2.6, unit="ns").start(start_high=False))
        dut.inc_i.value = INC
        dut.step_i.value = 0
        dut.step_value_i.value = 0
        dut.running_i.value = 1
        dut.run_base_i.value = self.run_base & MASK48
        dut.aligned_i.value = 0
        dut.tx_corr_i.value = self.tx_corr & MASK64
        dut.rx_corr_i.value = self.rx_corr & MASK64
        dut.desc_valid_i.value = 0
        for name in ("desc_flow_i", "desc_channel_i", "desc_due_i", "store_tag_i", "store_length_i",
                     "store_seq_i"):
            getattr(dut, name).value = 0
        dut.tx_tready_i.value = 0
        dut.init_done_i.value = 0
        dut.rx_tdata_i.value = 0
        dut.rx_tkeep_i.value = 0
        dut.rx_tlast_i.value = 0
        dut.rx_tvalid_i.value = 0
        await ClockCycles(dut.clk_i, 4)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.init_done_i.value = 1
        self.align_run_cycle()
        cocotb.start_soon(self.loop())

    def align_run_cycle(self):
        """Sets the builder's run cycle copies to the run cycle of this cycle.

        Called at a falling edge: the writes are applied in the ReadWrite phase
        of the same time step, so the copies hold these values for the rest of
        the cycle and count on from the next rising edge.
        """
        dut = self.dut
        builder = dut.u_builder
        run_cycle = dut.time_cycle_o.value.to_unsigned() + self.run_base
        set_count(builder.u_run_cycle, run_cycle)
        set_count(builder.u_limit_base, run_cycle + DUE_LIMIT_LEAD)
        builder.due_limit_q.value = (run_cycle + DUE_LIMIT_LEAD - 1) & MASK48
        dut.aligned_i.value = 1

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.tick()

    def tick(self):
        dut = self.dut
        n = dut.time_cycle_o.value.to_unsigned()
        self.cycle = n
        self.times[n] = TimeWord(
            dut.time_now_o.value.to_unsigned(),
            dut.time_epoch_o.value.to_unsigned(),
            (dut.step_newest_o.value.to_unsigned(), dut.step_middle_o.value.to_unsigned(),
             dut.step_oldest_o.value.to_unsigned()),
        )

        # reports of earlier cycles
        if dut.accept_valid_o.value:
            self.accept_reports.append(
                (n, dut.accept_flow_o.value.to_unsigned(), dut.accept_slip_o.value.to_unsigned()))
        tx_event = unpack(dut.tx_event_o.value.to_unsigned(), TX_EVENT_FIELDS)
        if tx_event["cell_valid"]:
            self.tx_events.append((n, tx_event))
        if dut.record_valid_o.value:
            self.records.append((n, unpack(dut.record_o.value.to_unsigned(), RECORD_FIELDS)))
        event = unpack(dut.rx_event_o.value.to_unsigned(), EVENT_FIELDS)
        if event["cell_valid"]:
            self.events.append((n, event))

        # beats still to present from this cycle on
        expected_free = 0
        if dut.tx_tvalid_o.value:
            expected_free = beat_count(self.transfers[self.cells_sent].length) - self.beats_sent
        self.free_beats.append((n, dut.free_beats_o.value.to_unsigned(), expected_free))

        # transmit correction
        if self.corr_rule:
            value = self.corr_rule(n)
            dut.tx_corr_i.value = value & MASK64
            self.corr_driven[n] = value

        # time base steps
        if self.step_requests and self.step_requests[0][0] <= n:
            _, value = self.step_requests.popleft()
            dut.step_i.value = 1
            dut.step_value_i.value = value & MASK64
        else:
            dut.step_i.value = 0

        # descriptor: flow, channel and due in the load cycle, the store half
        # one cycle later, and other values on the store half otherwise
        if self.filling:
            dut.store_tag_i.value = self.filling.tag
            dut.store_length_i.value = self.filling.length
            dut.store_seq_i.value = self.filling.seq
        else:
            dut.store_tag_i.value = random.getrandbits(16)
            dut.store_length_i.value = random.choice(LENGTHS)
            dut.store_seq_i.value = random.getrandbits(32)
        self.filling = None
        if self.descriptors:
            desc = self.descriptors[0]
            desc.due = n + desc.due_lead
            dut.desc_valid_i.value = 1
            dut.desc_flow_i.value = desc.flow
            dut.desc_channel_i.value = desc.channel
            dut.desc_due_i.value = (desc.due + self.run_base) & MASK48
            if dut.desc_ready_o.value:
                desc.cycle = n
                self.transfers.append(self.descriptors.popleft())
                self.filling = desc
        else:
            dut.desc_valid_i.value = 0

        # transmitter
        ready = self.ready_rule(n) if self.ready_rule else True
        dut.tx_tready_i.value = int(ready)
        if dut.tx_tvalid_o.value:
            data = dut.tx_tdata_o.value.to_unsigned()
            keep = dut.tx_tkeep_o.value.to_unsigned()
            last = bool(dut.tx_tlast_o.value)
            if self.sending_first:
                self.presented_first.append((n, data))
            if ready:
                self.accepted.append((n, data, keep, last, self.sending_first))
                self.sending_first = last
                self.beats_sent = 0 if last else self.beats_sent + 1
                self.cells_sent += int(last)
                if self.forward_rule:
                    self.forward_rule(self, n, data, keep, last)

        # receiver
        if dut.rx_tready_o.value and self.rx_queue:
            beat = self.rx_queue.popleft()
            if beat is None:
                dut.rx_tvalid_i.value = 0
            else:
                data, keep, last = beat
                dut.rx_tdata_i.value = data
                dut.rx_tkeep_i.value = keep
                dut.rx_tlast_i.value = int(last)
                dut.rx_tvalid_i.value = 1
                self.rx_log.append((n, data, keep, last))
        else:
            dut.rx_tvalid_i.value = 0

    async def run_until_idle(self, limit=20000, settle=40):
        """Waits for descriptors, the transmitter and the receiver to drain."""
        quiet = 0
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            busy = self.descriptors or self.rx_queue or not self.dut.idle_o.value
            quiet = 0 if busy else quiet + 1
            if quiet >= settle:
                return
        raise AssertionError("bench did not drain")

    # transmit checks

    def tx_cells(self):
        """Accepted beats grouped per cell: (first accept cycle, beats)."""
        cells = []
        current = None
        for n, data, keep, last, first in self.accepted:
            if first:
                current = (n, [])
                cells.append(current)
            current[1].append((n, data, keep, last))
        return cells

    def stamp_corr(self, cycle):
        """Correction in the stamp presented in this cycle."""
        return self.corr_driven.get(cycle - TX_CORR_DELAY, self.tx_corr)

    def check_transmit(self):
        cells = self.tx_cells()
        self.dut._log.info("transmit: %d cells, %d beats", len(cells), len(self.accepted))
        assert len(cells) == len(self.transfers), (len(cells), len(self.transfers))
        firsts = dict(self.presented_first)
        previous_end = None
        starts = [n for n, _ in self.presented_first]
        start_index = 0
        previous_accept = -1
        for index, ((accept_cycle, beats), desc) in enumerate(zip(cells, self.transfers)):
            time = self.times[accept_cycle]
            stamp = (time.now + self.stamp_corr(accept_cycle)) & MASK64
            cell = cell_bytes(desc.tag, desc.length, desc.seq, desc.channel, time.epoch, stamp)
            expected = to_beats(cell)
            assert len(beats) == len(expected), (index, desc.length, len(beats))
            for m, ((_, data, keep, last), (edata, ekeep, elast)) in enumerate(zip(beats, expected)):
                assert keep == ekeep, (index, desc.length, m, hex(keep))
                assert last == elast, (index, desc.length, m)
                assert data == edata, (index, desc.length, m, hex(data ^ edata))

            # presentation cycle and the stamp of every waiting cycle
            while starts[start_index] <= previous_accept:
                start_index += 1
            start = starts[start_index]
            previous_accept = accept_cycle
            earliest = max(desc.due, desc.cycle + 2)
            if previous_end is not None:
                earliest = max(earliest, previous_end + 1)
            assert start == earliest, (index, start, earliest)
            for wait in range(start, accept_cycle + 1):
                seen = firsts[wait]
                wait_time = self.times[wait]
                header = header_bytes(desc.tag, desc.length, desc.seq, desc.channel,
                                      wait_time.epoch,
                                      wait_time.now + self.stamp_corr(wait))
                assert seen == int.from_bytes(header, "little"), (index, wait)
            previous_end = beats[-1][0]

            # accept report and transmit event one cycle later
            report = self.accept_reports[index]
            assert report == (accept_cycle + 1, desc.flow, accept_cycle - desc.due), (index, report)
            cycle, tx_event = self.tx_events[index]
            assert cycle == accept_cycle + 1 and tx_event["length"] == desc.length, (index, tx_event)
        assert len(self.accept_reports) == len(cells)
        assert len(self.tx_events) == len(cells)

        # free beats in every cycle
        wrong = [entry for entry in self.free_beats if entry[1] != entry[2]]
        assert not wrong, wrong[:5]
        assert max(entry[1] for entry in self.free_beats) > 0

    # receive reference

    def reference_events(self):
        """Expected (event, record or None) per cell of the receive log, in order."""
        results = []
        cell = []
        discard = False
        for n, data, keep, last in self.rx_log:
            if discard:
                discard = not last
                continue
            cell.append((n, data, keep, last))
            overlong = len(cell) == MAX_BEATS and not last
            if last or overlong:
                results.append(self.reference_cell(cell, overlong))
                cell = []
                discard = overlong
        return results

    def reference_cell(self, beats, overlong):
        first_cycle = beats[0][0]
        arrival = beats[-1][0]
        first = beats[0][1].to_bytes(BEAT_BYTES, "little")
        tag = int.from_bytes(first[0:2], "little")
        length = int.from_bytes(first[2:4], "little")
        seq = int.from_bytes(first[4:8], "little")
        check = int.from_bytes(first[21:23], "little")
        epoch = first[23]
        stamp = int.from_bytes(first[24:32], "little")
        event = dict(cell_valid=1, header_error=0, framing_error=0, crc_error=0, stale=0,
                     misdelivered=0, arrival_cycle=arrival)
        if crc16_ccitt_false(first[0:21]) != check or tag >= self.num_ports * self.flows_per_port:
            event["header_error"] = 1
            return event, None
        framing = overlong or length % 4 or not 64 <= length <= 256
        if not framing:
            count = beat_count(length)
            framing = len(beats) != count
            for m, (_, _, keep, _) in enumerate(beats):
                width = length - BEAT_BYTES * (count - 1) if m == len(beats) - 1 else BEAT_BYTES
                framing = framing or keep != (1 << width) - 1
        if framing:
            event["framing_error"] = 1
            return event, None

        body = b"".join(data.to_bytes(BEAT_BYTES, "little") for _, data, _, _ in beats)
        crc_ok = zlib.crc32(body[: length - 4]) == int.from_bytes(body[length - 4 : length], "little")
        reference = prbs_payload(tag, seq, length - 36)
        errors = sum(popcount(a ^ b) for a, b in zip(body[32 : length - 4], reference))
        time = self.times[first_cycle]
        distance = (time.epoch - epoch) & MASK8
        stale = distance >= 4
        latency = None
        if not stale:
            value = (time.now - self.rx_corr) - stamp - sum(time.steps[:distance])
            value = signed64(value)
            latency = min(max(value, 0), LATENCY_MAX)
        misdelivered = tag // self.flows_per_port != self.port
        event.update(crc_error=int(not crc_ok), stale=int(stale), misdelivered=int(misdelivered))
        record = dict(flow=tag, seq=seq, length=length, latency_valid=int(crc_ok and not stale),
                      crc_ok=int(crc_ok), stale=int(stale),
                      bit_errors=min(errors, (1 << BIT_ERROR_BITS) - 1), arrival_port=self.port,
                      arrival_cycle=arrival, misdelivered=int(misdelivered))
        if latency is not None:
            record["latency"] = latency
        return event, record

    def check_receive(self):
        expected = self.reference_events()
        assert len(self.events) == len(expected), (len(self.events), len(expected))
        records = iter(self.records)
        last_record_cycle = None
        for index, ((event_cycle, event), (expected_event, expected_record)) in enumerate(
                zip(self.events, expected)):
            assert event == expected_event, (index, event, expected_event)
            arrival = expected_event["arrival_cycle"]
            assert event_cycle == arrival + RECORD_DELAY, (index, event_cycle, arrival)
            if expected_record is None:
                continue
            cycle, record = next(records)
            assert cycle == arrival + RECORD_DELAY, (index, cycle, arrival)
            if last_record_cycle is not None:
                assert cycle - last_record_cycle >= 2, (index, cycle)
            last_record_cycle = cycle
            if "latency" not in expected_record:
                record.pop("latency", None)
            assert record == expected_record, (index, record, expected_record)
        assert next(records, None) is None, "record without a classified cell"
        records = [record for _, record in expected if record]
        self.dut._log.info(
            "receive: %d cells, %d classified, %d header errors, %d framing errors",
            len(expected), len(records), sum(e["header_error"] for e, _ in expected),
            sum(e["framing_error"] for e, _ in expected))
        return expected


def make_bench(dut) -> Bench:
    return Bench(dut, dut.port_o.value.to_unsigned(), dut.num_ports_o.value.to_unsigned(),
                 dut.flows_per_port_o.value.to_unsigned())


def own_tag(bench: Bench, rng: random.Random) -> int:
    return bench.port * bench.flows_per_port + rng.randrange(bench.flows_per_port)


def forward_unchanged(bench: Bench, n, data, keep, last):
    bench.rx_queue.append((data, keep, last))


@cocotb.test()
async def test_every_length_back_to_back(dut):
    """Every length 64 to 256 at full rate, through to the verifier unchanged."""
    rng = random.Random(11)
    bench = make_bench(dut)
    bench.tx_corr = 0x1234_5678_9ABC
    bench.rx_corr = -0x777
    bench.forward_rule = forward_unchanged
    await bench.start()
    for round_index in range(2):
        lengths = LENGTHS[:] if round_index == 0 else rng.sample(LENGTHS, len(LENGTHS))
        for length in lengths:
            bench.descriptors.append(Descriptor(
                flow=rng.randrange(1 << 16), tag=own_tag(bench, rng), length=length,
                seq=rng.getrandbits(32), channel=rng.randrange(8), due_lead=rng.choice([0, 1, 2])))
    await bench.run_until_idle()
    bench.check_transmit()

    # back to back: each first beat right after the last beat of the cell before
    cells = bench.tx_cells()
    for (_, before), (_, after) in zip(cells, cells[1:]):
        assert after[0][0] == before[-1][0] + 1
    expected = bench.check_receive()
    assert all(record and record["crc_ok"] and record["bit_errors"] == 0
               for _, record in expected)


@cocotb.test()
async def test_backpressure_and_epoch_steps(dut):
    """Random tready, a later due cycle and epoch steps while first beats wait."""
    rng = random.Random(12)
    bench = make_bench(dut)
    bench.tx_corr = -0x5_0000
    bench.rx_corr = 0x3_0000
    ready = [rng.random() < 0.55 for _ in range(1 << 16)]
    bench.ready_rule = lambda n: ready[n % len(ready)]
    bench.forward_rule = forward_unchanged
    await bench.start()
    for index in range(120):
        length = rng.choice(LENGTHS)
        bench.descriptors.append(Descriptor(
            flow=index, tag=own_tag(bench, rng), length=length, seq=rng.getrandbits(32),
            channel=rng.randrange(8), due_lead=rng.choice([-3, 0, 2, 2, 2, 5, 9])))
    start = bench.cycle
    for k in range(12):
        bench.step_requests.append((start + 40 + 57 * k, rng.randrange(-(1 << 20), 1 << 20)))
    await bench.run_until_idle()
    bench.check_transmit()
    steps_seen = {word.epoch for word in bench.times.values()}
    assert len(steps_seen) > 10
    bench.check_receive()


@cocotb.test()
async def test_correction_changes(dut):
    """A correction that changes while first beats wait, in one half or in both."""
    rng = random.Random(15)
    bench = make_bench(dut)
    bench.tx_corr = 0x10_0000
    ready = [rng.random() < 0.5 for _ in range(1 << 12)]
    bench.ready_rule = lambda n: ready[n % len(ready)]
    bench.forward_rule = forward_unchanged
    changes = {}
    value = bench.tx_corr
    for n in range(20000):
        if rng.random() < 0.3:
            kind = rng.randrange(3)
            if kind == 0:
                value = (value & ~0xFFFF_FFFF) | rng.getrandbits(32)
            elif kind == 1:
                value = (value & 0xFFFF_FFFF) | (rng.getrandbits(32) << 32)
            else:
                value = rng.getrandbits(64)
        changes[n] = signed64(value)
    bench.corr_rule = lambda n: changes.get(n, value)
    await bench.start()
    for index in range(150):
        bench.descriptors.append(Descriptor(
            flow=index, tag=own_tag(bench, rng), length=rng.choice(LENGTHS),
            seq=rng.getrandbits(32), channel=rng.randrange(8), due_lead=rng.choice([0, 1, 3])))
    await bench.run_until_idle()
    bench.check_transmit()

    # enough first beats that a correction one cycle later would stamp otherwise
    seen = {n for n, _ in bench.presented_first}
    assert sum(bench.corr_driven.get(n - 1) != bench.corr_driven.get(n - 2)
               for n in seen if n - 2 in bench.corr_driven) > 20


@cocotb.test()
async def test_verifier_classes(dut):
    """Header, framing, CRC and bit errors, and the epoch distance corrections."""
    rng = random.Random(13)
    bench = make_bench(dut)
    bench.rx_corr = 0x100
    await bench.start()

    # three known steps so that the history is full
    for k, value in enumerate((0x11_0000, -0x2_2000, 0x3_3300, 0x44_4440)):
        bench.step_requests.append((bench.cycle + 2 + 3 * k, value))
    await ClockCycles(dut.clk_i, 20)

    def idle(count):
        bench.rx_queue.extend([None] * count)

    def send(beats, gap=0):
        bench.rx_queue.extend(beats)
        idle(gap)

    def good_cell(length=None, tag=None, epoch_back=0, stamp_back=5000, seq=None):
        length = length or rng.choice(LENGTHS)
        tag = own_tag(bench, rng) if tag is None else tag
        seq = rng.getrandbits(32) if seq is None else seq
        # the stamp and epoch follow the current time loosely; the reference
        # takes the time word of the actual arrival cycle
        now = bench.times[bench.cycle]
        epoch = (now.epoch - epoch_back) & MASK8
        stamp = (now.now - stamp_back * INC) & MASK64
        return tag, length, seq, epoch, stamp, cell_bytes(tag, length, seq, 0, epoch, stamp)

    def resend(cell, length):
        """Replaces the trailer after a payload change."""
        message = cell[: length - 4]
        return message + zlib.crc32(message).to_bytes(4, "little")

    # clean cells of every length, back to back at line rate
    for length in LENGTHS:
        send(to_beats(good_cell(length)[5]))

    # 64-byte cells back to back, one every two cycles
    for _ in range(40):
        send(to_beats(good_cell(64)[5]))

    # one-beat fragments every cycle, with random and with good headers
    for _ in range(6):
        data = rng.getrandbits(256)
        send([(data, (1 << 32) - 1, True)])
    for _ in range(4):
        first = to_beats(good_cell(64)[5])[0]
        send([(first[0], first[1], True)])

    # header errors: check field and tag range
    cell = bytearray(good_cell(96)[5])
    cell[21] ^= 0x10
    send(to_beats(bytes(cell)), 1)
    tag_limit = bench.num_ports * bench.flows_per_port
    send(to_beats(good_cell(128, tag=tag_limit)[5]), 1)
    send(to_beats(good_cell(128, tag=0xFFFF)[5]), 1)

    # framing errors
    for bad_length in (60, 62, 258, 100 + 2, 0):
        tag, _, seq, epoch, stamp, _ = good_cell(64)
        header = header_bytes(tag, bad_length, seq, 0, epoch, stamp)
        beats = to_beats(bytes(header) + bytes(64), 96)
        send(beats, 1)
    _, length, _, _, _, cell = good_cell(160)
    beats = to_beats(cell)
    send(beats[:-2] + [(beats[-2][0], beats[-2][1], True)], 1)  # one beat short
    send(beats[:-1] + [(beats[-1][0], (1 << 32) - 1, False), (0, (1 << 32) - 1, True)], 1)
    send(beats[:-1] + [(beats[-1][0], beats[-1][1] >> 4, True)], 1)  # last keep short
    send([beats[0], (beats[1][0], 0xFFFF, False)] + beats[2:], 1)  # middle keep
    long_beats = to_beats(good_cell(256)[5])
    long_beats[-1] = (long_beats[-1][0], long_beats[-1][1], False)
    send(long_beats + [(rng.getrandbits(256), (1 << 32) - 1, False)] * 3
         + [(0, 1, True)], 1)  # over-long, rest discarded
    send(long_beats + [(0, (1 << 32) - 1, True)])  # over-long by one beat, back to back
    send(to_beats(good_cell(72)[5]), 1)

    # CRC errors: trailer and payload
    for length in (64, 68, 200):
        cell = bytearray(good_cell(length)[5])
        cell[length - 1 - rng.randrange(4)] ^= 1 << rng.randrange(8)
        send(to_beats(bytes(cell)), 1)
    cell = bytearray(good_cell(128)[5])
    cell[40] ^= 0x81
    send(to_beats(bytes(cell)))

    # bit errors with a good trailer, up to every payload bit of a full cell
    for length, flips in ((64, 1), (68, 32), (96, 17), (256, 200), (256, 600), (256, 1760)):
        cell = bytearray(good_cell(length)[5])
        positions = rng.sample(range(8 * 32, 8 * (length - 4)), flips)
        for position in positions:
            cell[position // 8] ^= 1 << (position % 8)
        send(to_beats(resend(bytes(cell), length)), rng.choice([0, 1]))

    # epoch distances 0 to 4, a negative and a clamped latency
    for distance in range(6):
        send(to_beats(good_cell(rng.choice(LENGTHS), epoch_back=distance)[5]), 1)
    send(to_beats(good_cell(64, stamp_back=-100000)[5]), 1)
    send(to_beats(good_cell(64, stamp_back=1 << 40)[5]), 1)

    # misdelivered cells
    other = (bench.port + 1) % bench.num_ports
    send(to_beats(good_cell(100, tag=other * bench.flows_per_port + 5)[5]))
    send(to_beats(good_cell(64, tag=other * bench.flows_per_port)[5]))

    await bench.run_until_idle()
    expected = bench.check_receive()
    classes = [(event["header_error"], event["framing_error"]) for event, _ in expected]
    assert classes.count((1, 0)) >= 3 and classes.count((0, 1)) >= 15
    records = [record for _, record in expected if record]
    assert {record["stale"] for record in records} == {0, 1}
    assert any(record["bit_errors"] == 8 * (256 - 36) for record in records)
    assert any(not record["crc_ok"] for record in records)
    assert any(record["misdelivered"] for record in records)
    assert any(record.get("latency") == 0 for record in records)
    assert any(record.get("latency") == LATENCY_MAX for record in records)


@cocotb.test()
async def test_idle_cycles_inside_cells(dut):
    """Cells with idle cycles between their beats: arrival at the last beat, latency from the first."""
    rng = random.Random(16)
    bench = make_bench(dut)
    bench.rx_corr = -0x40
    await bench.start()
    await ClockCycles(dut.clk_i, 8)

    def good_cell(length, tag=None):
        tag = own_tag(bench, rng) if tag is None else tag
        now = bench.times[bench.cycle]
        stamp = (now.now - 3000 * INC) & MASK64
        return cell_bytes(tag, length, rng.getrandbits(32), 0, now.epoch, stamp)

    def send(beats, gaps):
        """Beats with gaps[m] idle cycles ahead of beat m + 1."""
        for m, beat in enumerate(beats):
            if m:
                bench.rx_queue.extend([None] * gaps[m - 1])
            bench.rx_queue.append(beat)

    def spread(beats, most=12):
        send(beats, [rng.randrange(most + 1) for _ in beats])

    # the two cases of the slow path's old bound: 4 idle cycles before the
    # last of 8 beats, and 2 beats 20 cycles apart, each followed at once
    send(to_beats(good_cell(256)), [0] * 6 + [4])
    send(to_beats(good_cell(64)), [19])
    send(to_beats(good_cell(64)), [0])
    bench.rx_queue.extend([None] * 3)

    # 9 idle cycles before every beat after the first, then short cells
    # back to back
    for _ in range(3):
        send(to_beats(good_cell(248)), [9] * 7)
        for _ in range(4):
            send(to_beats(good_cell(64)), [0])

    # random lengths and gaps, misdelivered cells among them
    other = (bench.port + 1) % bench.num_ports
    for _ in range(40):
        tag = other * bench.flows_per_port + rng.randrange(bench.flows_per_port) \
            if rng.random() < 0.2 else None
        spread(to_beats(good_cell(rng.choice(LENGTHS), tag)))

    # a header error, a short cell and a cut-off cell, each spread out
    cell = bytearray(good_cell(160))
    cell[3] ^= 0x40
    spread(to_beats(bytes(cell)))
    beats = to_beats(good_cell(192))
    spread(beats[:-2] + [(beats[-2][0], beats[-2][1], True)])
    long_beats = to_beats(good_cell(256))
    long_beats[-1] = (long_beats[-1][0], long_beats[-1][1], False)
    send(long_beats + [(rng.getrandbits(256), (1 << 32) - 1, False), (0, 1, True)], [5] * 9)
    spread(to_beats(good_cell(96)))

    await bench.run_until_idle()
    expected = bench.check_receive()
    assert sum(1 for _, record in expected if record) > 50
    assert sum(e["header_error"] for e, _ in expected) == 1
    assert sum(e["framing_error"] for e, _ in expected) == 2
    assert all(record["crc_ok"] and record["bit_errors"] == 0 and record["latency_valid"]
               for _, record in expected if record)


@cocotb.test()
async def test_reset_inside_cell(dut):
    """A reset after three beats of a cell: the rest, sent right after the reset, is framed as a cell of its own."""
    rng = random.Random(17)
    bench = make_bench(dut)
    await bench.start()
    await ClockCycles(dut.clk_i, 8)

    def good_cell(length):
        now = bench.times[bench.cycle]
        stamp = (now.now - 2000 * INC) & MASK64
        return cell_bytes(own_tag(bench, rng), length, rng.getrandbits(32), 0, now.epoch, stamp)

    for length in (64, 256, 96):
        bench.rx_queue.extend(to_beats(good_cell(length)))
    await bench.run_until_idle()
    bench.check_receive()

    # three beats accepted, then the reset with tready low
    beats = to_beats(good_cell(256))
    bench.rx_queue.extend(beats[:3])
    while bench.rx_queue:
        await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    dut.init_done_i.value = 0
    dut.aligned_i.value = 0
    await ClockCycles(dut.clk_i, 4)
    await FallingEdge(dut.clk_i)
    for log in (bench.rx_log, bench.events, bench.records):
        log.clear()
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)
    dut.init_done_i.value = 1
    bench.align_run_cycle()

    # the other five beats at once, then a whole cell
    bench.rx_queue.extend(beats[3:])
    bench.rx_queue.extend(to_beats(good_cell(128)))
    await bench.run_until_idle()
    expected = bench.check_receive()
    assert len(expected) == 2
    (tail, tail_record), (_, record) = expected
    assert tail["header_error"] and tail_record is None
    assert tail["arrival_cycle"] - bench.rx_log[0][0] == 4
    assert record and record["crc_ok"] and record["bit_errors"] == 0


@cocotb.test()
async def test_path_faults(dut):
    """Builder output through a path that flips bits and drops bytes and beats."""
    rng = random.Random(14)
    bench = make_bench(dut)
    bench.tx_corr = 0x42
    ready = [rng.random() < 0.8 for _ in range(4096)]
    bench.ready_rule = lambda n: ready[n % len(ready)]

    def faulty(bench, n, data, keep, last):
        choice = rng.random()
        if choice < 0.05:
            return  # beat lost
        if choice < 0.15:
            data ^= 1 << rng.randrange(256)
        elif choice < 0.2:
            keep >>= 1  # byte dropped at the end of the beat
        bench.rx_queue.append((data, keep, last))
        if rng.random() < 0.3:
            bench.rx_queue.append(None)

    bench.forward_rule = faulty
    await bench.start()
    for index in range(150):
        bench.descriptors.append(Descriptor(
            flow=index, tag=own_tag(bench, rng), length=rng.choice(LENGTHS),
            seq=rng.getrandbits(32), channel=rng.randrange(8)))
    bench.step_requests.append((bench.cycle + 300, 0x1_0000))
    await bench.run_until_idle()
    bench.check_transmit()
    expected = bench.check_receive()
    kinds = {(e["header_error"], e["framing_error"], e["crc_error"]) for e, _ in expected}
    assert len(kinds) >= 3, kinds


async def run_across(dut, boundary):
    rng = random.Random(boundary.bit_length())
    bench = make_bench(dut)
    bench.run_base = boundary - 90
    crossing = 90
    await bench.start()
    # cells loaded shortly before the crossing are due after it
    for index in range(70):
        while bench.descriptors:
            await FallingEdge(dut.clk_i)
        lead = rng.choice([-3, 0, 1, 2, 3, 5, 9, 17])
        if crossing - 50 <= bench.cycle < crossing - 26:
            lead = rng.choice([0, 1, 2])
        elif crossing - 26 <= bench.cycle < crossing - 2:
            lead = 30
        bench.descriptors.append(Descriptor(
            flow=index, tag=own_tag(bench, rng), length=rng.choice(LENGTHS), seq=rng.getrandbits(32),
            channel=rng.randrange(8), due_lead=lead))
    await bench.run_until_idle()
    bench.check_transmit()
    assert any(desc.cycle < crossing and desc.due >= crossing + 4 for desc in bench.transfers)
    assert any(desc.cycle >= crossing for desc in bench.transfers)


@cocotb.test()
async def test_due_across_2_47(dut):
    """Due cycles and run cycles on both sides of 2^47."""
    await run_across(dut, 1 << 47)


@cocotb.test()
async def test_due_across_2_48(dut):
    """Due cycles past 2^48 wrap to zero while the run cycle has not."""
    await run_across(dut, 1 << 48)
