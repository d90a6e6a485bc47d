import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.cell import decode_header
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


@pyuvm.test()
class MoveOffAStarvedChannel(JtgTest):
    """A flow whose cell waits on a channel without credit, moved by an entry write to a channel with credit.

    Flow 3 of port 0 sends 64-byte cells every 10 cycles on channel 2, whose CREDIT_INIT is 0, so its
    first cell waits there from its due cycle on. An entry write in mid-run moves the flow to channel 5,
    with 100 credits, and keeps it enabled. The stale cell must leave the scheduler although its channel
    has no credit, and the flow must then send from the new entry at its gap on channel 5. A second flow
    on channel 0 keeps the port choosing meanwhile.
    """

    CYCLE_LIMIT = 20_000
    SEED = 17
    MOVED = 3
    OTHER = 8
    GAP = 10
    FIRST_DUE = 300
    WRITE_AT = 400
    WATCH = 400
    MOVED_SEQ = 700

    async def scenario(self):
        await self.wait_init()
        board = self.scoreboard
        await self.write_profile(0, Profile(length=64, a=cycles(self.GAP)))
        await self.write_profile(1, Profile(length=64, a=cycles(23)))
        await self.apply_profiles()
        flows = {
            self.MOVED: FlowConfig(enable=True, tag=self.MOVED, channel=2, profile=0, start_offset=self.FIRST_DUE),
            self.OTHER: FlowConfig(enable=True, tag=self.OTHER, channel=0, profile=1, start_offset=40),
        }
        await self.setup_flows(flows, credit=100)
        await self.set_credit(0, 2, 0)
        n0 = await self.start_run()

        moved = FlowConfig(enable=True, tag=self.MOVED, channel=5, profile=0, start_offset=self.FIRST_DUE,
                           initial_seq=self.MOVED_SEQ)
        issued, accepted, idle = await self.timed_flow_write(self.MOVED, moved, at=n0 + self.WRITE_AT)
        flows[self.MOVED] = moved
        await self.bench.wait_cycle(idle + self.WATCH + 100)
        await self.drain(stop_at=self.cycle + 20)
        self.replay()

        # the flow's cells in the cycles after the write, straight from the monitor
        performed = self.model.write_cycle(accepted, self.MOVED)
        board.expect(performed is not None and performed <= idle,
                     f"model performs the write accepted in {accepted} in {performed}, TBL_CMD idle in {idle}")
        start = performed if performed is not None else accepted
        sent = []
        for record in self.bench.tx.cells[0]:
            header = decode_header(record["data"])
            if header.tag == self.MOVED and start < record["first"] <= start + self.WATCH:
                sent.append((header.seq, header.channel, record["first"]))
        least = self.WATCH // self.GAP - 8
        board.notes.append(f"moved flow sent {len(sent)} cells in the {self.WATCH} cycles after its write in {start},"
                           f" first {sent[:2]}")
        board.expect(len(sent) >= least, f"moved flow sent {len(sent)} cells in the {self.WATCH} cycles after its"
                                         f" write in {start}, at least {least} wanted")
        board.expect(all(channel == 5 for _, channel, _ in sent), f"moved flow sent on channels"
                                                                 f" {sorted({item[1] for item in sent})}")
        board.expect(not sent or sent[0][0] == self.MOVED_SEQ,
                     f"moved flow's first cell after the write has sequence {sent[0][0] if sent else None},"
                     f" {self.MOVED_SEQ} wanted")
        drops = [cycle - n0 for cycle, cell in self.model.dropped if cell.flow == self.MOVED]
        board.notes.append(f"model drops of the moved flow in run cycles {drops}")

        self.check_transmit()
        for text in self.first_differences():
            board.notes.append(f"first difference: {text}")
        await self.check_flows([self.OTHER])
        await self.check_flows([self.MOVED], conservation=False)
        await self.check_ports()
        await self.check_credit_counts(exact=True)
