from types import SimpleNamespace

import pyuvm
from cocotb.triggers import ReadOnly

from dv.env.axil_driver import take_register_port
from dv.env.bench import INIT_CYCLES, value_of
from dv.env.jtg_env import JtgTest
from dv.env.regmap import RESET_VALUES
from dv.env.registers import OKAY
from dv.env.rx_support import Injector
from dv.model.emission import NUM_CHANNELS, FlowConfig, Profile, cycles
from dv.model.fabric import FabricSettings
from dv.model.receive import HIST_BINS, LATENCY_MAX, NUM_PORT_COUNTERS

PARAMETER_SETS = [
    dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64),
    dict(NUM_PORTS=4, FLOWS_PER_PORT=64, WINDOW=64),
    dict(NUM_PORTS=2, FLOWS_PER_PORT=512, WINDOW=128),
]
TIMEOUT_S = 900

PORT_REGISTERS = ("TX_CORR_LO", "TX_CORR_HI", "RX_CORR_LO", "RX_CORR_HI", "HIST_BASE_LO", "HIST_BASE_HI",
                  "HIST_SHIFT", "DRAIN_TIME", "RESYNC")
CHANNEL_REGISTERS = ("CREDIT_INIT", "CREDIT_COUNT", "STARVE_TIMEOUT")
PROBE_CHANNEL = 1
PROBE_CEILING = 40
PROBE_RETURN = 5
OVERFLOW_CHANNEL = 6
CLEARED_STATS = [0] * 10 + [LATENCY_MAX & 0xFFFF_FFFF, LATENCY_MAX >> 32] + [0] * 4
RESET_LOW_EDGES = 6


@pyuvm.test()
class ResetInTraffic(JtgTest):
    """Reset asserted with cells, credits and register accesses in flight; the block comes back as from its first reset."""

    CYCLE_LIMIT = 30_000
    FABRIC = FabricSettings(delay=6, jitter=3, credit_delay=4)
    SEED = 17

    async def bring_up_and_run(self, env):
        # every register access of this test is placed in a chosen cycle
        self.driver = take_register_port(env)
        await super().bring_up_and_run(env)

    # traffic, the same in both lives
    def flows(self):
        ports = self.env.num_ports
        per_port = self.env.flows_per_port
        flows = {}
        for port in range(ports):
            base = port * per_port
            flows[base + 3] = FlowConfig(enable=True, tag=base + 20, channel=0, profile=0)
            flows[base + 4] = FlowConfig(enable=True, tag=((port + 1) % ports) * per_port + 21, channel=3,
                                         profile=1, start_offset=2, initial_seq=0x100)
        return flows

    async def program(self, flows):
        await self.write_profile(0, Profile(length=256, a=cycles(12)))
        await self.write_profile(1, Profile(length=96, a=cycles(9.5)))
        await self.apply_profiles()
        await self.setup_flows(flows, credit=16, channels=[0, 3])
        self.bench.tready_pattern[0] = lambda cycle: cycle % 7 != 3
        return await self.start_run(lead=120)

    def probe_tag(self, port):
        return port * self.env.flows_per_port + self.env.flows_per_port - 2

    def probe_cells(self, cycle):
        for port in range(self.env.num_ports):
            self.injector.cell(port, cycle, self.probe_tag(port), 0, 64 + 32 * (port % 3))

    def check_probe_arrivals(self, when, cycle):
        board = self.scoreboard
        for port in range(self.env.num_ports):
            firsts = [arrival.cycle for arrival in self.bench.arrivals() if arrival.port == port]
            board.expect(firsts[:1] == [INIT_CYCLES],
                         f"{when}: receiver {port} took the cell presented in cycle {cycle} in cycles {firsts[:3]},"
                         f" expected {INIT_CYCLES}")

    def check_ready_rise(self, when):
        bench = self.bench
        board = self.scoreboard
        ports = self.env.num_ports
        for bit in range(ports + 1):
            name = f"rx_tready_o[{bit}]" if bit < ports else "credit_tready_o"
            rise = bench.ready_rise.get(bit)
            board.expect(rise == INIT_CYCLES, f"{when}: {name} first high in cycle {rise}, expected {INIT_CYCLES}")
        for cycle, ready in bench.ready_drops[:3]:
            board.error(f"{when}: a receive or credit tready low in cycle {cycle} ({ready:#x})")

    def check_access(self, access, name, want, when):
        board = self.scoreboard
        board.notes.append(f"{when}: {name} presented in cycle {access.issue}, accepted {access.accepted},"
                           f" answered in {access.response_cycle}")
        board.expect(not access.abandoned and access.resp == OKAY,
                     f"{when}: {name} access presented in cycle {access.issue} answered {access.resp}")
        board.expect(access.accepted is not None and access.accepted >= access.issue,
                     f"{when}: {name} accepted in cycle {access.accepted}, presented in {access.issue}")
        if want is not None and not access.write:
            board.expect(access.value == want(access.accepted),
                         f"{when}: {name} read {access.value:#x} accepted in cycle {access.accepted},"
                         f" expected {want(access.accepted):#x}")

    def init_done(self, accepted):
        return self.regs.map.mask("STATUS", "INIT_DONE") if accepted >= INIT_CYCLES else 0

    async def scenario(self):
        env = self.env
        regs = self.regs
        bench = self.bench
        board = self.scoreboard
        last = env.num_ports - 1
        overflow = regs.map.mask("ERR", "CREDIT_OVERFLOW")
        self.injector = Injector(bench, env.timebase, env.flows_per_port, seed=self.SEED)

        # first life: an access on every port in the first cycle after the sweep
        await self.set_credit(last, PROBE_CHANNEL, PROBE_CEILING)
        self.probe_cells(INIT_CYCLES)
        bench.credit.add(INIT_CYCLES, last, PROBE_CHANNEL, PROBE_RETURN)
        bench.credit.add(INIT_CYCLES, 0, OVERFLOW_CHANNEL, 3)
        read = self.driver.issue_read(regs.address("STATUS"), INIT_CYCLES)
        write = self.driver.issue_write(regs.address("ERR_MASK"), overflow, INIT_CYCLES)
        await read.done.wait()
        await write.done.wait()
        when = "after the sweep"
        self.check_access(read, "STATUS", self.init_done, when)
        self.check_access(write, "ERR_MASK", None, when)
        await bench.wait_cycle(INIT_CYCLES + 200)
        self.check_probe_arrivals(when, INIT_CYCLES)
        self.check_ready_rise(when)
        transfers = bench.credit.transfers
        board.expect([entry[0] for entry in transfers[:1]] == [INIT_CYCLES],
                     f"{when}: credit transfers {transfers[:2]}, the first expected in cycle {INIT_CYCLES}")
        count = await regs.read("CREDIT_COUNT", port=last, channel=PROBE_CHANNEL)
        board.expect(count == PROBE_RETURN, f"{when}: CREDIT_COUNT[{last}][{PROBE_CHANNEL}] {count}")
        board.expect(await regs.read("ERR") == overflow, f"{when}: ERR without CREDIT_OVERFLOW alone")
        board.expect(bool(bench.irq_trace) and bench.irq_trace[0] > transfers[-1][0],
                     f"{when}: irq_o from cycle {bench.irq_trace[:1]}, last return in {transfers[-1][0]}")
        env.analyzer.process(bench.arrivals())
        for port in range(env.num_ports):
            tag = self.probe_tag(port)
            board.check_flow_stats(tag, await regs.table_read("STATS_LIVE", tag), env.analyzer)

        # registers away from their reset values, a run, a snapshot and an armed stop
        await self.set_inc(0x0002_0000_0000_0001)
        await self.step_time(1 << 30)
        for port in range(env.num_ports):
            await self.set_tx_corr(port, 1000 + port)
            await self.set_rx_corr(port, -77)
            await self.set_histogram(port, 1000, 10)
            await regs.write("DRAIN_TIME", 33, port=port)
            await self.set_starve_timeout(port, 7, 5000)
        flows = self.flows()
        n0 = await self.program(flows)
        await bench.wait_cycle(n0 + 300)
        await regs.write64("SNAP_TIME_LO", 0)
        await regs.control("ARM_SNAPSHOT")
        await self.stop_run(bench.cycle + 100_000)
        await bench.wait_cycle(n0 + 340)

        # a table command, a write and a read in flight, their responses held back
        for port in range(env.num_ports):
            for channel in range(NUM_CHANNELS):
                bench.credit.add(bench.cycle + 2, port, channel, 1)
        await regs.write("TBL_INDEX", self.probe_tag(0))
        self.driver.bready = False
        self.driver.rready = False
        held_write = self.driver.issue_write(regs.address("TBL_CMD"), regs.map.table("STATS_LIVE"))
        held_read = self.driver.issue_read(regs.address("ID"))
        await bench.wait_cycles(4)
        await ReadOnly()
        pending = self.driver.pending_response()
        board.expect(pending == dict(write=True, read=True), f"responses waiting before the reset: {pending}")
        board.expect(value_of(bench.dut.irq_o) == 1, "irq_o low before the reset")

        found = await bench.reset(RESET_LOW_EDGES, when=self.mid_traffic, tries=400)
        first = self.snapshot_life()
        board.expect(found, f"no cycle with cells in flight on every port and a credit waiting by {bench.reset_cycle}")
        board.notes.append(f"reset asserted in cycle {bench.reset_cycle}, run cycle {bench.reset_cycle - n0}")
        board.expect(held_write.abandoned and held_read.abandoned, "a held access was answered before the reset")

        # second life: an access on every port in the first cycle after the reset
        env.renew()
        self.injector = Injector(bench, env.timebase, env.flows_per_port, seed=self.SEED + 1)
        self.probe_cells(0)
        bench.credit.add(0, last, PROBE_CHANNEL, PROBE_RETURN)
        self.driver.bready = True
        self.driver.rready = True
        read = self.driver.issue_read(regs.address("STATUS"), 0)
        write = self.driver.issue_write(regs.address("CREDIT_INIT", port=last, channel=PROBE_CHANNEL), PROBE_CEILING, 0)
        env.emitter.credit_init[last][PROBE_CHANNEL] = PROBE_CEILING
        self.check_first_life(first)
        await read.done.wait()
        await write.done.wait()
        when = "after the reset"
        self.check_access(read, "STATUS", self.init_done, when)
        self.check_access(write, "CREDIT_INIT", None, when)
        edge = self.driver.issue_read(regs.address("STATUS"), INIT_CYCLES - 1)
        await edge.done.wait()
        self.check_access(edge, "STATUS", self.init_done, "at the end of the sweep")
        await bench.wait_cycle(INIT_CYCLES + 200)
        self.check_probe_arrivals(when, 0)
        self.check_ready_rise(when)
        transfers = bench.credit.transfers
        board.expect([entry[0] for entry in transfers] == [INIT_CYCLES],
                     f"{when}: credit transfers {transfers}, one expected in cycle {INIT_CYCLES}")
        await self.check_reset_state(flows, last)

        # the same traffic, checked against the model
        n0 = await self.program(flows)
        await bench.wait_cycle(n0 + 600)
        await self.drain(stop_at=self.cycle + 30)
        await bench.wait_cycles(160)
        self.replay()
        self.check_transmit()
        await self.check_flows(flows)
        for port in range(env.num_ports):
            tag = self.probe_tag(port)
            board.check_flow_stats(tag, await regs.table_read("STATS_LIVE", tag), env.analyzer)
        await self.check_ports()
        await self.check_histogram_bins()
        await self.check_credit_counts(exact=True)
        for text in self.driver.errors[:5]:
            board.error(text)

    def mid_traffic(self):
        """Every transmitter and one receiver inside a cell, and a credit return waiting."""
        bench = self.bench
        cycle = bench.cycle
        valid = value_of(bench.dut.tx_tvalid_o)
        for port in range(self.env.num_ports):
            beats = bench.tx.beats[port]
            if not (valid >> port) & 1 or not beats or beats[0][0] >= cycle:
                return False
        receiving = any(bench.rx.current[port] is not None and bench.rx.index[port] >= 2
                        for port in range(self.env.num_ports))
        return receiving and bool(bench.driven.get("credit_tvalid_i"))

    async def check_histogram_bins(self):
        """Every bin the model counted into and every ninth bin of each live histogram."""
        analyzer = self.env.analyzer
        for port in range(self.env.num_ports):
            want = analyzer.histogram[port]
            for index in sorted({index for index in range(HIST_BINS) if want[index] or index % 9 == 0}):
                count = (await self.regs.table_read("HIST_LIVE", HIST_BINS * port + index, 1))[0]
                self.scoreboard.expect(count == want[index],
                                       f"live histogram {port} bin {index}: {count}, model {want[index]}")

    def snapshot_life(self):
        """What the first life leaves for its own check once the reset has cut it."""
        env = self.env
        return SimpleNamespace(bench_tx=self.bench.tx, credit=self.bench.credit, emitter=env.emitter,
                               timebase=env.timebase, tx_corr=list(env.tx_corr),
                               tready=dict(self.bench.tready_trace))

    def check_first_life(self, life):
        """Cells completed before the reset against the model run up to the cut cycle."""
        board = self.scoreboard
        cut = self.bench.reset_cycle
        emitter = life.emitter
        emitter.tready = lambda port, cycle: (life.tready.get(cycle, 0) >> port) & 1
        for cycle, port, channel, count in life.credit.transfers:
            if cycle < cut:
                emitter.add_return(cycle, port, channel, count)
        emitter.run_until(cut)
        complete = [cell for cell in emitter.sent if len(cell.beat_accepts) == cell.beats and cell.beat_accepts[-1] < cut]
        observed = [[record for record in cells if record["last"] < cut] for cells in life.bench_tx.cells]
        first_beats = [[entry for entry in entries if entry[0] < cut] for entries in life.bench_tx.first_beats]
        errors = len(board.errors)
        board.check_transmit(SimpleNamespace(num_ports=emitter.num_ports, sent=complete), observed, life.timebase,
                             life.tx_corr, first_beats)
        if len(board.errors) > errors:
            board.error(f"cells before the reset in cycle {cut} differ from the model")
        board.expect(all(observed), f"a port sent no cell before the reset: {[len(cells) for cells in observed]}")

    async def check_reset_state(self, flows, last):
        """Registers at their reset values and tables as the sweep leaves them."""
        env = self.env
        regs = self.regs
        board = self.scoreboard
        when = "after the reset"
        board.expect(not self.bench.irq_trace, f"{when}: irq_o high in cycle {self.bench.irq_trace[:1]}")
        for name, value in RESET_VALUES.items():
            if name == "STATUS":
                value = regs.map.mask("STATUS", "INIT_DONE")
            got = await regs.read(name)
            board.expect(got == value, f"{when}: {name} {got:#x}, reset value {value:#x}")
        for number in range(16):
            got = await regs.read("TBL_DATA", index=number)
            board.expect(got == 0, f"{when}: TBL_DATA{number} {got:#x}")
        low, accepted = await regs.read_timed("TIME_LO")
        board.expect(low == env.timebase.time(accepted) & 0xFFFF_FFFF,
                     f"{when}: TIME_LO {low:#x} in cycle {accepted}, model {env.timebase.time(accepted) & 0xFFFF_FFFF:#x}")
        board.expect(await regs.read("TIME_HI") == env.timebase.time(accepted) >> 32, f"{when}: TIME_HI")
        for port in range(env.num_ports):
            for name in PORT_REGISTERS:
                got = await regs.read(name, port=port)
                board.expect(got == 0, f"{when}: {name}[{port}] {got:#x}")
            for channel in range(NUM_CHANNELS):
                for name in CHANNEL_REGISTERS:
                    want = 0
                    if (port, channel) == (last, PROBE_CHANNEL) and name != "STARVE_TIMEOUT":
                        want = PROBE_CEILING if name == "CREDIT_INIT" else PROBE_RETURN
                    got = await regs.read(name, port=port, channel=channel)
                    board.expect(got == want, f"{when}: {name}[{port}][{channel}] {got}, expected {want}")

        # tables the first life wrote or counted into
        for flow, config in flows.items():
            words = await regs.table_read("TX_FLOW", flow, 6)
            board.expect(words == [0] * 6, f"{when}: transmit flow {flow} {words}")
            words = await regs.table_read("SLIP", flow, 4)
            board.expect(words == [0] * 4, f"{when}: slip counters of flow {flow} {words}")
            for table in ("STATS_LIVE", "STATS_SNAP"):
                words = await regs.table_read(table, config.tag)
                board.expect(words == CLEARED_STATS, f"{when}: {table} of flow {config.tag} {words}")
            words = await regs.table_read("RX_FLOW", config.tag, 5)
            bitmap = sum(word << (32 * index) for index, word in enumerate(words[1:]))
            mask = (1 << env.window) - 1
            board.expect(words[0] == 0 and bitmap & mask == mask,
                         f"{when}: receive flow {config.tag} next {words[0]:#x} bitmap {bitmap:#x}")
        for index in (0, 1, 64, 65):
            words = await regs.table_read("PROFILE", index, 8)
            board.expect(words == [0] * 8, f"{when}: profile entry {index} {words}")
        for port in range(env.num_ports):
            for ident in range(NUM_PORT_COUNTERS):
                words = await regs.table_read("PORT_SNAP", NUM_PORT_COUNTERS * port + ident, 2)
                board.expect(words == [0, 0], f"{when}: snapshot port counter {port}.{ident} {words}")
            for index in range(0, HIST_BINS, 9):
                count = (await regs.table_read("HIST_SNAP", HIST_BINS * port + index, 1))[0]
                board.expect(count == 0, f"{when}: snapshot histogram {port} bin {index} {count}")


@pyuvm.test()
class ResetDuringSweep(JtgTest):
    """Reset while the sweep runs and a table write waits for it; the sweep starts again in full."""

    CYCLE_LIMIT = 4_000
    SEED = 19

    async def bring_up_and_run(self, env):
        self.driver = take_register_port(env)
        await super().bring_up_and_run(env)

    async def scenario(self):
        env = self.env
        regs = self.regs
        bench = self.bench
        board = self.scoreboard
        tag = env.flows_per_port + 5
        busy = regs.map.mask("TBL_CMD", "BUSY")

        # a receive flow write held by the sweep, and a cell and a credit return waiting for tready
        await regs.write("TBL_DATA", 0x0BAD_0001, index=0)
        await regs.write("TBL_INDEX", tag)
        await regs.write("TBL_CMD", regs.map.table("RX_FLOW") | regs.map.mask("TBL_CMD", "WRITE"))
        board.expect(await regs.read("TBL_CMD") & busy, "a table write during the sweep did not wait")
        injector = Injector(bench, env.timebase, env.flows_per_port, seed=self.SEED)
        injector.cell(1, bench.cycle + 4, tag, 0, 64)
        bench.credit.add(bench.cycle + 4, 0, 2, 1)
        await bench.wait_cycle(INIT_CYCLES // 2)
        await bench.reset(RESET_LOW_EDGES)
        board.notes.append(f"reset asserted in cycle {bench.reset_cycle} of the sweep")

        env.renew()
        edge = self.driver.issue_read(regs.address("STATUS"), INIT_CYCLES - 1)
        await edge.done.wait()
        init_done = regs.map.mask("STATUS", "INIT_DONE") if edge.accepted >= INIT_CYCLES else 0
        board.expect(edge.resp == OKAY and edge.value == init_done,
                     f"STATUS {edge.value:#x} read in cycle {edge.accepted} of the new sweep")
        await bench.wait_cycle(INIT_CYCLES + 20)
        ports = env.num_ports
        for bit in range(ports + 1):
            name = f"rx_tready_o[{bit}]" if bit < ports else "credit_tready_o"
            rise = bench.ready_rise.get(bit)
            board.expect(rise == INIT_CYCLES, f"{name} first high in cycle {rise} after the reset, expected {INIT_CYCLES}")
        board.expect(await regs.read("TBL_CMD") == 0, "TBL_CMD not at its reset value")
        words = await regs.table_read("RX_FLOW", tag, 3)
        board.expect(words == [0, 0xFFFF_FFFF, 0xFFFF_FFFF], f"receive flow {tag} after the new sweep {words}")
        board.expect(await regs.read("CREDIT_COUNT", port=0, channel=2) == 0, "CREDIT_COUNT[0][2] after the reset")
        board.expect(not bench.reset_low_outputs, f"outputs high in reset: {bench.reset_low_outputs[:3]}")
        for text in self.driver.errors[:5]:
            board.error(text)
