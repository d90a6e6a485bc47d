import pyuvm

from dv.env.axil_driver import take_register_port
from dv.env.jtg_env import JtgTest
from dv.env.registers import OKAY
from dv.model.receive import CREDIT_OVERFLOW

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 300

READ_ONLY = ("ID", "PARAMS", "STATUS", "TIME_LO", "TIME_HI", "EPOCH", "RUN_CYCLE_LO", "RUN_CYCLE_HI", "IRQ_STATUS")


@pyuvm.test()
class RegisterPairs(JtgTest):
    """Requests that meet on one register, writes to read-only registers and a lowered credit ceiling."""

    CYCLE_LIMIT = 6_000

    async def bring_up_and_run(self, env):
        self.driver = take_register_port(env)
        await super().bring_up_and_run(env)

    async def same_cycle(self, name, old, new, **where):
        """A write and a read presented together; returns the two accesses."""
        address = self.regs.address(name, **where)
        at = self.cycle + 3
        write = self.driver.issue_write(address, new, at)
        read = self.driver.issue_read(address, at)
        await write.done.wait()
        await read.done.wait()
        board = self.scoreboard
        board.expect(write.resp == OKAY and read.resp == OKAY, f"{name}: responses {write.resp} {read.resp}")
        if read.accepted == write.accepted:
            board.expect(read.value == old, f"{name}: read with a write in cycle {read.accepted} returned"
                                            f" {read.value:#x}, the value before it is {old:#x}")
        else:
            board.error(f"{name}: read accepted in cycle {read.accepted}, write in {write.accepted},"
                        f" both presented in {at}")
        after = await self.regs.read(name, **where)
        board.expect(after == new, f"{name}: {after:#x} after the write of {new:#x}")

    async def scenario(self):
        await self.wait_init()
        regs = self.regs
        bench = self.bench
        board = self.scoreboard

        # a read and a write of one register in the same cycle
        await self.same_cycle("ERR_MASK", 0, 0x155)
        await self.same_cycle("STEP_LO", 0, 0x1234_5678)
        await self.same_cycle("CREDIT_INIT", 0, 9, port=1, channel=4)
        await self.same_cycle("HIST_SHIFT", 0, 17, port=0)
        await regs.write("ERR_MASK", 0)

        # a read and a write of different registers at once
        write = self.driver.issue_write(regs.address("TBL_INDEX"), 77, self.cycle + 3)
        read = self.driver.issue_read(regs.address("ID"), self.cycle + 3)
        await write.done.wait()
        await read.done.wait()
        board.expect(read.value == 0x4A54_4701 and read.resp == OKAY and write.resp == OKAY,
                     f"ID {read.value:#x} read beside a write")
        board.expect(await regs.read("TBL_INDEX") == 77, "TBL_INDEX written beside a read")

        # writes to read-only registers answer OKAY and change nothing
        for name in READ_ONLY:
            before = await regs.read(name)
            await regs.write(name, ~before & 0xFFFF_FFFF)
            after = await regs.read(name)
            if name in ("TIME_LO", "RUN_CYCLE_LO", "TIME_HI", "EPOCH", "RUN_CYCLE_HI"):
                continue
            board.expect(after == before, f"{name} {before:#x} changed to {after:#x} by a write")
        low, accepted = await regs.read_timed("TIME_LO")
        want = self.env.timebase.time(accepted)
        board.expect(low == want & 0xFFFF_FFFF and await regs.read("TIME_HI") == want >> 32,
                     f"TIME_LO {low:#x} in cycle {accepted} after writes to the time registers, model {want:#x}")
        board.expect(await regs.read("EPOCH") == 0, "EPOCH after a write")
        await regs.write("CREDIT_COUNT", 0xFFF, port=0, channel=0)
        board.expect(await regs.read("CREDIT_COUNT", port=0, channel=0) == 0, "CREDIT_COUNT changed by a write")

        # a ceiling lowered below the counter clamps it in the next cycle, as any sum above CREDIT_INIT
        overflow = regs.map.mask("ERR", "CREDIT_OVERFLOW")
        await regs.write("CREDIT_INIT", 10, port=0, channel=3)
        bench.credit.add(self.cycle + 2, 0, 3, 6)
        await bench.wait_cycles(12)
        board.expect(await regs.read("CREDIT_COUNT", port=0, channel=3) == 6, "CREDIT_COUNT[0][3] after a return of 6")
        board.expect(not await regs.read("ERR"), "ERR set by a return within CREDIT_INIT")
        for ceiling, returned, overflows in ((4, 0, 1), (4, 1, 2)):
            if returned:
                bench.credit.add(self.cycle + 2, 0, 3, returned)
            else:
                await regs.write("CREDIT_INIT", ceiling, port=0, channel=3)
            await bench.wait_cycles(12)
            when = f"a return of {returned}" if returned else f"CREDIT_INIT fell to {ceiling}"
            count = await regs.read("CREDIT_COUNT", port=0, channel=3)
            board.expect(count == ceiling, f"CREDIT_COUNT[0][3] {count} after {when}")
            board.expect(await regs.read("ERR") == overflow, f"ERR.CREDIT_OVERFLOW not set after {when}")
            words = await regs.table_read("PORT_LIVE", CREDIT_OVERFLOW, 2)
            board.expect(words == [overflows, 0], f"CREDIT_OVERFLOW counter of port 0 {words} after {when}")
            await regs.write("ERR", overflow)
        for text in self.driver.errors[:5]:
            board.error(text)
