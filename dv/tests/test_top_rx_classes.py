import random

import pyuvm

from dv.env.jtg_env import JtgTest
from dv.env.rx_support import (
    check_errors, check_every_cell_classified, check_port_counters, check_receive_flows, class_counts,
    misdelivery_peaks, read_port_counters, sequence_add,
)
from dv.model import fabric as fab
from dv.model.emission import FlowConfig, Profile, cycles
from dv.model.fabric import MISDELIVERY_LIMIT, FabricSettings
from dv.model.receive import BEYOND, DUPLICATE, IN_ORDER, REORDERED

PARAMETER_SETS = [
    dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64),
    dict(NUM_PORTS=4, FLOWS_PER_PORT=256, WINDOW=128),
]
TIMEOUT_S = 2400

RUN_CYCLES = 20_000
MAIN_GAP = 6
SIDE_FLOWS = 10
SIDE_LENGTHS = (64, 100, 128, 172, 224, 256)
# the main flow of port 0 crosses 0x7FFF_FFFF, where d changes sign if taken unsigned
MAIN_FIRST = 0x7FFF_FF80


@pyuvm.test()
class FabricImpairmentsOnEveryFlow(JtgTest):
    """Random impairments on every flow and a scripted set on one main flow per bank."""

    CYCLE_LIMIT = 120_000
    FABRIC = FabricSettings(delay=12, jitter=6, credit_delay=6, drop=0.02, duplicate=0.03, reorder=0.06,
                            reorder_depth=4, flip_header=0.01, flip_payload=0.02, flip_trailer=0.01,
                            misroute=0.03, misdelivery_budget=6)
    SEED = 31

    def main_tag(self, port: int) -> int:
        banks = self.env.num_ports
        return ((port + 1) % banks) * self.env.flows_per_port + self.env.flows_per_port - 1 - port

    def script_main(self, tag: int, first: int, count: int) -> None:
        """Every cell of a main flow is scripted, so the holds land exactly on the window edge."""
        fabric = self.env.fabric
        window = self.env.window
        plan = {offset: ((), {}) for offset in range(count)}
        plan[10] = ((fab.DROP,), {})
        plan[14] = ((fab.DUPLICATE,), {})
        plan[18] = ((fab.HOLD,), dict(depth=3))
        plan[20] = ((fab.DUPLICATE,), dict(copy_depth=5))
        plan[30] = ((fab.FLIP_HEADER,), {})
        plan[34] = ((fab.FLIP_PAYLOAD,), {})
        plan[38] = ((fab.FLIP_TRAILER,), {})
        plan[42] = ((fab.FLIP_STAMP,), {})
        plan[44] = ((fab.TRUNCATE,), {})
        plan[46] = ((fab.BAD_KEEP,), {})
        plan[48] = ((fab.OVERLONG,), {})
        # arrives with d = -WINDOW, then with d = -WINDOW - 1
        plan[50] = ((fab.HOLD,), dict(depth=window - 1))
        plan[52] = ((fab.HOLD,), dict(depth=window))
        # both copies of a cell that was declared lost
        plan[56] = ((fab.HOLD, fab.DUPLICATE), dict(depth=window + 3, copy_depth=window + 6))
        plan[60] = ((fab.DUPLICATE,), dict(copy_depth=window + 2))
        plan[64] = ((fab.HOLD,), dict(depth=window + 20))
        for offset in range(70, 200, 16):
            plan[offset] = ((fab.MISROUTE,), {})
        for offset in range(200, 204):
            plan[offset] = ((fab.DROP,), {})
        # skips more than a window, so some lost sequences never enter the bitmap
        for offset in range(230, 230 + window + 5):
            plan[offset] = ((fab.DROP,), {})
        plan[230 + window + 9] = ((fab.HOLD,), dict(depth=2))
        for offset, (actions, options) in plan.items():
            fabric.plan(tag, sequence_add(first, offset), *actions, **options)

    async def scenario(self):
        env = self.env
        ports = env.num_ports
        per_port = env.flows_per_port
        generator = random.Random(self.SEED)
        await self.wait_init()

        await self.set_tx_corr(0, -3000)
        await self.set_rx_corr(ports - 1, 2500)
        for port in range(ports):
            base, shift = (1_000_000, 17) if port % 2 == 0 else (0, 20)
            await self.set_histogram(port, base, shift)
        await self.write_profile(0, Profile(length=64, a=cycles(MAIN_GAP)))
        for index, length in enumerate(SIDE_LENGTHS):
            await self.write_profile(1 + index, Profile(length=length, a=cycles(generator.uniform(60, 160))))
        await self.apply_profiles()

        flows = {}
        used = set()
        main_count = RUN_CYCLES // MAIN_GAP + 50
        self.main_tags = []
        for port in range(ports):
            tag = self.main_tag(port)
            first = MAIN_FIRST if port == 0 else generator.getrandbits(32)
            flows[port * per_port + 3] = FlowConfig(enable=True, tag=tag, profile=0, initial_seq=first,
                                                    start_offset=port)
            self.script_main(tag, first, main_count)
            self.main_tags.append(tag)
            used.add(tag)
        for port in range(ports):
            indices = generator.sample([index for index in range(per_port) if index != 3], SIDE_FLOWS)
            for index in indices:
                tag = generator.choice([tag for tag in range(ports * per_port) if tag not in used])
                used.add(tag)
                initial = generator.choice([0, generator.getrandbits(32), 0xFFFF_FFFF - generator.randrange(20)])
                flows[port * per_port + index] = FlowConfig(
                    enable=True, tag=tag, channel=generator.randrange(8), profile=1 + generator.randrange(6),
                    initial_seq=initial, start_offset=generator.randrange(200))
        await self.setup_flows(flows, credit=48)
        idle = [tag for tag in range(ports * per_port) if tag not in used]
        self.tags = sorted(used) + generator.sample(idle, 2 * ports)

        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + RUN_CYCLES)
        await self.drain(stop_at=self.cycle + 40)
        self.replay()
        await self.check_everything(flows)

    async def check_everything(self, flows):
        env = self.env
        analyzer = env.analyzer
        board = self.scoreboard

        # stimulus reached every class
        for tag in self.main_tags:
            counts = class_counts(analyzer, {tag})
            for wanted in (IN_ORDER, REORDERED, DUPLICATE, BEYOND, "crc", "misdelivered", "lost"):
                board.expect(counts[wanted] > 0, f"main flow {tag}: no {wanted} cell, {dict(counts)}")
        counts = class_counts(analyzer)
        self.scoreboard.notes.append(f"verdicts {dict(counts)}")
        # header and framing errors carry no trusted tag
        main = len(self.main_tags)
        board.expect(counts["header"] >= main and counts["framing"] >= 3 * main, f"error classes {dict(counts)}")
        board.expect(counts["reordered"] > 2 * len(self.main_tags), f"few reordered cells {dict(counts)}")
        peaks = misdelivery_peaks(self.bench.arrivals(), env.num_ports, env.flows_per_port)
        board.expect(max(peaks) <= MISDELIVERY_LIMIT, f"the fabric broke the misdelivery limit: {peaks}")
        sent = self.sent_by_tag()
        for tag in self.main_tags:
            model_sent = sum(1 for cell in self.model.sent if cell.tag == tag)
            board.expect(sent.get(tag, 0) == model_sent,
                         f"main flow {tag}: {sent.get(tag, 0)} cells transmitted, model {model_sent}")

        await check_receive_flows(self, self.tags, sent)
        values = await read_port_counters(self.regs, env.num_ports)
        check_port_counters(board, values, analyzer)
        check_every_cell_classified(board, values)
        await self.check_histograms()
        await check_errors(self)
