import pyuvm

from dv.env.bench import BeatGaps
from dv.env.jtg_env import JtgTest
from dv.model import fabric as fab
from dv.model.emission import FlowConfig, KIND_ON_OFF, Profile, cycles
from dv.model.fabric import FabricSettings
from dv.model.receive import BEYOND, DUPLICATE, FRAMING_ERROR, HEADER_ERROR, IN_ORDER, REORDERED

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600

WINDOW = 64
FIRST = 0xFFFF_FFF0
TAG_MAIN = 0
TAG_SIDE = 1
TAG_BURST = 256 + 7


@pyuvm.test()
class EveryClassThroughTheFabric(JtgTest):
    """Scripted impairments on one flow, random ones on the others, and a misdelivered cell inside a burst."""

    CYCLE_LIMIT = 30_000
    FABRIC = FabricSettings(delay=10, jitter=0, credit_delay=6, drop=0.02, duplicate=0.03, reorder=0.04,
                            reorder_depth=5, flip_payload=0.02, misroute=0.02, misdelivery_budget=4)
    BEAT_GAPS = BeatGaps(chance=0.25, longest=12, seed=11)
    SEED = 11

    def plan(self):
        fabric = self.env.fabric

        def seq(offset):
            return (FIRST + offset) & 0xFFFF_FFFF

        fabric.plan(TAG_MAIN, seq(2), fab.DROP)
        fabric.plan(TAG_MAIN, seq(4), fab.DUPLICATE)
        fabric.plan(TAG_MAIN, seq(6), fab.HOLD, depth=3)
        # reordered across the sequence wrap
        fabric.plan(TAG_MAIN, seq(14), fab.HOLD, depth=5)
        fabric.plan(TAG_MAIN, seq(24), fab.HOLD, depth=WINDOW + 4)
        fabric.plan(TAG_MAIN, seq(30), fab.FLIP_HEADER)
        fabric.plan(TAG_MAIN, seq(32), fab.FLIP_PAYLOAD)
        fabric.plan(TAG_MAIN, seq(34), fab.FLIP_TRAILER)
        fabric.plan(TAG_MAIN, seq(36), fab.FLIP_STAMP)
        fabric.plan(TAG_MAIN, seq(38), fab.TRUNCATE)
        fabric.plan(TAG_MAIN, seq(40), fab.BAD_KEEP)
        fabric.plan(TAG_MAIN, seq(42), fab.OVERLONG)
        # a copy that arrives after the original was declared lost
        fabric.plan(TAG_MAIN, seq(46), fab.HOLD, fab.DUPLICATE, depth=WINDOW + 2, copy_depth=WINDOW + 6)
        # misdelivered into the middle of the back-to-back burst on port 1
        for offset in range(60, 120, 3):
            fabric.plan(TAG_MAIN, seq(offset), fab.MISROUTE, to=1)
        for offset in range(48, 56):
            fabric.plan(TAG_MAIN, seq(offset))

    async def scenario(self):
        await self.wait_init()
        self.plan()
        await self.write_profile(0, Profile(length=64, a=cycles(6)))
        await self.write_profile(1, Profile(length=96, a=cycles(9.5)))
        await self.write_profile(2, Profile(kind=KIND_ON_OFF, length=64, a=cycles(2), b=cycles(150), burst=24))
        await self.apply_profiles()
        side_port = self.env.flows_per_port
        flows = {
            0: FlowConfig(enable=True, tag=TAG_MAIN, profile=0, initial_seq=FIRST, start_offset=0),
            1: FlowConfig(enable=True, tag=TAG_SIDE, channel=1, profile=1, initial_seq=77, start_offset=1),
            side_port: FlowConfig(enable=True, tag=TAG_BURST, channel=3, profile=2, initial_seq=5, start_offset=300),
        }
        await self.setup_flows(flows, credit=64)
        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + 2500)
        await self.drain(stop_at=self.cycle + 60)

        self.replay()
        self.check_transmit()
        analyzer = self.env.analyzer
        classes = {verdict.klass for verdict in analyzer.verdicts if verdict.flow == TAG_MAIN}
        kinds = {verdict.kind for verdict in analyzer.verdicts}
        for wanted in (IN_ORDER, REORDERED, DUPLICATE, BEYOND):
            self.scoreboard.expect(wanted in classes, f"no {wanted} cell reached the receiver")
        self.scoreboard.expect({"header", "framing"} <= kinds, f"error classes seen {kinds}")
        spread = [arrival for arrival in self.bench.arrivals() if arrival.last_cycle - arrival.cycle >= 12]
        self.scoreboard.expect(len(spread) >= 20, f"only {len(spread)} cells spread over 12 cycles or more")
        misdelivered = [verdict for verdict in analyzer.verdicts if verdict.misdelivered]
        self.scoreboard.expect(len(misdelivered) >= 5, f"{len(misdelivered)} misdelivered cells")
        self.scoreboard.expect(analyzer.counters[0][HEADER_ERROR] >= 1 and analyzer.counters[0][FRAMING_ERROR] >= 3,
                               "header and framing errors at port 0")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_credit_counts(exact=True)
        err = await self.regs.read("ERR")
        want = analyzer.errors
        mask = sum(self.regs.map.mask("ERR", name) for name in ("HEADER", "FRAMING", "CRC", "STALE"))
        self.scoreboard.expect(err & mask == want, f"ERR receive bits {err & mask:#x}, model {want:#x}")
        late = self.regs.map.mask("ERR", "LATE_MERGE") | self.regs.map.mask("ERR", "SLOW_OVERRUN")
        self.scoreboard.expect(not err & late, f"ERR {err:#x}: late merge or overrun within the misdelivery limit")
