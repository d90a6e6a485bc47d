import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.cell import decode_header
from dv.model.emission import NUM_CHANNELS, NUM_PROFILES, PLACEMENT_THRESHOLD, FlowConfig, Profile, cycles

PARAMETER_SETS = [dict(NUM_PORTS=8, FLOWS_PER_PORT=512, WINDOW=64)]
TIMEOUT_S = 1800

FIRST_DUE = 2000
CREDIT = 4000


class CoarseBlockTest(JtgTest):
    """Every flow of port 0 on channel i mod 8 and profile i / 8, with first cells due from run cycle
    2,000, one profile group a cycle, so the port sends at line rate while the wheel fills a coarse
    block ahead of the scanner."""

    CYCLE_LIMIT = 40_000

    def gap(self, group):
        raise NotImplementedError

    def entry(self, flow):
        group = flow // NUM_CHANNELS
        return FlowConfig(enable=True, tag=flow, channel=flow % NUM_CHANNELS, profile=group,
                          start_offset=FIRST_DUE + group)

    async def table_write(self, table, index, words, written):
        """A table write that leaves out the data words already in TBL_DATA."""
        regs = self.regs
        for number, word in enumerate(words):
            if written[number] != word:
                await regs.write("TBL_DATA", word, index=number)
                written[number] = word
        await regs.write("TBL_INDEX", index)
        await regs.write("TBL_CMD", regs.map.table(table) | regs.map.mask("TBL_CMD", "WRITE"))
        busy = regs.map.mask("TBL_CMD", "BUSY")
        while True:
            value = await regs.read("TBL_CMD")
            if not value & busy:
                break
        self.scoreboard.expect(not value & regs.map.mask("TBL_CMD", "ERROR"), f"{table} write {index} failed")

    async def program(self):
        await self.wait_init()
        written = [None] * 8
        for group in range(NUM_PROFILES):
            profile = Profile(length=64, a=self.gap(group))
            await self.table_write("PROFILE", group, profile.to_words()[:8], written)
            self.model.write_profile(group, profile, self.cycle)
        await self.apply_profiles()
        for channel in range(NUM_CHANNELS):
            await self.set_credit(0, channel, CREDIT)
        written = [None] * 4
        flows = {}
        for flow in range(self.env.flows_per_port):
            flows[flow] = self.entry(flow)
            await self.table_write("TX_FLOW", flow, flows[flow].to_words()[:4], written)
            self.model.write_flow(flow, flows[flow])
        return flows

    async def run_to(self, end):
        flows = await self.program()
        n0 = await self.start_run()
        self.logger.info(f"run cycle 0 is cycle {n0}")
        await self.bench.wait_cycle(n0 + end)
        await self.drain(stop_at=self.cycle + 20)
        self.replay()
        self.check_transmit()
        for text in self.first_differences():
            self.scoreboard.notes.append(f"first difference: {text}")
        return flows, n0

    async def check_counters(self, flows):
        for flow in flows:
            words = await self.regs.table_read("SLIP", flow, 4)
            self.scoreboard.check_slips(flow, words, self.model)
        await self.check_ports()
        await self.check_credit_counts(exact=True)


@pyuvm.test()
class AppendsAtLineRate(CoarseBlockTest):
    """Next cells placed into a migrating coarse block one every two cycles, while others of the same block
    fall due a few cycles after their placement.

    Profiles 0 to 50 have gaps of 1,000 - 0.75 g cycles, so their next cells are due late in the block of
    run cycles 2,816 to 3,071 and reach it through its coarse list. Profiles 51 to 63 have gaps of
    22 + 15 g, so their next cells are placed from run cycle 2,816 on and fall due 22 down to 8 cycles
    later, those of channel 7 exactly at the placement threshold. Every cell must leave by the rule.
    """

    SEED = 41
    END = 3900

    def gap(self, group):
        return cycles(1000 - 0.75 * group) if group <= 50 else cycles(22 + 15 * group)

    async def scenario(self):
        flows, n0 = await self.run_to(self.END)
        board = self.scoreboard

        # next cells of channel 7 due at the threshold, against the monitor
        tight = []
        for cell in self.model.sent:
            if cell.port == 0 and cell.seq == 1 and cell.flow // NUM_CHANNELS > 50 \
                    and cell.due - cell.placed == PLACEMENT_THRESHOLD:
                tight.append(cell)
        board.notes.append(f"{len(tight)} next cells due {PLACEMENT_THRESHOLD} cycles after their placement, first of"
                           f" flow {tight[0].flow if tight else None} due in run cycle"
                           f" {tight[0].due if tight else None}")
        board.expect(len(tight) >= 10, f"{len(tight)} next cells placed at the threshold, at least 10 wanted")
        seen = {}
        for record in self.bench.tx.cells[0]:
            header = decode_header(record["data"])
            seen[(header.tag, header.seq)] = record["first"]
        for cell in tight:
            accepted = seen.get((cell.tag, cell.seq))
            board.expect(accepted == cell.first_accept,
                         f"flow {cell.flow} seq {cell.seq} due in run cycle {cell.due}: first beat in"
                         f" {None if accepted is None else accepted - n0}, model {cell.first_accept - n0}")
        busy = [flow for flow in flows if flow // NUM_CHANNELS > 50] + list(range(0, 408, 37))
        await self.check_counters(busy)


@pyuvm.test()
class ThirdRoundInAMigratingBlock(CoarseBlockTest):
    """Every flow at one constant gap of 1,100.5 cycles, so the third round of cells fills a coarse block
    that is still migrating when the scanner reaches it."""

    SEED = 43
    END = 4400

    def gap(self, group):
        return cycles(1100.5)

    async def scenario(self):
        flows, n0 = await self.run_to(self.END)
        rounds = [sum(1 for cell in self.model.sent if cell.port == 0 and cell.seq == seq) for seq in range(3)]
        self.scoreboard.notes.append(f"model cells of the first three rounds {rounds}")
        self.scoreboard.expect(rounds[:2] == [len(flows)] * 2 and rounds[2] >= 64,
                               f"model cells of the first three rounds {rounds}")
        await self.check_counters(list(range(0, len(flows), 19)))
