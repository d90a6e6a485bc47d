import random

import pyuvm

from dv.env.jtg_env import JtgTest
from dv.env.rx_support import Injector, check_port_counters, check_receive_flows, echo_credits, read_port_counters
from dv.model.receive import ERR_TABLE, FlowStats

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 900

SNAP_LEAD = 400
TRAFFIC_AFTER = 1500
LENGTHS = (64, 64, 96, 128, 256)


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
        self.random = random.Random(self.SEED)
        await self.wait_init()
        echo_credits(self.bench, delay=8)
        self.injector = Injector(self.bench, env.timebase, env.flows_per_port, seed=self.SEED)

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
