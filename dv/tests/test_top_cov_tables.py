import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import FlowConfig, Profile, cycles
from dv.model.fabric import FabricSettings
from dv.model.receive import LATENCY_MAX

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600

HIST_BINS = 64
PORT_COUNTERS = 16
# table, index and words read of every read-only table
READ_ONLY = [("STATS_LIVE", 0, 16), ("STATS_SNAP", 0, 16), ("SLIP", 0, 4), ("HIST_SNAP", 3, 1),
             ("PORT_LIVE", 15, 2), ("HIST_LIVE", 3, 1), ("PORT_SNAP", 16, 2)]
CLEARED_STATS = [0] * 10 + [LATENCY_MAX & 0xFFFF_FFFF, LATENCY_MAX >> 32] + [0] * 4


@pyuvm.test()
class ClearAndReadOnlyTables(JtgTest):
    """Writes to read-only tables and active profiles change nothing; clearing the statistics zeroes every live counter."""

    CYCLE_LIMIT = 40_000
    FABRIC = FabricSettings(delay=6, jitter=2)
    SEED = 5

    async def scenario(self):
        await self.wait_init()
        regs = self.regs
        board = self.scoreboard
        env = self.env

        # traffic on both ports, so every counter starts nonzero
        for port in range(env.num_ports):
            await self.set_histogram(port, 0, 18)
        await self.write_profile(0, Profile(length=64, a=cycles(5)))
        await self.write_profile(1, Profile(length=192, a=cycles(11.5)))
        await self.apply_profiles()
        side = env.flows_per_port
        flows = {
            0: FlowConfig(enable=True, tag=0, profile=0),
            side: FlowConfig(enable=True, tag=side + 2, channel=3, profile=1, start_offset=3),
        }
        await self.setup_flows(flows, credit=64)
        n0 = await self.start_run()

        # run cycle counter, with the high half latched by the low read
        await self.bench.wait_cycle(n0 + 350)
        low, accepted = await regs.read_timed("RUN_CYCLE_LO")
        high = await regs.read("RUN_CYCLE_HI")
        board.expect(low == accepted - n0, f"RUN_CYCLE_LO {low} read in cycle {accepted}, run cycle {accepted - n0}")
        board.expect(high == 0, f"RUN_CYCLE_HI {high:#x}")

        await self.bench.wait_cycle(n0 + 700)
        await self.drain(stop_at=self.cycle + 40)
        await self.bench.wait_cycles(160)
        self.replay()
        self.check_transmit()
        await self.check_flows(flows)
        await self.check_ports()

        # read-only tables and the active profiles take a write without error and keep their contents
        for table, index, count in READ_ONLY:
            before = await regs.table_read(table, index, count)
            await regs.table_write(table, index, [0x5A5A_A5A5] * count)
            after = await regs.table_read(table, index, count)
            board.expect(after == before, f"{table}[{index}] changed by a write: {before} to {after}")
        for index in (64, 65, 127):
            before = await regs.table_read("PROFILE", index, 8)
            await regs.table_write("PROFILE", index, [0x0003_0001, 7, 1, 9, 2, 0, 0, 4])
            after = await regs.table_read("PROFILE", index, 8)
            board.expect(after == before, f"active profile {index} changed by a write: {before} to {after}")
        active = await regs.table_read("PROFILE", 65, 8)
        shadow = await regs.table_read("PROFILE", 1, 8)
        board.expect(active == shadow, f"active profile 1 {active} differs from its shadow {shadow}")
        err = await regs.read("ERR")
        board.expect(not err & regs.map.mask("ERR", "TABLE"), f"ERR {err:#x}: TABLE set by a read-only write")

        # clear, then every live counter, bin and port counter is back to its value after the sweep
        await regs.control("CLEAR_STATS")
        await regs.wait_status_clear("CLEAR_BUSY", limit=20_000)
        for tag in (0, 1, side + 2):
            words = await regs.table_read("STATS_LIVE", tag)
            board.expect(words == CLEARED_STATS, f"live statistics of flow {tag} after the clear: {words}")
        for port in range(env.num_ports):
            for ident in range(PORT_COUNTERS):
                words = await regs.table_read("PORT_LIVE", PORT_COUNTERS * port + ident, 2)
                board.expect(words == [0, 0], f"port counter {port}.{ident} after the clear: {words}")
            for index in range(0, HIST_BINS, 7):
                count = (await regs.table_read("HIST_LIVE", HIST_BINS * port + index, 1))[0]
                board.expect(count == 0, f"histogram {port} bin {index} after the clear: {count}")

        # resynchronization of an idle port without a drain phase reloads its counters
        await regs.write("DRAIN_TIME", 0, port=1)
        await regs.write("CREDIT_INIT", 5, port=1, channel=0)
        await regs.write("RESYNC", 1, port=1)
        phases = set()
        for _ in range(20):
            phases.add(await regs.read("RESYNC", port=1) & 3)
        board.expect(2 not in phases, f"RESYNC phases {sorted(phases)} include DRAIN with DRAIN_TIME 0")
        board.expect(await regs.read("RESYNC", port=1) & 3 == 0, "RESYNC phase not idle at the end")
        count = await regs.read("CREDIT_COUNT", port=1, channel=0)
        board.expect(count == 5, f"CREDIT_COUNT[1][0] {count} after the load, CREDIT_INIT 5")
        count = await regs.read("CREDIT_COUNT", port=1, channel=3)
        board.expect(count == 64, f"CREDIT_COUNT[1][3] {count} after the load, CREDIT_INIT 64")
