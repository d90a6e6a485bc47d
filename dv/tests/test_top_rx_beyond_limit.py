"""Four ports misdeliver to bank 0 at line rate while snapshot copies claim its reserved slots.

Beyond the misdelivery limit the model predicts the arrival-port counters
exactly, and that every cell of bank 0 is either applied, and counted by class
in bank 0's counters and in its flow, or dropped and counted as OVERRUN of bank
0. It cannot tell which records a full queue drops, so the classes, lost counts
and latencies of a flow are not compared cell by cell, and it does not predict
the content of a snapshot taken beyond the limit. Each flow is fed by one port,
whose records reach the bank in arrival order, so every applied cell is in order
and each drop shows as a lost or open sequence number of its flow.
"""

import pyuvm

from dv.env.jtg_env import JtgTest
from dv.env.rx_support import Injector, echo_credits, read_port_counters, read_rx_flow
from dv.model.receive import (
    CRC_ERROR, FRAMING_ERROR, HEADER_ERROR, LATE_MERGE, MISDELIVERED, OVERRUN, RX_BEYOND, RX_CELLS,
    RX_IN_ORDER, STALE_EPOCH, FlowStats,
)

PARAMETER_SETS = [dict(NUM_PORTS=4, FLOWS_PER_PORT=256, WINDOW=128)]
TIMEOUT_S = 1800

CELL_CYCLES = 2
TRAFFIC_CYCLES = 4000
FLOWS_PER_SENDER = 2
SNAP_LEAD = 300
# The busy sub-bank of a copy is swept only in reserved slots, one row a
# frame, and each of those slots leaves an update in the displaced queue.
COPIES = 2
ARRIVAL_COUNTERS = (HEADER_ERROR, FRAMING_ERROR, CRC_ERROR, STALE_EPOCH, MISDELIVERED, RX_CELLS)


@pyuvm.test()
class HoldAtBankZero(JtgTest):
    """Every port sends back-to-back cells of bank 0 through snapshot copies: each cell counted once."""

    CYCLE_LIMIT = 40_000
    SEED = 77

    def plan(self, injector, start):
        """Two flows a port, all in sub-bank 0 of bank 0, numbered in the order of each port."""
        seq = {}
        for slot in range(TRAFFIC_CYCLES // CELL_CYCLES):
            for port in range(self.env.num_ports):
                tag = 4 * (FLOWS_PER_SENDER * port + slot % FLOWS_PER_SENDER)
                injector.cell(port, start + CELL_CYCLES * slot, tag, seq.get(tag, 0), 64)
                seq[tag] = seq.get(tag, 0) + 1
        self.sent = seq

    async def scenario(self):
        env = self.env
        await self.wait_init()
        echo_credits(self.bench, delay=8)
        injector = Injector(self.bench, env.timebase, env.flows_per_port, seed=self.SEED)
        start = self.cycle + 40
        self.plan(injector, start)
        self.copies = await self.copy_during(start + SNAP_LEAD, start + TRAFFIC_CYCLES)
        await self.bench.wait_cycle(start + TRAFFIC_CYCLES + 64)
        await self.drain()
        self.replay()
        injector.check_schedule(self.scoreboard)
        await self.check_counts()

    async def copy_during(self, first, end):
        """Snapshots one after another from cycle first, each armed once the last is done; returns the copies."""
        regs = self.regs
        busy = regs.map.mask("STATUS", "SNAP_BUSY") | regs.map.mask("STATUS", "SNAP_ARMED")
        done = regs.map.mask("ERR", "SNAP_DONE")
        await self.bench.wait_cycle(first)
        copies = []
        while self.cycle < end:
            time = self.env.timebase.time(self.cycle + 40)
            await regs.write64("SNAP_TIME_LO", time)
            fired = self.env.timebase.fire_cycle(await regs.control("ARM_SNAPSHOT"), time)
            await self.bench.wait_cycle(fired + 1)
            while (await regs.status()) & busy:
                await self.bench.wait_cycles(32)
            err = await regs.read("ERR")
            self.scoreboard.expect(err & done, f"ERR {err:#x} without SNAP_DONE after the copy of cycle {fired}")
            await regs.write("ERR", done)
            copies.append((fired, self.cycle))
        return copies

    async def check_counts(self):
        env = self.env
        board = self.scoreboard
        analyzer = env.analyzer
        values = await read_port_counters(self.regs, env.num_ports)
        for port in range(env.num_ports):
            for ident in ARRIVAL_COUNTERS:
                board.check_port_counter(port, ident, values[port][ident], analyzer)
        for port in range(1, env.num_ports):
            for ident in range(RX_IN_ORDER, LATE_MERGE + 1):
                if ident not in ARRIVAL_COUNTERS:
                    board.expect(values[port][ident] == 0, f"port {port} counter {ident} is {values[port][ident]}")

        # every cell applied once in its flow and class, or counted as an overrun
        applied = sum(values[0][RX_IN_ORDER:RX_BEYOND + 1])
        overrun = values[0][OVERRUN]
        sent = sum(self.sent.values())
        board.expect(applied + overrun == sent, f"bank 0: {applied} applied + {overrun} overruns, {sent} sent")
        board.expect(overrun == analyzer.overruns(0, applied), f"OVERRUN {overrun}, model {analyzer.overruns(0, applied)}")
        board.expect(values[0][RX_IN_ORDER] == applied, f"bank 0 class counters {values[0][RX_IN_ORDER:RX_BEYOND + 1]}")
        flow_cells = 0
        dropped = 0
        for tag, count in sorted(self.sent.items()):
            words = await self.regs.table_read("STATS_LIVE", tag)
            stats = FlowStats.from_words(words)
            flow_cells += stats.cells
            dropped += count - stats.cells
            board.expect(stats.duplicated == stats.reordered == stats.beyond == 0,
                         f"flow {tag}: cells of one port out of order {stats}")
            board.check_conservation(tag, count, 0, words, await read_rx_flow(self.regs, tag), env.window)
        board.expect(flow_cells == applied, f"bank 0 flows hold {flow_cells} cells, class counters {applied}")
        board.expect(dropped == overrun, f"flows miss {dropped} cells, OVERRUN {overrun}")

        err = await self.regs.read("ERR")
        board.expect(err & self.regs.map.mask("ERR", "SLOW_OVERRUN"), f"ERR {err:#x} without SLOW_OVERRUN")
        board.expect(len(self.copies) >= COPIES, f"only {len(self.copies)} snapshot copies during the traffic")
        board.notes.append(f"bank 0: {applied} cells applied, {overrun} overruns, {values[0][LATE_MERGE]} late merges,"
                           f" copies {self.copies}")
