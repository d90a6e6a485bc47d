import pyuvm

from dv.env.jtg_env import JtgTest
from dv.env.rx_support import Injector, echo_credits, read_port_counters
from dv.model.receive import (
    CRC_ERROR, FRAMING_ERROR, HEADER_ERROR, LATE_MERGE, MISDELIVERED, OVERRUN, RX_BEYOND, RX_CELLS,
    RX_IN_ORDER, STALE_EPOCH, FlowStats,
)

PARAMETER_SETS = [dict(NUM_PORTS=8, FLOWS_PER_PORT=512, WINDOW=64)]
TIMEOUT_S = 1800

CELL_CYCLES = 2
TRAFFIC_CYCLES = 3000
FLOWS_USED = 4
ARRIVAL_COUNTERS = (HEADER_ERROR, FRAMING_ERROR, CRC_ERROR, STALE_EPOCH, MISDELIVERED, RX_CELLS)


@pyuvm.test()
class OverloadOneBank(JtgTest):
    """Every port sends back-to-back cells of bank 0 far beyond the misdelivery limit: every drop is counted."""

    CYCLE_LIMIT = 40_000
    SEED = 71

    async def scenario(self):
        env = self.env
        await self.wait_init()
        echo_credits(self.bench, delay=8)
        injector = Injector(self.bench, env.timebase, env.flows_per_port, seed=self.SEED)

        # sequences follow arrival order, so a flow's cells are in order where none is dropped
        start = self.cycle + 40
        seq = [0] * FLOWS_USED
        for slot in range(TRAFFIC_CYCLES // CELL_CYCLES):
            for port in range(env.num_ports):
                tag = (slot + port) % FLOWS_USED
                injector.cell(port, start + CELL_CYCLES * slot, tag, seq[tag], 64)
                seq[tag] += 1
        await self.bench.wait_cycle(start + TRAFFIC_CYCLES + 64)
        await self.drain()
        self.replay()
        injector.check_schedule(self.scoreboard)
        await self.check_counts()

    async def check_counts(self):
        env = self.env
        board = self.scoreboard
        analyzer = env.analyzer
        values = await read_port_counters(self.regs, env.num_ports)

        # the bank's own count of applied cells, from its class counters and from its flows
        applied = sum(values[0][RX_IN_ORDER:RX_BEYOND + 1])
        flow_cells = 0
        for tag in range(FLOWS_USED):
            flow_cells += FlowStats.from_words(await self.regs.table_read("STATS_LIVE", tag)).cells
        board.expect(flow_cells == applied, f"bank 0 flows hold {flow_cells} cells, class counters {applied}")

        overrun = values[0][OVERRUN]
        want = analyzer.overruns(0, applied)
        board.expect(overrun == want, f"OVERRUN of bank 0 {overrun}, model {want}")
        board.expect(overrun > 255, f"OVERRUN of bank 0 only {overrun}")
        board.notes.append(f"bank 0: {applied} cells applied, {overrun} overruns, {values[0][LATE_MERGE]} late merges")

        for port in range(env.num_ports):
            for ident in ARRIVAL_COUNTERS:
                board.check_port_counter(port, ident, values[port][ident], analyzer)
        for port in range(1, env.num_ports):
            for ident in range(RX_IN_ORDER, LATE_MERGE + 1):
                if ident in ARRIVAL_COUNTERS:
                    continue
                board.expect(values[port][ident] == 0, f"port {port} counter {ident} is {values[port][ident]}")

        err = await self.regs.read("ERR")
        board.expect(err & self.regs.map.mask("ERR", "SLOW_OVERRUN"), f"ERR {err:#x} without SLOW_OVERRUN")
