import random

import pyuvm

from dv.env.axil_driver import take_register_port
from dv.env.jtg_env import JtgTest
from dv.env.rx_support import Injector, check_port_counters, check_receive_flows, echo_credits, read_port_counters
from dv.model.receive import ERR_TABLE, Analyzer, FlowStats

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 900

SNAP_LEAD = 400
TRAFFIC_AFTER = 1500
LENGTHS = (64, 64, 96, 128, 256)


async def start_injection(test):
    """Waits for the initialization and sets up the seeded stimulus, with credits echoed back."""
    env = test.env
    test.random = random.Random(test.SEED)
    await test.wait_init()
    echo_credits(test.bench, delay=8)
    test.injector = Injector(test.bench, env.timebase, env.flows_per_port, seed=test.SEED)


@pyuvm.test()
class ClearDuringSnapshot(JtgTest):
    """A statistics clear while SNAP_BUSY is set is refused; one after the copy clears every live counter."""

    CYCLE_LIMIT = 40_000
    SEED = 81

    def tags(self):
        per_port = self.env.flows_per_port
        return [bank * per_port + local for bank in range(self.env.num_ports) for local in (0, 1, 2, 3, 77)]

    def plan(self, start: int, end: int):
        """Home cells on every port from start to end, numbered in arrival order."""
        per_port = self.env.flows_per_port
        self.sent = {}
        for port in range(self.env.num_ports):
            cycle = start
            home = [tag for tag in self.tags() if tag // per_port == port]
            while True:
                length = self.random.choice(LENGTHS)
                if cycle + (length + 31) // 32 > end:
                    break
                tag = self.random.choice(home)
                cycle = self.injector.cell(port, cycle, tag, self.sent.get(tag, 0), length)
                cycle += self.random.choice((0, 0, 1, 2))
                self.sent[tag] = self.sent.get(tag, 0) + 1

    async def scenario(self):
        env = self.env
        regs = self.regs
        board = self.scoreboard
        await start_injection(self)

        snap_time = env.timebase.time(self.cycle + SNAP_LEAD)
        await regs.write64("SNAP_TIME_LO", snap_time)
        armed = await regs.control("ARM_SNAPSHOT")
        p = env.timebase.fire_cycle(armed, snap_time)
        self.plan(self.cycle + 30, p + TRAFFIC_AFTER)

        # a clear inside the copy: SNAP_BUSY is seen set before and after its BVALID cycle
        busy = regs.map.mask("STATUS", "SNAP_BUSY")
        clearing = regs.map.mask("STATUS", "CLEAR_BUSY")
        while True:
            status, accepted = await regs.read_timed("STATUS")
            if accepted >= p + 2 and status & busy:
                break
            board.expect(accepted < p + 200, f"SNAP_BUSY not seen by cycle {accepted}")
            if accepted >= p + 200:
                return
        refused_at = await regs.control("CLEAR_STATS")
        status, accepted = await regs.read_timed("STATUS")
        board.expect(status & busy, f"SNAP_BUSY clear in cycle {accepted}, so the clear of {refused_at} was not inside the copy")
        board.expect(not status & clearing, f"CLEAR_BUSY set in cycle {accepted} after a refused clear")

        await self.bench.wait_cycle(p + TRAFFIC_AFTER + 16)
        await self.drain()
        await regs.wait_status_clear("SNAP_BUSY")
        self.replay()
        analyzer = env.analyzer
        board.expect(not analyzer.clear(snapshot_busy=True), "the model accepted a clear during the copy")
        self.injector.check_schedule(board)
        await self.check_counters(p)

        # a clear once the copy is done and the traffic has settled is taken
        mask = regs.map.mask("ERR", "TABLE")
        err = await regs.read("ERR")
        board.expect(bool(err & mask) == bool(analyzer.errors & 1 << ERR_TABLE),
                     f"ERR {err:#x}: TABLE differs from the model after the refused clear")
        await regs.write("ERR", mask)
        board.expect(analyzer.clear(snapshot_busy=False), "the model refused a clear outside the copy")
        await regs.control("CLEAR_STATS")
        await regs.wait_status_clear("CLEAR_BUSY")
        err = await regs.read("ERR")
        board.expect(not err & mask, f"ERR {err:#x}: TABLE set by a clear outside the copy")
        for tag in self.tags():
            words = await regs.table_read("STATS_LIVE", tag)
            board.check_flow_stats(tag, words, analyzer)
            board.expect(words == FlowStats().to_words(), f"flow {tag} not cleared")
        check_port_counters(board, await read_port_counters(regs, env.num_ports), analyzer)
        await self.check_histograms()

    async def check_counters(self, p: int):
        """Snapshot and live counters against the model, with nothing cleared."""
        env = self.env
        board = self.scoreboard
        analyzer = env.analyzer
        frozen = analyzer.snapshot(self.bench.arrivals(), p, self.model)
        for tag in self.tags():
            board.check_flow_stats(tag, await self.regs.table_read("STATS_SNAP", tag), frozen, "snapshot")
        check_port_counters(board, await read_port_counters(self.regs, env.num_ports, "PORT_SNAP"), frozen, "snapshot")
        await self.check_histograms("HIST_SNAP", frozen)
        await check_receive_flows(self, self.tags(), self.sent)
        check_port_counters(board, await read_port_counters(self.regs, env.num_ports), analyzer)
        await self.check_histograms()


@pyuvm.test()
class SnapshotFiringDuringAClear(JtgTest):
    """Snapshots that fire while a statistics clear runs are refused, and STATUS read in their firing cycle shows no copy."""

    CYCLE_LIMIT = 40_000
    SEED = 83
    # firing cycles after the clear's BVALID cycle
    DELAYS = (1, 2, 3, 4, 9, 17)
    LEAD = 40

    async def bring_up_and_run(self, env):
        self.driver = take_register_port(env)
        await super().bring_up_and_run(env)

    def tags(self):
        per_port = self.env.flows_per_port
        return [bank * per_port + local for bank in range(self.env.num_ports) for local in (0, 5, 200)]

    async def scenario(self):
        env = self.env
        regs = self.regs
        board = self.scoreboard
        await start_injection(self)

        # counters to clear
        per_port = env.flows_per_port
        self.sent = {}
        for port in range(env.num_ports):
            cycle = self.cycle + 30
            for _ in range(40):
                tag = self.random.choice([tag for tag in self.tags() if tag // per_port == port])
                cycle = self.injector.cell(port, cycle, tag, self.sent.get(tag, 0), self.random.choice(LENGTHS)) + 1
                self.sent[tag] = self.sent.get(tag, 0) + 1
        await self.drain()
        self.replay()
        self.injector.check_schedule(board)
        await check_receive_flows(self, self.tags(), self.sent)

        # the snapshot armed ahead of the clear
        self.latency = await self.write_latency()
        for delay in self.DELAYS:
            await self.clear_then_snapshot(delay)

        # both bits in one CONTROL write, with a snapshot time already passed
        for _ in range(2):
            await self.clear_with_snapshot()

        # no refused snapshot copied anything, and every clear was taken
        untouched = Analyzer(env.num_ports, per_port, env.window, env.timebase)
        for tag in self.tags():
            board.check_flow_stats(tag, await regs.table_read("STATS_SNAP", tag), untouched, "snapshot")
            board.check_flow_stats(tag, await regs.table_read("STATS_LIVE", tag), env.analyzer)
        check_port_counters(board, await read_port_counters(regs, env.num_ports, "PORT_SNAP"), untouched, "snapshot")
        check_port_counters(board, await read_port_counters(regs, env.num_ports), env.analyzer)
        for text in self.driver.errors[:5]:
            board.error(text)

    async def write_latency(self) -> int:
        """Cycles from the issue of a write to its BVALID, which every write below keeps."""
        at = self.cycle + 4
        access = self.driver.issue_write(self.regs.address("ERR_MASK"), 0, at)
        await access.done.wait()
        return access.response_cycle - at

    async def settle(self):
        regs = self.regs
        await regs.wait_status_clear("CLEAR_BUSY")
        await regs.wait_status_clear("SNAP_BUSY")
        snap_bits = self.err_bit("SNAP_REFUSED") | self.err_bit("SNAP_DONE") | self.err_bit("TABLE")
        await regs.write("ERR", snap_bits)
        self.env.analyzer.errors &= ~snap_bits

    def expected_status(self, taken: bool) -> int:
        status = self.regs.map.mask("STATUS", "INIT_DONE") | self.regs.map.mask("STATUS", "CLEAR_BUSY")
        return status | (self.regs.map.mask("STATUS", "SNAP_BUSY") if taken else 0)

    async def clear_then_snapshot(self, delay: int):
        env = self.env
        regs = self.regs
        board = self.scoreboard
        await self.settle()
        issue = self.cycle + self.LEAD
        cleared = issue + self.latency
        p = cleared + delay
        await regs.write64("SNAP_TIME_LO", env.timebase.time(p))
        armed = await regs.control("ARM_SNAPSHOT")
        board.expect(env.timebase.fire_cycle(armed, env.timebase.time(p)) == p and self.cycle < issue,
                     f"snapshot for cycle {p} armed too late (BVALID {armed}, now {self.cycle})")
        clear = self.driver.issue_write(regs.address("CONTROL"), regs.map.mask("CONTROL", "CLEAR_STATS"), issue)
        probe = self.driver.issue_read(regs.address("STATUS"), p)
        await self.check_firing(f"snapshot in clear BVALID + {delay}", clear, cleared, probe, p)

    async def clear_with_snapshot(self):
        env = self.env
        regs = self.regs
        await self.settle()
        passed = env.timebase.time(self.cycle)
        await regs.write64("SNAP_TIME_LO", passed)
        issue = self.cycle + self.LEAD
        cleared = issue + self.latency
        p = env.timebase.fire_cycle(cleared, passed)
        both = regs.map.mask("CONTROL", "CLEAR_STATS") | regs.map.mask("CONTROL", "ARM_SNAPSHOT")
        clear = self.driver.issue_write(regs.address("CONTROL"), both, issue)
        probe = self.driver.issue_read(regs.address("STATUS"), p)
        await self.check_firing("clear and snapshot in one CONTROL write", clear, cleared, probe, p)

    async def check_firing(self, what: str, clear, cleared: int, probe, p: int):
        """STATUS in the firing cycle, CLEAR_BUSY after it, then ERR and STATUS until the clear ends."""
        env = self.env
        regs = self.regs
        board = self.scoreboard
        analyzer = env.analyzer
        await clear.done.wait()
        await probe.done.wait()
        board.expect(clear.response_cycle == cleared, f"{what}: clear BVALID in cycle {clear.response_cycle}, aimed at {cleared}")
        board.expect(probe.accepted == p, f"{what}: STATUS read accepted in cycle {probe.accepted}, aimed at {p}")
        status, after = await regs.read_timed("STATUS")
        board.expect(status & regs.map.mask("STATUS", "CLEAR_BUSY"),
                     f"{what}: CLEAR_BUSY clear in cycle {after}, so the snapshot of {p} did not meet the clear")

        # the clear is taken, since no snapshot is busy in its cycle, and the snapshot is refused
        board.expect(analyzer.clear(snapshot_busy=False), f"{what}: the model refused the clear")
        taken = analyzer.snapshot_taken(snapshot_busy=False, clear_busy=True)
        want = self.expected_status(taken)
        board.expect(probe.value == want, f"{what}: STATUS {probe.value:#x} in the firing cycle {p}, expected {want:#x}")

        trace = [(after, status)]
        while trace[-1][1] & regs.map.mask("STATUS", "CLEAR_BUSY") and trace[-1][0] < p + 5000:
            trace.append((await regs.read_timed("STATUS"))[::-1])
        for _ in range(16):
            trace.append((await regs.read_timed("STATUS"))[::-1])
        busy = [cycle for cycle, value in trace if value & regs.map.mask("STATUS", "SNAP_BUSY")]
        board.expect(bool(busy) == taken, f"{what}: SNAP_BUSY read set in cycles {busy[:3]} after the firing in {p}")
        err = await regs.read("ERR")
        snap_bits = self.err_bit("SNAP_REFUSED") | self.err_bit("SNAP_DONE") | self.err_bit("TABLE")
        want = analyzer.errors & snap_bits
        board.expect(err & snap_bits == want, f"{what}: ERR {err:#x} after the clear, expected {want:#x} of {snap_bits:#x}")
