import pyuvm

from dv.env.jtg_env import JtgTest
from dv.env.rx_support import RECEIVE_ERRORS, Injector, echo_credits, read_port_counters
from dv.model.receive import (
    CRC_ERROR, FRAMING_ERROR, HEADER_ERROR, LATE_MERGE, MISDELIVERED, OVERRUN, RX_BEYOND, RX_CELLS,
    RX_IN_ORDER, STALE_EPOCH, FlowStats,
)

PARAMETER_SETS = [dict(NUM_PORTS=8, FLOWS_PER_PORT=512, WINDOW=64)]
TIMEOUT_S = 1800

CELL_CYCLES = 2
TRAFFIC_CYCLES = 800
OWN_FLOWS = 4
ARRIVAL_COUNTERS = (HEADER_ERROR, FRAMING_ERROR, CRC_ERROR, STALE_EPOCH, MISDELIVERED, RX_CELLS)


@pyuvm.test()
class LateMergeAtBankZero(JtgTest):
    """Every stage of the slow path kept full, so that records for bank 0 reach it after their turn."""

    CYCLE_LIMIT = 20_000
    SEED = 73

    def plan(self, injector, start):
        """Port 0 alternates own cells and misdelivered ones, the other ports misdeliver every cell.

        Each flow is fed by one port, so a late merge changes no class, only the order between flows.
        Ports 1 to 7 send every eighth cell to bank 0 and the rest to the banks beyond it.
        """
        env = self.env
        per_port = env.flows_per_port
        seq = {}
        self.tags = set()
        for slot in range(TRAFFIC_CYCLES // CELL_CYCLES):
            for port in range(env.num_ports):
                if port == 0:
                    bank = 0 if slot % 2 == 0 else 1 + (slot // 2) % (env.num_ports - 1)
                    local = (slot // 2) % OWN_FLOWS if bank == 0 else 32
                elif slot % 8 == port - 1:
                    bank, local = 0, 16 + port
                else:
                    others = [other for other in range(1, env.num_ports) if other != port]
                    bank, local = others[slot % len(others)], 32 + port
                tag = bank * per_port + local
                injector.cell(port, start + CELL_CYCLES * slot, tag, seq.get(tag, 0), 64)
                seq[tag] = seq.get(tag, 0) + 1
                self.tags.add(tag)

    async def scenario(self):
        env = self.env
        await self.wait_init()
        echo_credits(self.bench, delay=8)
        injector = Injector(self.bench, env.timebase, env.flows_per_port, seed=self.SEED)
        self.plan(injector, self.cycle + 40)
        await self.bench.wait_cycle(self.cycle + 40 + TRAFFIC_CYCLES + 64)
        await self.drain()
        self.replay()
        injector.check_schedule(self.scoreboard)
        err = await self.check_counts()
        await self.mask_and_clear(err)

    async def check_counts(self):
        env = self.env
        board = self.scoreboard
        analyzer = env.analyzer
        values = await read_port_counters(self.regs, env.num_ports)
        for port in range(env.num_ports):
            for ident in ARRIVAL_COUNTERS:
                board.check_port_counter(port, ident, values[port][ident], analyzer)

        # every classified cell applied once at its bank or counted as an overrun there
        applied = [sum(row[RX_IN_ORDER:RX_BEYOND + 1]) for row in values]
        flow_cells = [0] * env.num_ports
        for tag in sorted(self.tags):
            stats = FlowStats.from_words(await self.regs.table_read("STATS_LIVE", tag))
            flow_cells[tag // env.flows_per_port] += stats.cells
        for bank in range(env.num_ports):
            board.expect(flow_cells[bank] == applied[bank],
                         f"bank {bank} flows hold {flow_cells[bank]} cells, class counters {applied[bank]}")
            want = analyzer.overruns(bank, applied[bank])
            board.expect(values[bank][OVERRUN] == want, f"OVERRUN of bank {bank} {values[bank][OVERRUN]}, model {want}")

        # only bank 0 applies own records, so only it can see a record after its turn
        merges = [row[LATE_MERGE] for row in values]
        board.notes.append(f"late merges {merges}, overruns {[row[OVERRUN] for row in values]}")
        board.expect(merges[0] > 0, "no late merge at bank 0")
        board.expect(not any(merges[1:]), f"late merges at banks without own traffic: {merges}")

        err = await self.regs.read("ERR")
        receive = sum(self.err_bit(name) for name in RECEIVE_ERRORS)
        want = (analyzer.errors & receive) | self.err_bit("SLOW_OVERRUN") | self.err_bit("LATE_MERGE")
        board.expect(err == want, f"ERR {err:#x}, expected {want:#x}")
        board.expect(not self.bench.irq_trace, f"irq_o high in cycle {self.bench.irq_trace[:1]} with ERR_MASK 0")
        return err

    async def mask_and_clear(self, err):
        regs = self.regs
        board = self.scoreboard
        late = self.err_bit("LATE_MERGE")
        overrun = self.err_bit("SLOW_OVERRUN")

        # the late-merge bit alone into irq_o, and masked out again
        written = await regs.write("ERR_MASK", late)
        await self.irq_follows(written, False, True, "ERR_MASK LATE_MERGE")
        board.expect(await regs.read("IRQ_STATUS") == late, "IRQ_STATUS with ERR_MASK LATE_MERGE")
        written = await regs.write("ERR_MASK", overrun)
        await self.irq_follows(written, True, True, "ERR_MASK SLOW_OVERRUN")
        written = await regs.write("ERR", overrun)
        err &= ~overrun
        await self.irq_follows(written, True, False, "ERR.SLOW_OVERRUN cleared, ERR.LATE_MERGE masked out")
        board.expect(await regs.read("ERR") == err, f"ERR after clearing SLOW_OVERRUN, expected {err:#x}")

        # a zero write keeps the bit, a one clears it and drops irq_o
        written = await regs.write("ERR_MASK", late)
        await self.irq_follows(written, False, True, "ERR_MASK LATE_MERGE again")
        written = await regs.write("ERR", 0)
        await self.irq_follows(written, True, True, "ERR written with 0")
        board.expect(await regs.read("ERR") == err, "ERR changed by writing 0")
        written = await regs.write("ERR", late)
        err &= ~late
        await self.irq_follows(written, True, False, "ERR.LATE_MERGE cleared")
        board.expect(await regs.read("ERR") == err, f"ERR after clearing LATE_MERGE, expected {err:#x}")
        board.expect(await regs.read("IRQ_STATUS") == 0, "IRQ_STATUS after clearing LATE_MERGE")
        await self.bench.wait_cycles(8)
        board.expect(not [when for when in self.bench.irq_trace if when > written], "irq_o high after the clear")
        await regs.write("ERR_MASK", 0)
