import logging
import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from dv.model.cell import BEAT_BYTES, from_beats, decode_header
from dv.model.receive import Framer

CLOCK_NS = 4
BEAT_BITS = 8 * BEAT_BYTES
KEEP_BITS = BEAT_BYTES
INIT_CYCLES = 1024


UNKNOWN_AS_ZERO = str.maketrans("xXzZuUwW-", "000000000")


def value_of(handle) -> int:
    value = handle.value
    try:
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)
    except ValueError:
        # Unknown bits read as 0 one by one, so that an idle port's unknown
        # data leaves the other ports of the same vector readable.
        return int(str(value).translate(UNKNOWN_AS_ZERO), 2)


class CycleWatchdog(Exception):
    pass


class SuffixedEntity:
    """Presents s_axil_x_i / s_axil_x_o as s_axil_x so the AXI bus classes bind."""

    def __init__(self, dut, prefix="s_axil"):
        self._dut = dut
        self._name = dut._name
        self._log = logging.getLogger("cocotb.axil_proxy")
        self._handles = {}
        for name in dir(dut):
            if name.startswith(prefix + "_") and name[-2:] in ("_i", "_o"):
                self._handles[name[:-2]] = getattr(dut, name)

    def __dir__(self):
        return list(self._handles)

    def __getattr__(self, name):
        handles = self.__dict__.get("_handles", {})
        if name in handles:
            return handles[name]
        raise AttributeError(name)


class TransmitMonitor:
    """Beats of every transmitter, with the cycle each first beat was presented and accepted."""

    def __init__(self, num_ports: int):
        self.num_ports = num_ports
        self.beats = [[] for _ in range(num_ports)]
        self.cells = [[] for _ in range(num_ports)]
        self.first_beats = [[] for _ in range(num_ports)]
        self.held = [None] * num_ports
        self.protocol_errors = []
        self.listeners = []

    def sample(self, cycle, valid, ready, data, keep, last):
        for port in range(self.num_ports):
            port_valid = (valid >> port) & 1
            held = self.held[port]
            if not port_valid:
                if held is not None:
                    self.protocol_errors.append((cycle, port, "tvalid dropped before the beat was accepted"))
                self.held[port] = None
                continue
            tdata = (data >> (BEAT_BITS * port)) & ((1 << BEAT_BITS) - 1)
            tkeep = (keep >> (KEEP_BITS * port)) & ((1 << KEEP_BITS) - 1)
            tlast = (last >> port) & 1
            first = not self.beats[port]
            if first:
                self.first_beats[port].append((cycle, tdata))
            if held is not None:
                mask = (1 << 184) - 1 if held[3] else (1 << BEAT_BITS) - 1
                if (held[0] ^ tdata) & mask or held[1] != tkeep or held[2] != tlast:
                    self.protocol_errors.append((cycle, port, "beat changed while it waited for tready"))
            if (ready >> port) & 1:
                self.beats[port].append((cycle, tdata, tkeep, tlast))
                self.held[port] = None
                if tlast:
                    self._finish(port)
            else:
                self.held[port] = (tdata, tkeep, tlast, first)

    def _finish(self, port):
        beats = self.beats[port]
        self.beats[port] = []
        data = from_beats([(tdata, tkeep, tlast) for _, tdata, tkeep, tlast in beats])
        record = dict(port=port, first=beats[0][0], last=beats[-1][0],
                      cycles=[beat[0] for beat in beats], data=data,
                      keeps=[beat[2] for beat in beats])
        self.cells[port].append(record)
        for listener in self.listeners:
            listener(record)


@dataclass
class BeatGaps:
    """Idle cycles that the receive driver leaves before a beat of a cell other than its first."""
    chance: float = 0.0
    longest: int = 0
    seed: int = 1


class ReceiveDriver:
    """Sends the fabric's deliveries into the receivers, one queue per port.

    A delivery with gaps of its own keeps tvalid low for that many cycles before each later beat,
    and any other takes random gaps drawn from the bench's BeatGaps.
    """

    def __init__(self, num_ports: int, queues, gaps: BeatGaps = None):
        self.num_ports = num_ports
        self.queues = queues
        self.gaps = gaps or BeatGaps()
        self.random = random.Random(self.gaps.seed)
        self.current = [None] * num_ports
        self.index = [0] * num_ports
        self.resume = [0] * num_ports
        self.valid = 0
        self.data = 0
        self.keep = 0
        self.last = 0

    def drive(self, cycle):
        valid = data = keep = last = 0
        for port in range(self.num_ports):
            if self.current[port] is None and self.queues[port] and self.queues[port][0].earliest <= cycle:
                self.current[port] = self.queues[port].popleft()
                self.index[port] = 0
            delivery = self.current[port]
            if delivery is None or cycle < self.resume[port]:
                continue
            tdata, tkeep, tlast = delivery.beats[self.index[port]]
            valid |= 1 << port
            data |= tdata << (BEAT_BITS * port)
            keep |= tkeep << (KEEP_BITS * port)
            last |= int(tlast) << port
        self.valid, self.data, self.keep, self.last = valid, data, keep, last

    def sample(self, cycle, ready):
        for port in range(self.num_ports):
            if (self.valid >> port) & 1 and (ready >> port) & 1:
                self.index[port] += 1
                delivery = self.current[port]
                if self.index[port] == len(delivery.beats):
                    self.current[port] = None
                else:
                    self.resume[port] = cycle + 1 + self.gap_before(delivery, self.index[port])

    def gap_before(self, delivery, index):
        if delivery.gaps is not None:
            return delivery.gaps[index - 1]
        if self.gaps.longest and self.random.random() < self.gaps.chance:
            return self.random.randint(1, self.gaps.longest)
        return 0

    def idle(self):
        return all(item is None for item in self.current) and not any(self.queues)


class CreditDriver:
    """Credit sideband: returns are merged per port and channel and sent once due."""

    def __init__(self):
        self.pending = []
        self.current = None
        self.transfers = []
        self.enabled = True

    def add(self, due, port, channel, count):
        self.pending.append([due, port, channel, count])

    def drive(self, cycle):
        if self.current is None and self.enabled:
            due = [entry for entry in self.pending if entry[0] <= cycle]
            if due:
                first = min(due, key=lambda entry: entry[0])
                port, channel = first[1], first[2]
                same = [entry for entry in due if entry[1] == port and entry[2] == channel]
                count = 0
                for entry in same:
                    take = min(entry[3], 255 - count)
                    count += take
                    entry[3] -= take
                self.pending = [entry for entry in self.pending if entry[3] > 0]
                self.current = (channel & 7) | ((port & 7) << 3) | (count << 8)
        return self.current

    def sample(self, cycle, valid, ready):
        if valid and ready and self.current is not None:
            word = self.current
            self.transfers.append((cycle, (word >> 3) & 7, word & 7, word >> 8))
            self.current = None

    def idle(self):
        return self.current is None and not self.pending


class Bench:
    """Clock, reset, the cycle loop and the stream agents around jtg_top."""

    def __init__(self, dut, num_ports: int, flows_per_port: int, fabric=None, beat_gaps: BeatGaps = None):
        self.dut = dut
        self.beat_gaps = beat_gaps
        self.num_ports = num_ports
        self.flows_per_port = flows_per_port
        self.log = logging.getLogger("cocotb.bench")
        self.edge = None
        self.cycle = None
        self.tready_pattern = [lambda cycle: True] * num_ports
        self.bvalid_cycles = deque()
        self.read_accept_cycles = deque()
        self.write_accept_cycles = deque()
        self.write_data_cycles = deque()
        self.reset_low_outputs = []
        self.unknown_outputs = []
        self.cycle_limit = None
        self.watchdog_tripped = None
        self.waiters = []
        self.driven = {}
        self.agents = []
        self.reset_edges = None
        self.reset_cycle = None
        self.released = None
        self.clear_traffic(fabric)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(SuffixedEntity(dut), "s_axil"), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False)

    def clear_traffic(self, fabric=None):
        """Monitors, drivers and traces as at bring-up, with the given fabric."""
        self.fabric = fabric
        self.tx = TransmitMonitor(self.num_ports)
        self.tx.listeners.append(self._to_fabric)
        self.rx_queues = fabric.queues if fabric is not None else [deque() for _ in range(self.num_ports)]
        self.rx = ReceiveDriver(self.num_ports, self.rx_queues, self.beat_gaps)
        self.credit = CreditDriver()
        self.framers = [Framer(port) for port in range(self.num_ports)]
        self.tready_trace = {}
        self.bvalid_cycles.clear()
        self.read_accept_cycles.clear()
        self.write_accept_cycles.clear()
        self.write_data_cycles.clear()
        self.irq_trace = []
        self.previous_bvalid_done = True
        self.rx_ready_last = 0
        self.ready_drops = []
        self.ready_rise = {}

    # clock and reset
    async def start(self, reset_cycles: int = 8):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.tx_tready_i.value = 0
        dut.rx_tvalid_i.value = 0
        dut.rx_tdata_i.value = 0
        dut.rx_tkeep_i.value = 0
        dut.rx_tlast_i.value = 0
        dut.credit_tvalid_i.value = 0
        dut.credit_tdata_i.value = 0
        dut.clk_i.value = 0
        # reset is asserted before the first clock edge so no flop starts from its random value
        await Timer(CLOCK_NS, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            self._check_reset_outputs("reset")
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.edge = -1
        cocotb.start_soon(self._loop())
        await self.wait_cycle(0)

    def _check_reset_outputs(self, when):
        dut = self.dut
        for name in ("tx_tvalid_o", "rx_tready_o", "credit_tready_o", "irq_o", "s_axil_awready_o",
                     "s_axil_wready_o", "s_axil_bvalid_o", "s_axil_arready_o", "s_axil_rvalid_o"):
            handle = getattr(dut, name)
            if not handle.value.is_resolvable:
                self.unknown_outputs.append((when, name))
            elif value_of(handle):
                self.reset_low_outputs.append((when, name))

    async def _loop(self):
        dut = self.dut
        clock = dut.clk_i
        while True:
            await RisingEdge(clock)
            if self.reset_edges is not None:
                await self._reset_edge()
                continue
            self.edge += 1
            cycle = self.edge - 1
            self.cycle = cycle
            self._drive(cycle)
            # waiters resume here, ahead of the read-only phase, so they may drive signals in this cycle
            for waiter in list(self.waiters):
                if cycle >= waiter[0]:
                    self.waiters.remove(waiter)
                    waiter[1].set()
            await ReadOnly()
            self._sample(cycle)
            if self.cycle_limit is not None and cycle >= self.cycle_limit and self.watchdog_tripped is None:
                self.watchdog_tripped = cycle
                self.log.error("cycle watchdog: no end by cycle %d", cycle)
                for waiter in list(self.waiters):
                    self.waiters.remove(waiter)
                    waiter[1].set()

    async def reset(self, low_edges: int = 8, when=None, tries: int = 0) -> bool:
        """Asserts rst_ni in the middle of a cycle and releases it after low_edges rising edges.

        The cycle is the first of the next tries + 1 in which when() holds at the falling edge, else the
        last of them; returns whether when() held. Every valid input is held high while rst_ni is low, so
        a port that accepted anything would show it. Nothing of the cut cycle is transferred, although the
        bench sampled it. Cycle numbers start again at the release, and the caller resumes at that edge,
        before cycle -1 is driven.
        """
        dut = self.dut
        await FallingEdge(dut.clk_i)
        held = when is None or when()
        while not held and tries > 0:
            tries -= 1
            await FallingEdge(dut.clk_i)
            held = when()
        self.reset_cycle = self.cycle
        self.reset_edges = low_edges
        self.released = Event()
        dut.rst_ni.value = 0
        for agent in self.agents:
            agent.reset()
        for name, value in (("rx_tvalid_i", (1 << self.num_ports) - 1), ("credit_tvalid_i", 1),
                            ("credit_tdata_i", 0xFF00), ("s_axil_awvalid_i", 1), ("s_axil_wvalid_i", 1),
                            ("s_axil_arvalid_i", 1), ("s_axil_bready_i", 1), ("s_axil_rready_i", 1)):
            self._put(name, value)
        await Timer(CLOCK_NS // 4, unit="ns")
        await ReadOnly()
        self._check_reset_outputs(f"as rst_ni fell in cycle {self.reset_cycle}")
        await self.released.wait()
        return held

    async def _reset_edge(self):
        self.reset_edges -= 1
        if self.reset_edges == 0:
            self.reset_edges = None
            self.dut.rst_ni.value = 1
            for name in ("rx_tvalid_i", "credit_tvalid_i", "s_axil_awvalid_i", "s_axil_wvalid_i",
                         "s_axil_arvalid_i"):
                self._put(name, 0)
            self.edge = -1
            self.cycle = None
            self.released.set()
        await ReadOnly()
        self._check_reset_outputs("while rst_ni was low")

    def _put(self, name, value):
        # inputs are written only when they change, to keep the cycle loop cheap
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def _drive(self, cycle):
        ready = 0
        for port in range(self.num_ports):
            if cycle >= 0 and self.tready_pattern[port](cycle):
                ready |= 1 << port
        self.tready_trace[cycle] = ready
        self._put("tx_tready_i", ready)
        self.rx.drive(cycle)
        self._put("rx_tvalid_i", self.rx.valid)
        self._put("rx_tdata_i", self.rx.data)
        self._put("rx_tkeep_i", self.rx.keep)
        self._put("rx_tlast_i", self.rx.last)
        word = self.credit.drive(cycle)
        self._put("credit_tvalid_i", int(word is not None))
        self._put("credit_tdata_i", word or 0)
        for agent in self.agents:
            agent.drive(cycle)

    def _sample(self, cycle):
        dut = self.dut
        if cycle < 0:
            self._check_reset_outputs("before cycle 0")
        valid = value_of(dut.tx_tvalid_o)
        ready = self.tready_trace[cycle]
        if valid:
            self.tx.sample(cycle, valid, ready, value_of(dut.tx_tdata_o), value_of(dut.tx_tkeep_o), value_of(dut.tx_tlast_o))
        elif any(held is not None for held in self.tx.held):
            self.tx.sample(cycle, 0, ready, 0, 0, 0)

        rx_ready = value_of(dut.rx_tready_o)
        if self.rx.valid & rx_ready:
            for port in range(self.num_ports):
                if (self.rx.valid >> port) & (rx_ready >> port) & 1:
                    self.framers[port].beat(cycle, (self.rx.data >> (BEAT_BITS * port)) & ((1 << BEAT_BITS) - 1),
                                            (self.rx.keep >> (KEEP_BITS * port)) & ((1 << KEEP_BITS) - 1),
                                            (self.rx.last >> port) & 1)
        self.rx.sample(cycle, rx_ready)
        self.rx_ready_last = rx_ready
        credit_ready = value_of(dut.credit_tready_o)
        self.credit.sample(cycle, self.driven.get("credit_tvalid_i", 0), credit_ready)
        ready = rx_ready | (credit_ready << self.num_ports)
        if cycle >= INIT_CYCLES and ready != (1 << (self.num_ports + 1)) - 1 and len(self.ready_drops) < 20:
            self.ready_drops.append((cycle, ready))
        if ready and len(self.ready_rise) <= self.num_ports:
            for bit in range(self.num_ports + 1):
                if (ready >> bit) & 1:
                    self.ready_rise.setdefault(bit, cycle)

        # register port handshakes
        bvalid = value_of(dut.s_axil_bvalid_o)
        if bvalid and self.previous_bvalid_done:
            self.bvalid_cycles.append(cycle)
        self.previous_bvalid_done = (not bvalid) or bool(value_of(dut.s_axil_bready_i))
        if value_of(dut.s_axil_arvalid_i) and value_of(dut.s_axil_arready_o):
            self.read_accept_cycles.append(cycle)
        if value_of(dut.s_axil_awvalid_i) and value_of(dut.s_axil_awready_o):
            self.write_accept_cycles.append(cycle)
        if value_of(dut.s_axil_wvalid_i) and value_of(dut.s_axil_wready_o):
            self.write_data_cycles.append(cycle)
        if value_of(dut.irq_o):
            self.irq_trace.append(cycle)
        for agent in self.agents:
            agent.sample(cycle)

    def _to_fabric(self, record):
        if self.fabric is None:
            return
        header = decode_header(record["data"])
        bank = header.tag // self.flows_per_port if header.tag < self.num_ports * self.flows_per_port else 0
        self.fabric.transmit(record["port"], record["last"], record["data"], bank)
        for due, port, channel, count in self.fabric.take_credits():
            self.credit.add(due, port, channel, count)

    async def wait_cycle(self, cycle: int):
        if self.cycle is not None and self.cycle >= cycle:
            return
        event = Event()
        self.waiters.append((cycle, event))
        await event.wait()
        if self.watchdog_tripped is not None:
            raise CycleWatchdog(f"cycle watchdog tripped at cycle {self.watchdog_tripped}")

    async def wait_cycles(self, count: int):
        await self.wait_cycle((self.cycle or 0) + count)

    def arrivals(self):
        return [cell for framer in self.framers for cell in framer.cells]
