import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import CHOICE_LEAD, FlowConfig, Profile, cycles
from dv.model.fabric import FabricSettings

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600

# the timer, like the credit counter, holds in cycle c + 1 what cycle c made of it. After the
# N-th consecutive starving cycle e it holds N in cycle e + 1, which sets ERR.CREDIT_STARVED in
# that cycle. ERR then reads 1 from cycle e + 2, and irq_o, registered from ERR & ERR_MASK, is
# high from cycle e + 3.
ERR_DELAY = 2
IRQ_DELAY = 3
TIMEOUT_IDLE = 37
TIMEOUT_POP = 23
DUE_IDLE = 40
DUE_ONE = 300
DUE_POP = 600
RETURN_AT = 900
DUE_STALE = 1100
TIMEOUT_STALE = 120
CROWD = (20, 21, 22)
STALE = (20, 21)


@pyuvm.test()
class StarvationToTheCycle(JtgTest):
    """ERR.CREDIT_STARVED in the exact cycle, seen on irq_o, for four starving episodes.

    Port 0 channel 5 has no credit and one cell due in run cycle 40. Port 1 channel 0 has
    timeout 1. Port 0 channel 2 has one credit for three cells due together, so its starving run
    starts in the cycle after the pop of the first, and again after a single returned credit.
    Port 1 channel 4 has no credit and two cells due together, and the flow entry of the head is
    rewritten while it starves. Without credit the stale head is never chosen, so it is not
    dropped and the run goes on.
    """

    CYCLE_LIMIT = 20_000
    FABRIC = FabricSettings(withhold=1.0)
    SEED = 7

    async def scenario(self):
        await self.wait_init()
        regs = self.regs
        starved = regs.map.mask("ERR", "CREDIT_STARVED")
        await self.write_profile(0, Profile(length=64, a=cycles(5000)))
        await self.apply_profiles()

        side = self.env.flows_per_port
        flows = {
            3: FlowConfig(enable=True, tag=3, channel=5, start_offset=DUE_IDLE),
            side + 9: FlowConfig(enable=True, tag=side + 9, channel=0, start_offset=DUE_ONE),
        }
        for flow in CROWD:
            flows[flow] = FlowConfig(enable=True, tag=flow, channel=2, start_offset=DUE_POP)
        for flow in STALE:
            flows[side + flow] = FlowConfig(enable=True, tag=side + flow, channel=4, start_offset=DUE_STALE)
        await self.setup_flows(flows, credit=0, channels=[])
        await self.set_credit(0, 2, 1)
        await self.set_starve_timeout(0, 5, TIMEOUT_IDLE)
        await self.set_starve_timeout(0, 2, TIMEOUT_POP)
        await self.set_starve_timeout(1, 0, 1)
        await self.set_starve_timeout(1, 4, TIMEOUT_STALE)
        await regs.write("ERR_MASK", starved)

        n0 = await self.start_run()
        # offer from two cycles before the due cycle, counter zero throughout
        expected = [
            ("no credit", n0 + DUE_IDLE - CHOICE_LEAD + TIMEOUT_IDLE - 1),
            ("timeout 1", n0 + DUE_ONE - CHOICE_LEAD),
            # the first cell takes the one credit two cycles ahead of its due cycle
            ("after a pop", n0 + DUE_POP - CHOICE_LEAD + 1 + TIMEOUT_POP - 1),
            # returned in r, counted in r + 1, used by the choice in r + 2
            ("after a return", n0 + RETURN_AT + 3 + TIMEOUT_POP - 1),
            ("stale head", n0 + DUE_STALE - CHOICE_LEAD + TIMEOUT_STALE - 1),
        ]
        reads = []
        for number, (name, set_cycle) in enumerate(expected):
            if name == "after a return":
                self.bench.credit.add(n0 + RETURN_AT, 0, 2, 1)
            if name == "stale head":
                await self.bench.wait_cycle(n0 + DUE_STALE + 8)
                head = side + STALE[0]
                rewritten = FlowConfig(enable=True, tag=head, channel=4, start_offset=DUE_STALE, initial_seq=50)
                _, rewrite_accepted, rewrite_idle = await self.timed_flow_write(head, rewritten)
                self.scoreboard.expect(rewrite_idle < set_cycle, f"the rewrite ended in cycle {rewrite_idle}")
            if name == "no credit":
                # poll ERR across the set cycle as well
                while self.cycle < set_cycle + 8:
                    value, accepted = await regs.read_timed("ERR")
                    reads.append((accepted, value & starved))
            await self.bench.wait_cycle(set_cycle + IRQ_DELAY + 4)
            await regs.write("ERR", starved)
            await self.bench.wait_cycles(4)

        await self.bench.wait_cycle(n0 + DUE_STALE + 200)
        await self.drain(stop_at=self.cycle + 20)
        self.replay()
        self.check_transmit()
        await self.check_flows(flows)
        await self.check_credit_counts(exact=True)

        board = self.scoreboard
        performed = self.model.write_cycle(rewrite_accepted, head)
        board.notes.append(f"rewrite of flow {head} accepted in cycle {rewrite_accepted}, performed in {performed}")
        board.expect(performed is not None and performed <= rewrite_idle,
                     f"model performs the rewrite accepted in {rewrite_accepted} in {performed},"
                     f" TBL_CMD found idle in {rewrite_idle}")
        model_sets = [cycle for cycle, _, _ in self.model.starved_errors]
        board.expect(model_sets == [cycle for _, cycle in expected],
                     f"model starvation cycles {self.model.starved_errors}, test {expected}")
        rises = [cycle for cycle in self.bench.irq_trace if cycle - 1 not in self.bench.irq_trace]
        want = [cycle + IRQ_DELAY for _, cycle in expected]
        board.notes.append(f"irq_o rises in {rises}, expected {want} (run cycle 0 is {n0})")
        for (name, cycle), rise in zip(expected, rises + [None] * len(expected)):
            board.expect(rise == cycle + IRQ_DELAY,
                         f"starvation {name}: irq_o rose in cycle {rise}, expected {cycle + IRQ_DELAY}"
                         f" (N-th starving cycle {cycle})")
        board.expect(len(rises) == len(expected), f"irq_o rose {len(rises)} times, expected {len(expected)}")
        visible = expected[0][1] + ERR_DELAY
        # a read may show the state of the cycle after its acceptance
        wrong = [(cycle, value) for cycle, value in reads
                 if (cycle < visible - 1 and value) or (cycle >= visible and not value)]
        board.expect(not wrong, f"ERR reads around cycle {visible}, the first that holds the bit: {wrong[:4]}")
        board.notes.append(f"ERR reads (cycle, bit) {[read for read in reads if abs(read[0] - visible) < 12]}")
