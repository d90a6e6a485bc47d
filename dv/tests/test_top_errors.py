import pyuvm

from dv.env.jtg_env import JtgTest
from dv.env.rx_support import BAD_LENGTH, FLIP_HEADER, FLIP_TRAILER, STALE, Injector
from dv.model.emission import FlowConfig, Profile, cycles
from dv.model.receive import (
    CRC_ERROR, CREDIT_OVERFLOW, FRAMING_ERROR, HEADER_ERROR, LATE_MERGE, NUM_PORT_COUNTERS, OVERRUN, STALE_EPOCH,
)

PARAMETER_SETS = [
    dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64),
    dict(NUM_PORTS=4, FLOWS_PER_PORT=64, WINDOW=64),
]
TIMEOUT_S = 600

ERR_BITS = ("CREDIT_OVERFLOW", "CREDIT_STARVED", "SLOW_OVERRUN", "LATE_MERGE", "SNAP_REFUSED", "SNAP_DONE", "TABLE",
            "HEADER", "FRAMING", "CRC", "STALE")
# cycles for a receive error to reach ERR, the bound on live counters
COUNT_DELAY = 160
OVERLOAD_CELLS = 160
# cycles after the N-th consecutive starving cycle in which irq_o rises
STARVED_IRQ_DELAY = 3


@pyuvm.test()
class ErrorBitsAndInterrupt(JtgTest):
    """Every ERR bit raised by its own cause, then masked into irq_o and cleared one by one, with irq_o
    checked in the cycle it follows each write and a starvation."""

    CYCLE_LIMIT = 20_000
    SEED = 23

    def irq_low_since(self, cycle):
        return not [when for when in self.bench.irq_trace if when >= cycle]

    async def raised(self, name, before, cause):
        """ERR after a cause, which must add exactly the named bit while irq_o stays low."""
        regs = self.regs
        board = self.scoreboard
        err = await regs.read("ERR")
        want = before | self.err_bit(name)
        board.expect(err == want, f"ERR {err:#x} after {cause}, expected {want:#x} (ERR.{name} added)")
        board.expect(await regs.read("IRQ_STATUS") == 0, f"IRQ_STATUS nonzero with ERR_MASK 0 after {cause}")
        board.expect(not self.bench.irq_trace, f"irq_o high in cycle {self.bench.irq_trace[:1]} with ERR_MASK 0")
        return err

    async def receive_error(self, damage, port, tag, seq):
        start = self.cycle + 8
        end = self.injector.cell(port, start, tag, seq, 96, damage=(damage,))
        await self.bench.wait_cycle(end + COUNT_DELAY)

    async def port_counter(self, port, ident):
        words = await self.regs.table_read("PORT_LIVE", NUM_PORT_COUNTERS * port + ident, 2)
        return words[0] | (words[1] << 32)

    async def scenario(self):
        await self.wait_init()
        env = self.env
        regs = self.regs
        bench = self.bench
        board = self.scoreboard
        per_port = env.flows_per_port
        self.injector = Injector(bench, env.timebase, per_port, seed=self.SEED)
        err = 0

        # table: an unknown table code
        await regs.write("TBL_INDEX", 0)
        await regs.write("TBL_CMD", 15)
        for _ in range(20):
            if not await regs.read("TBL_CMD") & regs.map.mask("TBL_CMD", "BUSY"):
                break
        err = await self.raised("TABLE", err, "an unknown table command")

        # credit overflow: a return to a channel whose initial value is 0
        bench.credit.add(self.cycle + 2, 0, 5, 3)
        await bench.wait_cycles(20)
        err = await self.raised("CREDIT_OVERFLOW", err, "a return above CREDIT_INIT")
        board.expect(await self.port_counter(0, CREDIT_OVERFLOW) == 1, "CREDIT_OVERFLOW counter of port 0")
        board.expect(await regs.read("CREDIT_COUNT", port=0, channel=5) == 0, "CREDIT_COUNT[0][5] after an overflow")

        # receive errors, one cell each on the last port
        port = env.num_ports - 1
        home = port * per_port + 7
        for damage, name, ident, seq in ((FLIP_HEADER, "HEADER", HEADER_ERROR, 0), (BAD_LENGTH, "FRAMING", FRAMING_ERROR, 0),
                                         (FLIP_TRAILER, "CRC", CRC_ERROR, 0), (STALE, "STALE", STALE_EPOCH, 1)):
            await self.receive_error(damage, port, home, seq)
            err = await self.raised(name, err, f"a cell with {damage}")
            board.expect(await self.port_counter(port, ident) == 1, f"port counter {ident} of port {port} after {damage}")

        # snapshot completion, then a snapshot refused during the copy
        await regs.write64("SNAP_TIME_LO", 0)
        await regs.control("ARM_SNAPSHOT")
        await regs.wait_status_set("SNAP_BUSY", limit=100)
        await regs.wait_status_clear("SNAP_BUSY", limit=5000)
        err = await self.raised("SNAP_DONE", err, "a snapshot")
        await regs.write("ERR", self.err_bit("SNAP_DONE"))
        err &= ~self.err_bit("SNAP_DONE")
        board.expect(await regs.read("ERR") == err, "ERR.SNAP_DONE not cleared alone")
        await regs.control("ARM_SNAPSHOT")
        await regs.wait_status_set("SNAP_BUSY", limit=100)
        await regs.control("ARM_SNAPSHOT")
        await bench.wait_cycles(8)
        board.expect(await regs.status() & regs.map.mask("STATUS", "SNAP_BUSY"), "the copy ended before the second snapshot")
        err = await self.raised("SNAP_REFUSED", err, "a snapshot during the copy")
        await regs.wait_status_clear("SNAP_BUSY", limit=5000)
        err = await self.raised("SNAP_DONE", err, "the end of the copy")

        # starvation: a flow with an offer on a channel without credit
        await self.write_profile(0, Profile(length=64, a=cycles(20)))
        await self.apply_profiles()
        await self.set_starve_timeout(0, 2, 30)
        await self.write_flow(3, FlowConfig(enable=True, channel=2, tag=3))
        n0 = await self.start_run(lead=100)
        await bench.wait_cycle(n0 + 80)
        err = await self.raised("CREDIT_STARVED", err, "30 starving cycles")
        await self.stop_run(self.cycle + 10)
        await regs.wait_status_clear("RUNNING", limit=per_port + 4000)
        board.expect(not any(bench.tx.cells), "a cell sent without credit")

        # every other port sends its cells to bank 0, far beyond the misdelivery limit. The specification
        # leaves open whether a record is then dropped, merged late or still classified in turn, so only the
        # agreement of each bit with its counters is checked.
        start = self.cycle + 10
        for number in range(OVERLOAD_CELLS):
            for sender in range(env.num_ports):
                self.injector.cell(sender, start + 2 * number, 11 + sender, number, 64)
        await bench.wait_cycle(start + 2 * OVERLOAD_CELLS + COUNT_DELAY)
        late = self.err_bit("SLOW_OVERRUN") | self.err_bit("LATE_MERGE")
        after = await regs.read("ERR")
        board.expect(after & ~late == err, f"ERR {after:#x} after the overload, {err:#x} before")
        overruns = sum([await self.port_counter(bank, OVERRUN) for bank in range(env.num_ports)])
        merges = sum([await self.port_counter(bank, LATE_MERGE) for bank in range(env.num_ports)])
        board.notes.append(f"overload: ERR {after:#x}, {overruns} overruns, {merges} late merges")
        board.expect(bool(after & self.err_bit("SLOW_OVERRUN")) == bool(overruns),
                     f"ERR.SLOW_OVERRUN {bool(after & self.err_bit('SLOW_OVERRUN'))} with {overruns} overruns counted")
        board.expect(bool(after & self.err_bit("LATE_MERGE")) == bool(merges),
                     f"ERR.LATE_MERGE {bool(after & self.err_bit('LATE_MERGE'))} with {merges} late merges counted")
        err = after
        board.expect(not bench.irq_trace, "irq_o high with ERR_MASK 0")

        await self.mask_and_clear(err)

    async def mask_and_clear(self, err):
        """Each raised bit alone into irq_o, then every bit cleared in turn with the whole mask set."""
        regs = self.regs
        board = self.scoreboard
        raised = [name for name in ERR_BITS if err & self.err_bit(name)]
        board.notes.append(f"ERR bits raised: {raised}")

        # a zero write and a one to a clear bit change nothing
        await regs.write("ERR", 0)
        board.expect(await regs.read("ERR") == err, "ERR changed by writing 0")
        for name in ERR_BITS:
            if not err & self.err_bit(name):
                await regs.write("ERR", self.err_bit(name))
        board.expect(await regs.read("ERR") == err, "ERR changed by writing 1 to clear bits")

        for name in raised:
            bit = self.err_bit(name)
            others = bool(err & ~bit)
            written = await regs.write("ERR_MASK", bit)
            await self.irq_follows(written, False, True, f"ERR_MASK {name} alone")
            board.expect(await regs.read("IRQ_STATUS") == bit, f"IRQ_STATUS with ERR_MASK {name}")
            written = await regs.write("ERR_MASK", ~bit & 0x7FF)
            await self.irq_follows(written, True, others, f"ERR_MASK every bit but {name}")
            board.expect(await regs.read("IRQ_STATUS") == err & ~bit, f"IRQ_STATUS with every bit but {name}")
            written = await regs.write("ERR_MASK", 0)
            await self.irq_follows(written, others, False, f"ERR_MASK 0 after {name}")
            await self.bench.wait_cycles(8)
            board.expect(self.irq_low_since(written + 1), f"irq_o high with ERR_MASK 0 after {name}")

        written = await regs.write("ERR_MASK", 0x7FF)
        await self.irq_follows(written, False, True, "ERR_MASK with every bit")
        remaining = err
        for name in raised:
            bit = self.err_bit(name)
            written = await regs.write("ERR", bit)
            await self.irq_follows(written, True, bool(remaining & ~bit), f"ERR.{name} cleared")
            remaining &= ~bit
            board.expect(await regs.read("ERR") == remaining, f"ERR after clearing {name}, expected {remaining:#x}")
            board.expect(await regs.read("IRQ_STATUS") == remaining, f"IRQ_STATUS after clearing {name}")
        await self.bench.wait_cycles(8)
        board.expect(self.irq_low_since(written + 1), "irq_o high after every ERR bit was cleared")

        await self.starved_masked_in()
        await regs.write("ERR_MASK", 0)

    async def starved_masked_in(self):
        """A second run starves port 0 channel 2 with every bit masked in, then the bit is cleared."""
        regs = self.regs
        bench = self.bench
        board = self.scoreboard
        starved = self.err_bit("CREDIT_STARVED")
        since = self.cycle
        n0 = await self.start_run(lead=100)
        await bench.wait_cycle(n0 + 80)
        board.expect(await regs.read("ERR") == starved, "ERR after starving again with every bit masked in")
        await self.stop_run(self.cycle + 10)
        await regs.wait_status_clear("RUNNING", limit=self.env.flows_per_port + 4000)

        model = self.model
        for cycle, port, channel, count in bench.credit.transfers:
            model.add_return(cycle, port, channel, count)
        model.run_until(self.cycle)
        episodes = [cycle for cycle, port, channel in model.starved_errors if cycle > since]
        rises = [cycle for cycle in bench.irq_trace if cycle > since and cycle - 1 not in bench.irq_trace]
        want = [cycle + STARVED_IRQ_DELAY for cycle in episodes]
        board.notes.append(f"starving again: model episodes end in {episodes}, irq_o rises in {rises}")
        board.expect(len(episodes) == 1 and rises == want, f"irq_o rises in {rises}, expected {want}")

        written = await regs.write("ERR", starved)
        await self.irq_follows(written, True, False, "ERR.CREDIT_STARVED cleared")
