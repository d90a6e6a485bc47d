import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import FlowConfig, Profile, cycles
from dv.model.fabric import FabricSettings

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600

# words each table defines; the others read 0
DEFINED_WORDS = {"TX_FLOW": 6, "PROFILE": 8, "RX_FLOW": 5, "STATS_LIVE": 16, "STATS_SNAP": 16, "SLIP": 4,
                 "HIST_SNAP": 1, "PORT_LIVE": 2, "HIST_LIVE": 1, "PORT_SNAP": 2}
FULL_PROFILE = Profile(kind=4, length=0x1FF, a=(1 << 40) - 1, b=(1 << 40) - 1, step=(1 << 40) - 1, burst=0xFFFF)
APPLY_PROFILE = Profile(kind=1, length=200, a=cycles(33.25), b=cycles(5), burst=3)
LATE_PROFILE = Profile(kind=2, length=132, a=cycles(40), b=cycles(7), step=cycles(-1.5))


@pyuvm.test()
class TablePaths(JtgTest):
    """Every table through its indirect path: index range, words, profile apply against shadow writes, slip reset."""

    CYCLE_LIMIT = 20_000
    FABRIC = FabricSettings(delay=5)
    SEED = 29

    def sizes(self):
        env = self.env
        flows = env.num_ports * env.flows_per_port
        return {"TX_FLOW": flows, "PROFILE": 128, "RX_FLOW": flows, "STATS_LIVE": flows, "STATS_SNAP": flows,
                "SLIP": flows, "HIST_SNAP": 64 * env.num_ports, "PORT_LIVE": 16 * env.num_ports,
                "HIST_LIVE": 64 * env.num_ports, "PORT_SNAP": 16 * env.num_ports}

    async def scenario(self):
        await self.wait_init()
        regs = self.regs
        board = self.scoreboard
        err_table = regs.map.mask("ERR", "TABLE")

        # index range of every table, and the words each leaves in TBL_DATA
        for table, size in self.sizes().items():
            words = await regs.table_read(table, size - 1)
            defined = DEFINED_WORDS[table]
            board.expect(words[defined:] == [0] * (16 - defined), f"{table}[{size - 1}] words past W{defined - 1}: {words}")
            await regs.table_read(table, size, count=0, expect_error=True)
            board.expect(await regs.read("ERR") == err_table, f"ERR.TABLE not set by {table} index {size}")
            await regs.write("ERR", err_table)
            status = await regs.read("TBL_CMD")
            board.expect(status & regs.map.mask("TBL_CMD", "ERROR"), f"TBL_CMD.error clear after {table} index {size}")
        await regs.table_read("SLIP", 0, count=0)
        board.expect(not await regs.read("TBL_CMD") & regs.map.mask("TBL_CMD", "ERROR"),
                     "TBL_CMD.error still set after an accepted command")

        # a shadow profile with every field at its widest, and its active entry left alone
        await self.write_profile(5, FULL_PROFILE)
        words = await regs.table_read("PROFILE", 5)
        board.expect(words == FULL_PROFILE.to_words(), f"shadow profile 5 read {words}")
        words = await regs.table_read("PROFILE", 64 + 5)
        board.expect(words == [0] * 16, f"active profile 5 before an apply {words}")

        # a shadow write during the refill is performed after it
        await self.write_profile(6, APPLY_PROFILE)
        for number, word in enumerate(LATE_PROFILE.to_words()[:8]):
            await regs.write("TBL_DATA", word, index=number)
        await regs.write("TBL_INDEX", 6)
        await regs.write64("APPLY_TIME_LO", 0)
        bvalid = await regs.control("ARM_APPLY")
        fire = self.env.timebase.fire_cycle(bvalid, 0)
        self.model.schedule_apply(fire)
        await regs.wait_status_set("APPLY_BUSY", limit=40)
        issued = await regs.write("TBL_CMD", regs.map.table("PROFILE") | regs.map.mask("TBL_CMD", "WRITE"))
        self.model.write_profile(6, LATE_PROFILE)
        board.expect(fire < issued <= fire + 64, f"shadow write issued in cycle {issued}, refill from {fire + 1} to {fire + 64}")
        await regs.wait_status_clear("APPLY_BUSY")
        for _ in range(100):
            if not await regs.read("TBL_CMD") & regs.map.mask("TBL_CMD", "BUSY"):
                break
        for index, want in ((5, FULL_PROFILE), (64 + 5, FULL_PROFILE), (6, LATE_PROFILE), (64 + 6, APPLY_PROFILE)):
            words = await regs.table_read("PROFILE", index)
            board.expect(words == want.to_words(), f"profile entry {index} after the apply: {words}, expected"
                                                    f" {want.to_words()[:8]}")

        # the error and busy bits of TBL_CMD are read only
        await regs.write("TBL_INDEX", 0)
        await regs.write("TBL_CMD", regs.map.table("SLIP") | regs.map.mask("TBL_CMD", "ERROR") | regs.map.mask("TBL_CMD", "BUSY"))
        for _ in range(20):
            command = await regs.read("TBL_CMD")
            if not command & regs.map.mask("TBL_CMD", "BUSY"):
                break
        board.expect(command == regs.map.table("SLIP"), f"TBL_CMD {command:#x} after a write with its read-only bits set")
        board.expect(not await regs.read("ERR"), "ERR set by a write of the read-only bits of TBL_CMD")

        # receive flow: a write sets next and every bitmap bit
        await self.write_rx_flow(300, 0x8000_0001)
        words = await regs.table_read("RX_FLOW", 300)
        window_words = self.env.window // 32
        board.expect(words[0] == 0x8000_0001 and words[1:1 + window_words] == [0xFFFF_FFFF] * window_words,
                     f"receive flow 300 after a write {words}")

        # slips of a run, then an entry write zeroes them and restarts the sequence
        await self.write_profile(0, Profile(length=128, a=cycles(4.5)))
        await self.apply_profiles()
        flow = 2
        config = FlowConfig(enable=True, channel=1, tag=40, initial_seq=0x10)
        await self.setup_flows({flow: config}, credit=32, channels=[1])
        self.bench.tready_pattern[0] = lambda cycle: cycle % 3 != 0
        n0 = await self.start_run(lead=100)
        await self.bench.wait_cycle(n0 + 300)

        # stop, then FLUSHING until the scheduler is clear and RUNNING falls with it
        fire = await self.stop_run(self.cycle + 20)
        running = regs.map.mask("STATUS", "RUNNING")
        flushing = regs.map.mask("STATUS", "FLUSHING")
        seen = []
        while True:
            status, accepted = await regs.read_timed("STATUS")
            seen.append((accepted, status & (running | flushing)))
            if not status & running or accepted > fire + self.env.flows_per_port + 1100:
                break
        end = self.env.flows_per_port + 1040
        board.expect(any(bits & flushing for _, bits in seen), "STATUS.FLUSHING never seen after the stop")
        board.expect(not seen[-1][1], f"STATUS {seen[-1][1]:#x} in cycle {seen[-1][0]}, {seen[-1][0] - fire} after the stop")
        board.expect(all(accepted <= fire + end for accepted, bits in seen if bits),
                     f"RUNNING or FLUSHING set more than {end} cycles after the stop in cycle {fire}")
        board.expect(all(bits & running for accepted, bits in seen if accepted <= fire),
                     "RUNNING clear before the stop fired")
        await self.drain()
        self.replay()
        self.check_transmit()
        await self.check_flows({flow: config})
        sent = self.sent_by_tag().get(config.tag, 0)
        words = await regs.table_read("TX_FLOW", flow, 6)
        want = self.model.flows[flow].next_seq
        board.expect(words[4] == want, f"next sequence {words[4]:#x} after {sent} cells from 0x10, model {want:#x}")
        slips = await regs.table_read("SLIP", flow, 4)
        board.expect(slips[0] > 0 and slips[3] == sent, f"slip table of flow {flow} after the run: {slips}")
        await self.write_flow(flow, FlowConfig(enable=False, channel=1, tag=40, initial_seq=0x77))
        slips = await regs.table_read("SLIP", flow, 4)
        board.expect(slips == [0, 0, 0, 0], f"slip table of flow {flow} after an entry write: {slips}")
        words = await regs.table_read("TX_FLOW", flow, 6)
        board.expect(words[4] == 0x77 and words[5] == 0, f"next sequence and linked bit after an entry write: {words}")
