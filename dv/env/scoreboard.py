from pyuvm import uvm_component

from dv.model.cell import decode_header, encode_cell
from dv.model.receive import FlowStats, HIST_BINS
from dv.model.timebase import correction_at

MASK64 = (1 << 64) - 1
PORT_COUNTER_NAMES = [
    "TX_CELLS", "TX_BYTES", "RX_IN_ORDER", "RX_REORDERED", "RX_DUPLICATE", "RX_BEYOND",
    "HEADER_ERROR", "FRAMING_ERROR", "CRC_ERROR", "STALE_EPOCH", "OVERRUN", "LATE_MERGE",
    "MISDELIVERED", "CREDIT_OVERFLOW", "TX_DROPPED", "RX_CELLS",
]
STAT_WORDS = [
    "cells[31:0]", "cells[47:32]", "bytes[31:0]", "bytes[47:32]", "lost", "duplicated", "reordered",
    "beyond", "misdelivered", "bit errors", "latency min[31:0]", "latency min[39:32]",
    "latency max[31:0]", "latency max[39:32]", "latency sum[31:0]", "latency sum[63:32]",
]
REPORT_LIMIT = 12


class Scoreboard(uvm_component):
    """Compares what the bench observed and read back with the reference model."""

    def build_phase(self):
        self.errors = []
        self.notes = []

    def error(self, text: str) -> None:
        if len(self.errors) < 200:
            self.errors.append(text)
        if len(self.errors) <= REPORT_LIMIT:
            self.logger.error(text)

    # transmit side
    def check_transmit(self, emitter, observed, timebase, tx_corr, first_beats):
        for port in range(emitter.num_ports):
            expected = [cell for cell in emitter.sent if cell.port == port]
            seen = observed[port]
            self.notes.append(f"port {port}: {len(seen)} cells sent, model {len(expected)}")
            if len(expected) != len(seen):
                self.error(f"port {port}: {len(seen)} cells sent, model {len(expected)}")
            for cell, record in zip(expected, seen):
                where = f"port {port} flow {cell.flow} seq {cell.seq}"
                if record["first"] != cell.first_accept:
                    self.error(f"{where}: first beat accepted in cycle {record['first']}, model {cell.first_accept}"
                               f" (due run cycle {cell.due}, chosen {cell.chosen})")
                    continue
                if record["cycles"] != cell.beat_accepts:
                    self.error(f"{where}: beats accepted in {record['cycles']}, model {cell.beat_accepts}")
                stamp = (timebase.time(cell.first_accept) + correction_at(tx_corr[port], cell.first_accept)) & MASK64
                want = encode_cell(cell.tag, cell.length, cell.seq, cell.channel, timebase.epoch(cell.first_accept), stamp)
                if record["data"] != want:
                    self.error(f"{where}: cell bytes differ: {self.describe_difference(record['data'], want)}")
            # time base fields follow every cycle a first beat waits
            for cycle, tdata in first_beats[port]:
                epoch = (tdata >> 184) & 0xFF
                stamp = tdata >> 192
                want_stamp = (timebase.time(cycle) + correction_at(tx_corr[port], cycle)) & MASK64
                if epoch != timebase.epoch(cycle) or stamp != want_stamp:
                    self.error(f"port {port} cycle {cycle}: first beat carries epoch {epoch} time {stamp:#x},"
                               f" model {timebase.epoch(cycle)} {want_stamp:#x}")
                    break

    @staticmethod
    def describe_difference(data: bytes, want: bytes) -> str:
        if len(data) != len(want):
            return f"length {len(data)}, model {len(want)}"
        offsets = [index for index in range(len(data)) if data[index] != want[index]]
        first = offsets[0]
        region = "header" if first < 21 else "check" if first < 23 else "stamp" if first < 32 \
            else "payload" if first < len(data) - 4 else "trailer"
        return f"{len(offsets)} bytes from byte {first} ({region}): {data[first]:#04x}, model {want[first]:#04x}"

    def check_not_early(self, emitter, observed):
        # cells of an earlier run count from that run's first cycle
        due = {(cell.tag, cell.seq): cell.origin + cell.due for cell in emitter.sent}
        for port in range(emitter.num_ports):
            for record in observed[port]:
                header = decode_header(record["data"])
                when = due.get((header.tag, header.seq))
                if when is not None and record["first"] < when:
                    self.error(f"port {port} tag {header.tag} seq {header.seq}: left in cycle {record['first']}"
                               f" before its due cycle {when}")

    def check_slips(self, flow, words, emitter):
        want = emitter.flows[flow].slip.to_words()[:4]
        if list(words[:4]) != want:
            self.error(f"slip table flow {flow}: {list(words[:4])}, model {want}")

    # receive side
    def check_flow_stats(self, flow, words, analyzer, table="live"):
        want = analyzer.stats[flow].to_words()
        for index, (got, expected) in enumerate(zip(words, want)):
            if got != expected:
                self.error(f"{table} statistics flow {flow} W{index} ({STAT_WORDS[index]}): {got}, model {expected}")

    def check_port_counter(self, port, ident, value, analyzer, table="live"):
        want = analyzer.counters[port][ident] & MASK64
        if value != want:
            self.error(f"{table} port counter {port}.{PORT_COUNTER_NAMES[ident]}: {value}, model {want}")

    def check_histogram(self, port, counts, analyzer, table="live"):
        want = analyzer.histogram[port]
        for index in range(HIST_BINS):
            if counts[index] != want[index]:
                self.error(f"{table} histogram {port} bin {index}: {counts[index]}, model {want[index]}")

    def check_conservation(self, flow, sent, initial, stats_words, rx_words, window):
        stats = FlowStats.from_words(stats_words)
        next_seq = rx_words[0]
        bitmap = 0
        for index in range(4):
            bitmap |= rx_words[1 + index] << (32 * index)
        open_bits = window - bin(bitmap & ((1 << window) - 1)).count("1")
        in_order = stats.cells - stats.duplicated - stats.reordered - stats.beyond
        not_arrived = (initial + sent - next_seq) & 0xFFFF_FFFF
        total = in_order + stats.reordered + stats.lost + open_bits + not_arrived
        if total != sent:
            self.error(f"flow {flow}: sent {sent} but in-order {in_order} + reordered {stats.reordered} + lost"
                       f" {stats.lost} + open {open_bits} + not arrived {not_arrived} = {total}")

    def check_credit(self, port, channel, value, ceiling, exact=None):
        if not 0 <= value <= ceiling:
            self.error(f"CREDIT_COUNT {port}.{channel} = {value}, outside 0 to {ceiling}")
        if exact is not None and value != exact:
            self.error(f"CREDIT_COUNT {port}.{channel} = {value}, model {exact}")

    def expect(self, condition: bool, text: str) -> None:
        if not condition:
            self.error(text)
