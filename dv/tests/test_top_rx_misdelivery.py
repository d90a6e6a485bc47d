import random

import pyuvm

from dv.env.jtg_env import JtgTest
from dv.env.rx_support import (
    BAD_KEEP, BAD_LENGTH, BAD_TAG, FLIP_HEADER, FLIP_PAYLOAD, Injector, check_errors,
    check_every_cell_classified, check_port_counters, check_receive_flows, echo_credits, misdelivery_peaks,
    read_port_counters,
)
from dv.model.emission import FlowConfig, Profile, cycles
from dv.model.fabric import MISDELIVERY_LIMIT, MISDELIVERY_SPAN
from dv.model.receive import IN_ORDER, REORDERED

PARAMETER_SETS = [
    dict(NUM_PORTS=4, FLOWS_PER_PORT=256, WINDOW=128),
    dict(NUM_PORTS=8, FLOWS_PER_PORT=512, WINDOW=64),
    dict(NUM_PORTS=8, FLOWS_PER_PORT=512, WINDOW=32),
    dict(NUM_PORTS=8, FLOWS_PER_PORT=512, WINDOW=128),
]
TIMEOUT_S = 1800

CELL_CYCLES = 2
PERIOD_CELLS = MISDELIVERY_SPAN
BURST = MISDELIVERY_LIMIT
FLOWS_PER_BANK = 8
# misdelivery pattern of each period: spread, a burst to a rotating bank, or every other port's burst
# aligned on one bank; a quiet period separates patterns so no 64 cells hold more than 8 misdelivered
PHASES = ["spread"] * 4 + ["quiet"] + ["aligned_first"] * 4 + ["quiet"] + ["aligned_last"] * 2 + ["quiet"] \
    + ["rotating"] * 2 + ["errors"]
DAMAGE = (FLIP_HEADER, BAD_TAG, BAD_KEEP, BAD_LENGTH)


@pyuvm.test()
class MisdeliveryAtLineRate(JtgTest):
    """Every port sends and receives back-to-back 64-byte cells while cells are misdelivered up to the limit."""

    CYCLE_LIMIT = 80_000
    SEED = 53

    def bank_flows(self, bank: int):
        per_port = self.env.flows_per_port
        step = per_port // FLOWS_PER_BANK
        return [bank * per_port + index * step + (bank + index) % step for index in range(FLOWS_PER_BANK)]

    def slot_tag(self, port: int, period: int, slot: int, phase: str):
        """(tag, damage) of the cell in a slot of a port's stream."""
        ports = self.env.num_ports
        home = self.bank_flows(port)[(period * PERIOD_CELLS + slot) % FLOWS_PER_BANK]
        if phase in ("aligned_first", "aligned_last"):
            bank = 0 if phase == "aligned_first" else ports - 1
            if slot < BURST:
                # the bank's own port carries the same flow in the same cycle
                return self.bank_flows(bank)[(period * PERIOD_CELLS + slot) % FLOWS_PER_BANK], ()
            return home, ()
        if phase == "rotating" and slot < BURST:
            bank = (port + 1 + period) % ports
            if bank == port:
                bank = (bank + 1) % ports
            return self.bank_flows(bank)[slot % FLOWS_PER_BANK], ()
        if phase == "spread" and slot % (PERIOD_CELLS // BURST) == port % (PERIOD_CELLS // BURST):
            bank = (port + 1 + slot // BURST) % ports
            if bank == port:
                bank = (bank + 1) % ports
            return self.bank_flows(bank)[(slot + period) % FLOWS_PER_BANK], ()
        if phase == "errors" and slot % 5 == port % 5:
            damage = DAMAGE[(slot // 5 + port) % len(DAMAGE)]
            return self.junk_tag(port), (damage,)
        if phase == "errors" and slot % 7 == 3:
            return home, (FLIP_PAYLOAD,)
        return home, ()

    def junk_tag(self, port: int) -> int:
        return port * self.env.flows_per_port + self.env.flows_per_port // FLOWS_PER_BANK - 1

    def plan(self):
        """Slots of every port, then sequence numbers per flow in the order the checker must take them."""
        ports = self.env.num_ports
        self.slots = []
        for period, phase in enumerate(PHASES):
            for slot in range(PERIOD_CELLS):
                cycle = CELL_CYCLES * (period * PERIOD_CELLS + slot)
                for port in range(ports):
                    tag, damage = self.slot_tag(port, period, slot, phase)
                    self.slots.append((cycle, port, tag, damage))
        by_flow = {}
        for cycle, port, tag, damage in self.slots:
            if not set(damage) & {FLIP_HEADER, BAD_TAG, BAD_KEEP, BAD_LENGTH}:
                by_flow.setdefault(tag, {}).setdefault(cycle, []).append(port)
        self.sequence = {}
        self.expected = {}
        for tag, cycles_of_tag in sorted(by_flow.items()):
            next_seq = self.random.getrandbits(32)
            self.initial[tag] = next_seq
            for cycle in sorted(cycles_of_tag):
                group = sorted(cycles_of_tag[cycle])
                # half the same-cycle groups are numbered against port order, so all but the first are reordered
                backwards = len(group) > 1 and self.random.random() < 0.5
                numbers = [(next_seq + index) & 0xFFFF_FFFF for index in range(len(group))]
                if backwards:
                    numbers.reverse()
                for index, (port, seq) in enumerate(zip(group, numbers)):
                    self.sequence[(cycle, port)] = seq
                    klass = REORDERED if backwards and index > 0 else IN_ORDER
                    self.expected.setdefault(tag, []).append((cycle, port, seq, klass))
                next_seq = (next_seq + len(group)) & 0xFFFF_FFFF
            self.sent[tag] = sum(len(group) for group in cycles_of_tag.values())

    def inject(self, start: int) -> int:
        for cycle, port, tag, damage in self.slots:
            self.injector.cell(port, start + cycle, tag, self.sequence.get((cycle, port), 0), 64, damage=damage)
        return start + CELL_CYCLES * PERIOD_CELLS * len(PHASES)

    async def scenario(self):
        env = self.env
        ports = env.num_ports
        per_port = env.flows_per_port
        self.random = random.Random(self.SEED)
        self.initial = {}
        self.sent = {}
        await self.wait_init()
        echo_credits(self.bench, delay=8)
        self.injector = Injector(self.bench, env.timebase, per_port, seed=self.SEED)
        self.plan()
        for tag in sorted(self.initial):
            await self.write_rx_flow(tag, self.initial[tag])

        # every transmitter sends back to back while the receivers take the planned cells
        await self.write_profile(0, Profile(length=64, a=cycles(CELL_CYCLES)))
        await self.apply_profiles()
        flows = {port * per_port + per_port - 1: FlowConfig(enable=True, tag=port * per_port + per_port - 1)
                 for port in range(ports)}
        await self.setup_flows(flows, credit=64, channels=[0])
        n0 = await self.start_run(lead=200)
        end = self.inject(max(n0, self.cycle + 10))
        await self.bench.wait_cycle(end + 64)
        await self.drain(stop_at=self.cycle + 20)
        self.replay()
        await self.check_everything(flows)

    async def check_everything(self, flows):
        env = self.env
        analyzer = env.analyzer
        board = self.scoreboard
        self.injector.check_schedule(board)
        peaks = misdelivery_peaks(self.bench.arrivals(), env.num_ports, env.flows_per_port)
        board.expect(max(peaks) == MISDELIVERY_LIMIT, f"misdelivered cells per {MISDELIVERY_SPAN}: {peaks}")

        for tag, planned in self.expected.items():
            want = [(seq, klass) for _, _, seq, klass in sorted(planned)]
            got = [(verdict.seq, verdict.klass) for verdict in analyzer.verdicts if verdict.flow == tag]
            board.expect(got == want, f"model classes of flow {tag} differ from arrival order")
        sent_tx = [len(cells) for cells in self.bench.tx.cells]
        board.notes.append(f"cells sent per port {sent_tx}, received {len(self.bench.arrivals())}")
        for port, count in enumerate(sent_tx):
            board.expect(count >= PERIOD_CELLS * len(PHASES) // 2, f"port {port} sent only {count} cells")

        tags = sorted(self.expected) + [self.junk_tag(port) for port in range(env.num_ports)]
        await check_receive_flows(self, tags, self.sent)
        values = await read_port_counters(self.regs, env.num_ports)
        check_port_counters(board, values, analyzer)
        check_every_cell_classified(board, values)
        await check_errors(self)
