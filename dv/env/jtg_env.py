import logging

import cocotb
from cocotb.triggers import SimTimeoutError, with_timeout
from pyuvm import ConfigDB, uvm_env, uvm_test

from dv.model.cell import decode_header
from dv.model.emission import Emitter, FlowConfig, NUM_CHANNELS, Profile, TABLE_WRITE_DELAY
from dv.model.fabric import Fabric, FabricSettings
from dv.model.receive import Analyzer, HIST_BINS, NUM_PORT_COUNTERS
from dv.model.timebase import Correction, TimeBase

from .bench import CLOCK_NS, BeatGaps, Bench, CycleWatchdog, INIT_CYCLES, value_of
from .registers import Registers
from .regmap import RegisterMap
from .scoreboard import Scoreboard

SETTLE_CYCLES = 200
# cycles irq_o is watched after the BVALID cycle of an ERR or ERR_MASK write
IRQ_WATCH = 6


def design_parameters(dut):
    """NUM_PORTS from the port width, the others from the top's parameters."""
    num_ports = len(dut.tx_tvalid_o)
    found = {}
    for name in ("FLOWS_PER_PORT", "WINDOW"):
        try:
            found[name] = value_of(getattr(dut, name))
        except AttributeError:
            found[name] = None
    return num_ports, found["FLOWS_PER_PORT"], found["WINDOW"]


class JtgEnv(uvm_env):
    """Bench, fabric, register layer, reference model and scoreboard."""

    def build_phase(self):
        self.dut = cocotb.top
        self.num_ports, self.flows_per_port, self.window = design_parameters(self.dut)
        self.seed = ConfigDB().get(self, "", "SEED") if ConfigDB().exists(self, "", "SEED") else 1
        settings = ConfigDB().get(self, "", "FABRIC") if ConfigDB().exists(self, "", "FABRIC") else FabricSettings()
        self.fabric = Fabric(self.num_ports, self.window or 64, seed=self.seed, settings=settings)
        gaps = ConfigDB().get(self, "", "BEAT_GAPS") if ConfigDB().exists(self, "", "BEAT_GAPS") else BeatGaps()
        self.bench = Bench(self.dut, self.num_ports, self.flows_per_port or 1, self.fabric, gaps)
        self.scoreboard = Scoreboard("scoreboard", self)
        self.regs = Registers(self.bench, RegisterMap.load())
        logging.getLogger(f"cocotb.{self.dut._name}.s_axil").setLevel(logging.WARNING)
        self.log = logging.getLogger("cocotb.env")

    async def bring_up(self, cycle_limit: int):
        self.regs.on_error = self.scoreboard.error
        self.bench.cycle_limit = cycle_limit
        await self.bench.start()
        if self.flows_per_port is None or self.window is None:
            params = await self.regs.read("PARAMS")
            self.flows_per_port = self.flows_per_port or (params >> 8) & 0xFFFF
            self.window = self.window or params >> 24
            self.bench.flows_per_port = self.flows_per_port
            self.fabric.window = self.window
        self.new_models()

    def new_models(self):
        self.timebase = TimeBase()
        self.emitter = Emitter(self.num_ports, self.flows_per_port)
        self.emitter.tready = lambda port, cycle: (self.bench.tready_trace.get(cycle, 0) >> port) & 1
        self.analyzer = Analyzer(self.num_ports, self.flows_per_port, self.window, self.timebase)
        self.tx_corr = [Correction() for _ in range(self.num_ports)]
        self.sent_flows = set()

    def renew(self):
        """A fresh fabric, bench traffic state and models, for the block as it comes out of a reset."""
        settings = ConfigDB().get(self, "", "FABRIC") if ConfigDB().exists(self, "", "FABRIC") else FabricSettings()
        self.fabric = Fabric(self.num_ports, self.window, seed=self.seed, settings=settings)
        self.bench.clear_traffic(self.fabric)
        self.new_models()


class JtgTest(uvm_test):
    """Base of the top-level tests: bring-up, programming through the model, and the checks."""

    CYCLE_LIMIT = 40_000
    FABRIC = FabricSettings()
    # idle cycles inside received cells; none by default
    BEAT_GAPS = BeatGaps()
    SEED = 1

    def build_phase(self):
        ConfigDB().set(None, "*", "FABRIC", self.FABRIC)
        ConfigDB().set(None, "*", "BEAT_GAPS", self.BEAT_GAPS)
        ConfigDB().set(None, "*", "SEED", self.SEED)
        self.env = JtgEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        # A register access that is never answered would wait past the bench's
        # own watchdog, so the whole run is also bounded in simulated cycles.
        limit = self.CYCLE_LIMIT + 2 * INIT_CYCLES
        try:
            await with_timeout(self.bring_up_and_run(env), limit * CLOCK_NS, "ns")
        except SimTimeoutError:
            self.env.scoreboard.error(f"cycle watchdog: the run did not end within {limit} cycles")
        except CycleWatchdog as failure:
            self.env.scoreboard.error(str(failure))
        except Exception as failure:
            self.env.scoreboard.error(f"{type(failure).__name__}: {failure}")
            raise
        finally:
            self.drop_objection()

    async def bring_up_and_run(self, env):
        await env.bring_up(self.CYCLE_LIMIT)
        self.regs = env.regs
        self.bench = env.bench
        self.scoreboard = env.scoreboard
        await self.scenario()

    def check_phase(self):
        # a four-state run starts from X: every control output is known from reset on
        unknown = [f"{name} unknown {when}" for when, name in self.env.bench.unknown_outputs]
        for text in unknown[:5]:
            self.logger.error(text)
        errors = self.env.scoreboard.errors
        for note in self.env.scoreboard.notes:
            self.logger.info(note)
        assert not unknown, f"{len(unknown)} unknown control outputs, first: {unknown[0]}"
        assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"

    async def scenario(self):
        raise NotImplementedError

    # shortcuts
    @property
    def model(self):
        return self.env.emitter

    @property
    def cycle(self):
        return self.bench.cycle

    def err_bit(self, name):
        return self.regs.map.mask("ERR", name)

    async def irq_levels(self, written):
        """irq_o in the BVALID cycle of a write and the IRQ_WATCH cycles after it."""
        await self.bench.wait_cycle(written + IRQ_WATCH + 1)
        high = set()
        for cycle in reversed(self.bench.irq_trace):
            if cycle < written:
                break
            high.add(cycle)
        return [int(cycle in high) for cycle in range(written, written + IRQ_WATCH + 1)]

    def expect_irq_levels(self, seen, written, before, after, what):
        """irq_o keeps its level in the BVALID cycle of a write and takes the new one from the next cycle."""
        want = [int(before)] + [int(after)] * IRQ_WATCH
        self.scoreboard.expect(seen == want, f"{what}: irq_o {seen} from the BVALID cycle {written}, expected {want}")

    async def irq_follows(self, written, before, after, what):
        self.expect_irq_levels(await self.irq_levels(written), written, before, after, what)

    async def wait_init(self):
        await self.bench.wait_cycle(INIT_CYCLES + 8)
        status = await self.regs.status()
        self.scoreboard.expect(status & self.regs.map.mask("STATUS", "INIT_DONE"), "STATUS.INIT_DONE clear after the sweep")

    # programming, mirrored into the model
    async def write_profile(self, index: int, profile: Profile):
        await self.regs.table_write("PROFILE", index, profile.to_words()[:8])
        # performed by now; the model takes it in this cycle, so a later apply in mid-run sees it
        self.model.write_profile(index, profile, self.cycle)

    async def apply_profiles(self, time: int = 0):
        await self.regs.write64("APPLY_TIME_LO", time)
        bvalid = await self.regs.control("ARM_APPLY")
        fire = self.env.timebase.fire_cycle(bvalid, time)
        self.model.schedule_apply(fire)
        await self.bench.wait_cycle(fire + 1)
        await self.regs.wait_status_clear("APPLY_BUSY")
        return fire

    async def write_flow(self, flow: int, config: FlowConfig):
        await self.regs.table_write("TX_FLOW", flow, config.to_words()[:4])
        self.model.write_flow(flow, config)

    async def timed_flow_write(self, flow: int, config: FlowConfig, at: int = None, written: list = None,
                               after=None):
        """A flow entry write with TBL_CMD issued in cycle at, given to the model by the cycle its TBL_CMD
        write is accepted. Returns the cycles of the issue, of that acceptance and of the first read of
        TBL_CMD that found it idle. With written, the data words last written, a word that has not
        changed is not written again. With after, a coroutine function awaited once the data words and
        the index are written, TBL_CMD is issued as soon as it returns."""
        regs = self.regs
        for number, word in enumerate(config.to_words()[:4]):
            if written is None or written[number] != word:
                await regs.write("TBL_DATA", word, index=number)
                if written is not None:
                    written[number] = word
        await regs.write("TBL_INDEX", flow)
        if at is not None:
            self.scoreboard.expect(self.cycle < at,
                                   f"flow {flow}: entry write wanted in cycle {at}, ready in {self.cycle}")
            await self.bench.wait_cycle(at)
        if after is not None:
            await after()
        issued = self.cycle
        self.bench.write_accept_cycles.clear()
        self.bench.write_data_cycles.clear()
        await regs.write("TBL_CMD", regs.map.table("TX_FLOW") | regs.map.mask("TBL_CMD", "WRITE"))
        handshakes = [cycles[0] for cycles in (self.bench.write_accept_cycles, self.bench.write_data_cycles) if cycles]
        self.scoreboard.expect(len(handshakes) == 2, f"flow {flow}: TBL_CMD write without both handshakes")
        accepted = max(handshakes, default=issued)
        self.command_lag = accepted - issued
        self.model.schedule_flow_command(accepted, flow, config)
        busy = regs.map.mask("TBL_CMD", "BUSY")
        while True:
            value, idle = await regs.read_timed("TBL_CMD")
            if not value & busy:
                break
        self.scoreboard.expect(not value & regs.map.mask("TBL_CMD", "ERROR"), f"flow {flow}: entry write failed")
        return issued, accepted, idle

    def command_lead(self):
        """Cycles from the issue of a TBL_CMD write to the earliest cycle its flow write can be performed."""
        return getattr(self, "command_lag", 1) + TABLE_WRITE_DELAY

    async def write_rx_flow(self, flow: int, next_seq: int):
        await self.regs.table_write("RX_FLOW", flow, [next_seq])
        self.env.analyzer.write_rx_flow(flow, next_seq)

    async def set_credit(self, port: int, channel: int, value: int):
        await self.regs.write("CREDIT_INIT", value, port=port, channel=channel)
        self.model.credit_init[port][channel] = value

    async def write_credit_init(self, port: int, channel: int, value: int) -> int:
        """A CREDIT_INIT write that meets traffic, given to the model as the ceiling from the cycle in which
        BVALID of the write is first asserted. Returns that cycle."""
        bvalid = await self.regs.write("CREDIT_INIT", value, port=port, channel=channel)
        self.model.schedule_credit_init(bvalid, port, channel, value)
        return bvalid

    async def set_starve_timeout(self, port: int, channel: int, value: int):
        await self.regs.write("STARVE_TIMEOUT", value, port=port, channel=channel)
        self.model.starve_timeout[port][channel] = value

    async def set_tx_corr(self, port: int, value: int):
        """Both halves, low first. Returns the BVALID cycles of the two writes."""
        value &= (1 << 64) - 1
        low = await self.write_tx_corr(port, 0, value)
        high = await self.write_tx_corr(port, 1, value >> 32)
        return low, high

    async def write_tx_corr(self, port: int, half: int, word: int):
        """One half of TX_CORR, given to the model by the cycle in which BVALID is first asserted."""
        bvalid = await self.regs.write("TX_CORR_HI" if half else "TX_CORR_LO", word & 0xFFFF_FFFF, port=port)
        self.env.tx_corr[port].write(half, bvalid, word)
        return bvalid

    async def set_rx_corr(self, port: int, value: int):
        await self.regs.write64("RX_CORR_LO", value & ((1 << 64) - 1), port=port)
        self.env.analyzer.rx_corr[port] = value

    async def set_histogram(self, port: int, base: int, shift: int):
        await self.regs.write64("HIST_BASE_LO", base, port=port)
        await self.regs.write("HIST_SHIFT", shift, port=port)
        self.env.analyzer.hist_base[port] = base
        self.env.analyzer.hist_shift[port] = shift

    async def start_run(self, lead: int = 300):
        """Arms the start for lead cycles ahead; returns the model's first run cycle n0."""
        time = self.env.timebase.time(self.cycle + lead)
        await self.regs.write64("START_TIME_LO", time)
        bvalid = await self.regs.control("ARM_START")
        fire = self.env.timebase.fire_cycle(bvalid, time)
        self.model.schedule_start(fire)
        self.start_fire = fire
        self.n0 = fire + self.env.flows_per_port + 16
        return self.n0

    async def stop_run(self, at_cycle: int):
        time = self.env.timebase.time(at_cycle)
        await self.regs.write64("STOP_TIME_LO", time)
        bvalid = await self.regs.control("ARM_STOP")
        fire = self.env.timebase.fire_cycle(bvalid, time)
        self.model.schedule_stop(fire)
        self.stop_fire = fire
        return fire

    async def step_time(self, value: int):
        await self.regs.write64("STEP_LO", value & ((1 << 64) - 1))
        bvalid = await self.regs.control("APPLY_STEP")
        self.env.timebase.write_step(bvalid, value)
        return bvalid

    async def set_inc(self, value: int):
        await self.regs.write("INC_FRAC", value & 0xFFFF_FFFF)
        bvalid = await self.regs.write("INC_INT", value >> 32)
        self.env.timebase.write_inc(bvalid, value)
        return bvalid

    async def drain(self, stop_at: int = None, quiet: int = SETTLE_CYCLES):
        """Stops the run, flushes the fabric and waits until every counter has settled."""
        if stop_at is not None:
            await self.stop_run(stop_at)
            await self.bench.wait_cycle(self.stop_fire + 1)
            await self.regs.wait_status_clear("RUNNING", limit=self.env.flows_per_port + 4000)
        self.env.fabric.flush(self.cycle)
        while not (self.bench.rx.idle() and self.bench.credit.idle()):
            await self.bench.wait_cycles(16)
        await self.bench.wait_cycles(quiet)
        self.end_cycle = self.cycle

    async def setup_flows(self, flows, credit: int = 64, channels=range(8)):
        """Flow entries, their receive flows at the first sequence, and credit on every port and channel."""
        for port in range(self.env.num_ports):
            for channel in channels:
                await self.set_credit(port, channel, credit)
        for flow, config in flows.items():
            await self.write_flow(flow, config)
            if config.initial_seq:
                await self.write_rx_flow(config.tag, config.initial_seq)

    # model replay
    def replay(self):
        """Runs the transmit model over the inputs the bench drove and the receive model over the arrivals."""
        emitter = self.model
        for cycle, port, channel, count in self.bench.credit.transfers:
            emitter.add_return(cycle, port, channel, count)
        emitter.run_until(self.end_cycle)
        self.env.analyzer.process(self.bench.arrivals())
        self.env.analyzer.add_transmit(emitter)

    # checks
    def check_transmit(self):
        env = self.env
        self.scoreboard.check_transmit(self.model, self.bench.tx.cells, env.timebase, env.tx_corr, self.bench.tx.first_beats)
        self.scoreboard.check_not_early(self.model, self.bench.tx.cells)
        for cycle, port, text in self.bench.tx.protocol_errors[:5]:
            self.scoreboard.error(f"port {port} cycle {cycle}: {text}")
        for when, name in self.bench.reset_low_outputs[:5]:
            self.scoreboard.error(f"{name} high {when}")

    def first_differences(self, limit: int = 4):
        """The earliest cells at which a tag's sent cells part from the model's, as text."""
        found = []
        for port in range(self.env.num_ports):
            seen, wanted = {}, {}
            for record in self.bench.tx.cells[port]:
                header = decode_header(record["data"])
                seen.setdefault(header.tag, []).append((header.seq, record["first"], len(record["data"])))
            for cell in self.model.sent:
                if cell.port == port:
                    wanted.setdefault(cell.tag, []).append((cell.seq, cell.first_accept, cell.length))
            for tag in sorted(set(seen) | set(wanted)):
                sent, model = seen.get(tag, []), wanted.get(tag, [])
                for index in range(max(len(sent), len(model))):
                    got = sent[index] if index < len(sent) else None
                    want = model[index] if index < len(model) else None
                    if got != want:
                        cycle = min(item[1] for item in (got, want) if item is not None)
                        found.append((cycle, f"port {port} tag {tag} cell {index}: sent (seq, first beat, length)"
                                             f" {got}, model {want}"))
                        break
        return [text for _, text in sorted(found)[:limit]]

    def sent_by_tag(self):
        counts = {}
        for port_cells in self.bench.tx.cells:
            for record in port_cells:
                tag = int.from_bytes(record["data"][0:2], "little")
                counts[tag] = counts.get(tag, 0) + 1
        return counts

    async def check_flows(self, flows, conservation: bool = True):
        """Statistics of each flow's receive tag, its slip counters and the conservation of cells."""
        analyzer = self.env.analyzer
        sent = self.sent_by_tag()
        for flow in flows:
            tag = self.model.flows[flow].config.tag
            words = await self.regs.table_read("STATS_LIVE", tag)
            self.scoreboard.check_flow_stats(tag, words, analyzer)
            slip = await self.regs.table_read("SLIP", flow, 4)
            self.scoreboard.check_slips(flow, slip, self.model)
            if conservation:
                rx_words = await self.regs.table_read("RX_FLOW", tag, 5)
                self.scoreboard.check_conservation(tag, sent.get(tag, 0), analyzer.initial_sequence.get(tag, 0),
                                                   words, rx_words, self.env.window)

    async def check_ports(self, table: str = "PORT_LIVE", analyzer=None):
        analyzer = analyzer or self.env.analyzer
        for port in range(self.env.num_ports):
            for ident in range(NUM_PORT_COUNTERS):
                words = await self.regs.table_read(table, 16 * port + ident, 2)
                self.scoreboard.check_port_counter(port, ident, words[0] | (words[1] << 32), analyzer,
                                                   "live" if table == "PORT_LIVE" else "snapshot")

    async def check_histograms(self, table: str = "HIST_LIVE", analyzer=None, ports=None):
        analyzer = analyzer or self.env.analyzer
        for port in ports if ports is not None else range(self.env.num_ports):
            counts = []
            for index in range(HIST_BINS):
                counts.append((await self.regs.table_read(table, HIST_BINS * port + index, 1))[0])
            self.scoreboard.check_histogram(port, counts, analyzer, "live" if table == "HIST_LIVE" else "snapshot")

    async def check_credit_counts(self, exact: bool = False):
        for port in range(self.env.num_ports):
            model = self.model.credits_at(self.cycle, port)
            for channel in range(NUM_CHANNELS):
                value = await self.regs.read("CREDIT_COUNT", port=port, channel=channel)
                self.scoreboard.check_credit(port, channel, value & 0xFFF, self.model.credit_init[port][channel],
                                             model[channel] if exact else None)
