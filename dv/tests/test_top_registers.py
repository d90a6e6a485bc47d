import pyuvm

from dv.env.jtg_env import JtgTest
from dv.env.regmap import HEADER, RESET_VALUES, RW_MASKS, RegisterMap
from dv.env.registers import SLVERR
from dv.model.receive import LATENCY_MAX

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 300


@pyuvm.test()
class RegisterResetAndAccess(JtgTest):
    CYCLE_LIMIT = 20_000

    async def scenario(self):
        regs = self.regs
        board = self.scoreboard
        env = self.env
        expected = PARAMETER_SETS[0]

        # before the initialization sweep ends
        status, accepted = await regs.read_timed("STATUS")
        board.expect(accepted < 1024 and status == 0, f"STATUS {status:#x} read in cycle {accepted}, before cycle 1024")
        board.expect(env.bench.rx_ready_last == 0, "rx_tready high before cycle 1024")

        await self.wait_init()
        board.expect(env.bench.rx_ready_last == (1 << env.num_ports) - 1, "rx_tready low after cycle 1024")

        # identity and parameters
        board.expect(await regs.read("ID") == 0x4A54_4701, "ID")
        params = await regs.read("PARAMS")
        want = expected["NUM_PORTS"] | (expected["FLOWS_PER_PORT"] << 8) | (expected["WINDOW"] << 24)
        board.expect(params == want, f"PARAMS {params:#x}, expected {want:#x}")

        # reset values
        for name, value in RESET_VALUES.items():
            if name == "STATUS":
                value = regs.map.mask("STATUS", "INIT_DONE")
            got = await regs.read(name)
            board.expect(got == value, f"{name} reset value {got:#x}, expected {value:#x}")
        for port in range(env.num_ports):
            for name in ("TX_CORR_LO", "TX_CORR_HI", "RX_CORR_LO", "RX_CORR_HI", "HIST_BASE_LO",
                         "HIST_BASE_HI", "HIST_SHIFT", "DRAIN_TIME", "RESYNC"):
                got = await regs.read(name, port=port)
                board.expect(got == 0, f"{name}[{port}] reset value {got:#x}")
            for channel in range(8):
                for name in ("CREDIT_INIT", "CREDIT_COUNT", "STARVE_TIMEOUT"):
                    got = await regs.read(name, port=port, channel=channel)
                    board.expect(got == 0, f"{name}[{port}][{channel}] reset value {got:#x}")

        # read-write registers keep exactly their field bits
        for name, mask in RW_MASKS.items():
            where = [dict()]
            if name in ("TX_CORR_LO", "TX_CORR_HI", "RX_CORR_LO", "RX_CORR_HI", "HIST_BASE_LO", "HIST_BASE_HI",
                        "HIST_SHIFT", "DRAIN_TIME"):
                where = [dict(port=port) for port in range(env.num_ports)]
            elif name in ("CREDIT_INIT", "STARVE_TIMEOUT"):
                where = [dict(port=port, channel=channel) for port in range(env.num_ports) for channel in (0, 7)]
            for place in where:
                for pattern in (0xFFFF_FFFF, 0xA5C3_5A3C):
                    await regs.write(name, pattern, **place)
                    got = await regs.read(name, **place)
                    board.expect(got == pattern & mask, f"{name}{place} wrote {pattern:#x}, read {got:#x}")
                await regs.write(name, 0, **place)
        for number in range(16):
            await regs.write("TBL_DATA", 0x1111_1111 * (number % 15 + 1), index=number)
            got = await regs.read("TBL_DATA", index=number)
            board.expect(got == 0x1111_1111 * (number % 15 + 1), f"TBL_DATA{number} read {got:#x}")
        board.expect(await regs.read("CONTROL") == 0, "CONTROL reads nonzero")

        # undecoded addresses and the blocks of absent ports
        absent = [0x0068, 0x007C, 0x00C0, 0x00FC, 0x0124, 0x03FC, 0x0FFC]
        absent += [0x0100 + 0x40 * env.num_ports, 0x0120 + 0x40 * 7]
        absent += [0x0400 + 0x20 * env.num_ports, 0x0600 + 0x20 * env.num_ports + 4, 0x0800 + 0x20 * 7 + 28]
        for address in absent:
            await regs.write_address(address, 0xFFFF_FFFF, expect=SLVERR)
            await regs.read_address(address, expect=SLVERR)
        board.expect(await regs.read("ERR_MASK") == 0, "a write to an undecoded address changed ERR_MASK")

        # time base read back against the model
        for _ in range(3):
            low, accepted = await regs.read_timed("TIME_LO")
            time = env.timebase.time(accepted)
            board.expect(low == time & 0xFFFF_FFFF, f"TIME_LO {low:#x} in cycle {accepted}, model {time & 0xFFFF_FFFF:#x}")
            high = await regs.read("TIME_HI")
            board.expect(high == time >> 32, f"TIME_HI {high:#x}, model {time >> 32:#x}")
        await self.set_inc(0x0001_0000_0000)
        await self.bench.wait_cycles(50)
        low, accepted = await regs.read_timed("TIME_LO")
        board.expect(low == env.timebase.time(accepted) & 0xFFFF_FFFF,
                     f"TIME_LO {low:#x} after an INC write, model {env.timebase.time(accepted) & 0xFFFF_FFFF:#x}")
        step = -(1 << 33) + 12345
        await self.step_time(step)
        await self.bench.wait_cycles(20)
        low, accepted = await regs.read_timed("TIME_LO")
        time = env.timebase.time(accepted)
        board.expect(low == time & 0xFFFF_FFFF, f"TIME_LO {low:#x} after a step, model {time & 0xFFFF_FFFF:#x}")
        board.expect(await regs.read("TIME_HI") == time >> 32, "TIME_HI after a step")
        board.expect(await regs.read("EPOCH") == 1, "EPOCH after one step")

        # tables after the sweep
        rx_flow = await regs.table_read("RX_FLOW", 5, 5)
        board.expect(rx_flow[0] == 0, f"receive flow next {rx_flow[0]} after the sweep")
        bitmap = rx_flow[1] | (rx_flow[2] << 32) | (rx_flow[3] << 64) | (rx_flow[4] << 96)
        window_mask = (1 << env.window) - 1
        board.expect(bitmap & window_mask == window_mask, f"receive flow bitmap {bitmap:#x} after the sweep")
        stats = await regs.table_read("STATS_LIVE", 300)
        want = [0] * 10 + [LATENCY_MAX & 0xFFFF_FFFF, LATENCY_MAX >> 32] + [0] * 4
        board.expect(stats == want, f"live statistics after the sweep {stats}")
        slip = await regs.table_read("SLIP", 511, 4)
        board.expect(slip == [0, 0, 0, 0], f"slip table after the sweep {slip}")
        counter = await regs.table_read("PORT_LIVE", 16 + 15, 2)
        board.expect(counter == [0, 0], f"port counter after the sweep {counter}")

        # a flow entry round trip and its read-only words
        words = [0x1234_0000 | (9 << 4) | (5 << 1) | 0, 0xFFFF_FFF0, 0x2_1234, 0xDEAD_BEEF]
        await regs.table_write("TX_FLOW", 300, words)
        got = await regs.table_read("TX_FLOW", 300, 6)
        board.expect(got[:4] == words[:2] + [0x2_1234, 0xDEAD_BEEF], f"transmit flow entry read {got}")
        board.expect(got[4] == 0xFFFF_FFF0, f"next sequence {got[4]:#x} after an entry write")
        board.expect(got[5] == 0, "linked bit of a disabled flow")

        # bad table commands
        await regs.table_read("TX_FLOW", env.num_ports * env.flows_per_port, expect_error=True)
        err = await regs.read("ERR")
        board.expect(err & regs.map.mask("ERR", "TABLE"), "ERR.TABLE not set by an index out of range")
        await regs.write_address(regs.address("TBL_INDEX"), 0)
        await regs.write_address(regs.address("TBL_CMD"), 15)
        for _ in range(50):
            value = await regs.read("TBL_CMD")
            if not value & regs.map.mask("TBL_CMD", "BUSY"):
                break
        board.expect(value & regs.map.mask("TBL_CMD", "ERROR"), "TBL_CMD.error not set by an unknown table")

        # sticky errors, write 1 to clear, and the interrupt
        await regs.write("ERR_MASK", regs.map.mask("ERR", "TABLE"))
        await self.bench.wait_cycles(4)
        board.expect(await regs.read("IRQ_STATUS") == regs.map.mask("ERR", "TABLE"), "IRQ_STATUS")
        board.expect(self.bench.irq_trace and self.bench.irq_trace[-1] >= self.cycle - 2, "irq_o low with a masked error")
        await regs.write("ERR", regs.map.mask("ERR", "TABLE"))
        board.expect(await regs.read("ERR") == 0, "ERR not cleared by writing 1")
        await self.bench.wait_cycles(4)
        board.expect(await regs.read("IRQ_STATUS") == 0, "IRQ_STATUS after clearing")
        board.expect(not self.bench.irq_trace or self.bench.irq_trace[-1] < self.cycle - 3, "irq_o high after clearing")

        # the register header, once it exists, agrees with the register map
        if HEADER.exists():
            differences = RegisterMap.load().differences_from_spec(env.num_ports)
            for name, where, mine, theirs in differences[:10]:
                board.error(f"register header {name} {where}: {mine:#x}, register map {theirs:#x}")
        else:
            board.notes.append("register header missing, addresses taken from the register map")
