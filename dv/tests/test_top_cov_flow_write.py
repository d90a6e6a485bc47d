import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import FlowConfig, Profile, cycles

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600

TX_CELLS = 0
TX_DROPPED = 14
RESTART_SEQ = 1000
ENABLE_SEQ = 500


def sequences(cells, tag):
    return [int.from_bytes(cell["data"][4:8], "little") for cell in cells
            if int.from_bytes(cell["data"][0:2], "little") == tag]


@pyuvm.test()
class FlowWritesDuringRun(JtgTest):
    """Rewriting, enabling and disabling flows during a run: drops, restarted sequences and late first cells."""

    CYCLE_LIMIT = 30_000
    SEED = 9

    async def scenario(self):
        await self.wait_init()
        regs = self.regs
        board = self.scoreboard

        await self.write_profile(0, Profile(length=64, a=cycles(20)))
        await self.apply_profiles()
        rewritten = FlowConfig(enable=True, tag=10, profile=0)
        enabled = FlowConfig(enable=False, tag=11, channel=1, profile=0)
        disabled = FlowConfig(enable=True, tag=12, channel=2, profile=0, start_offset=5)
        await self.setup_flows({0: rewritten, 1: enabled, 2: disabled}, credit=200)
        n0 = await self.start_run()

        # each write meets a flow with one cell in the scheduler, except the enable
        await self.bench.wait_cycle(n0 + 400)
        new_entries = {
            0: FlowConfig(enable=True, tag=10, profile=0, initial_seq=RESTART_SEQ),
            1: FlowConfig(enable=True, tag=11, channel=1, profile=0, initial_seq=ENABLE_SEQ),
            2: FlowConfig(enable=False, tag=12, channel=2, profile=0),
        }
        for flow, config in new_entries.items():
            await regs.table_write("TX_FLOW", flow, config.to_words()[:4])
        await self.bench.wait_cycle(n0 + 1000)
        await self.drain(stop_at=self.cycle + 20)

        cells = self.bench.tx.cells[0]
        first = sequences(cells, 10)
        restart = first.index(RESTART_SEQ) if RESTART_SEQ in first else len(first)
        want = list(range(restart)) + list(range(RESTART_SEQ, RESTART_SEQ + len(first) - restart))
        board.expect(restart > 0 and len(first) > restart and first == want,
                     f"rewritten flow sent sequences {first}")
        late = sequences(cells, 11)
        board.expect(late and late == list(range(ENABLE_SEQ, ENABLE_SEQ + len(late))),
                     f"flow enabled during the run sent sequences {late}")
        stopped = sequences(cells, 12)
        board.expect(stopped and stopped == list(range(len(stopped))) and len(stopped) < len(first),
                     f"flow disabled during the run sent sequences {stopped}")

        dropped = await regs.table_read("PORT_LIVE", TX_DROPPED, 2)
        board.expect(dropped == [2, 0], f"TX_DROPPED of port 0 {dropped}, two writes met a cell")
        sent = await regs.table_read("PORT_LIVE", TX_CELLS, 2)
        board.expect(sent == [len(cells), 0], f"TX_CELLS of port 0 {sent}, monitor saw {len(cells)}")
        for flow in (0, 1, 2):
            linked = (await regs.table_read("TX_FLOW", flow, 6))[5]
            board.expect(linked == 0, f"flow {flow} still linked after the flush")
