import random

import pyuvm

from dv.env.jtg_env import JtgTest
from dv.env.rx_support import (
    BAD_KEEP, CYCLE_UNITS, FLIP_HEADER, FLIP_PAYLOAD, STALE, Injector, check_port_counters, check_receive_flows,
    echo_credits, misdelivery_peaks, read_port_counters,
)
from dv.model.cell import beat_count
from dv.model.emission import FlowConfig, Profile, cycles
from dv.model.fabric import MISDELIVERY_LIMIT

PARAMETER_SETS = [
    dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64),
    dict(NUM_PORTS=8, FLOWS_PER_PORT=512, WINDOW=64),
]
TIMEOUT_S = 1800

SNAP_LIMIT = 4096
SNAP_LEAD = 600
TRAFFIC_AFTER = 2500
# a register read may show the state of the cycle after its acceptance
READ_SLACK = 1
FLOWS_PER_BANK = 4
LENGTHS = (64, 64, 96, 128, 160, 256)
DAMAGE = ((FLIP_PAYLOAD,), (FLIP_HEADER,), (BAD_KEEP,), (STALE,))


@pyuvm.test()
class SnapshotBetweenUpdates(JtgTest):
    """A snapshot lands between back-to-back updates of one flow; a second one fires during the copy."""

    CYCLE_LIMIT = 90_000
    SEED = 61

    def home_tags(self, bank: int):
        """Flows spread over the bank, so a copy that stops short or skips entries shows."""
        per_port = self.env.flows_per_port
        return [bank * per_port + (per_port - 1 - 9) * index // (FLOWS_PER_BANK - 1) + 9 - index
                for index in range(FLOWS_PER_BANK)]

    def boundary_cells(self, p: int):
        """(port, cycle, tag, length, damage) of the cells placed exactly around cycle p."""
        ports = self.env.num_ports
        per_port = self.env.flows_per_port
        flow = self.boundary_tag
        cells = [(0, cycle, flow, 64, ()) for cycle in range(p - 40, p + 80, 2)]
        # the cell of p - 2 ends in p, so it is left out
        cells += [(1, p - 7, per_port + 2, 64, (FLIP_HEADER,)), (1, p - 4, flow, 64, ()), (1, p - 2, flow, 96, ()),
                  (1, p + 2, flow, 64, ()), (1, p + 5, per_port + 2, 64, (BAD_KEEP,))]
        if ports >= 8:
            cells += [(2, p - 1, flow, 64, ()), (3, p, flow, 64, ()), (3, p + 3, flow, 64, ())]
            cells += [(4, p - 3, self.home_tags(4)[0], 256, ()), (5, p, self.home_tags(5)[0], 256, ())]
            cells += [(6, p - 1, 6 * per_port + 2, 64, (FLIP_HEADER,)), (6, p + 1, self.home_tags(6)[1], 64, (FLIP_PAYLOAD,))]
            cells += [(7, p - 2, self.home_tags(7)[1], 64, (STALE,)), (7, p, self.home_tags(7)[2], 64, (BAD_KEEP,))]
        return cells

    def plan(self, p: int, start: int, end: int):
        """Boundary cells, with home traffic filling every gap on every port from start to end."""
        fixed = self.boundary_cells(p)
        items = list(fixed)
        for port in range(self.env.num_ports):
            cursor = start
            stops = sorted((cycle, beat_count(length)) for where, cycle, _, length, _ in fixed if where == port)
            for stop, beats in stops + [(end, 0)]:
                while True:
                    length = self.random.choice(LENGTHS)
                    if cursor + beat_count(length) > stop:
                        break
                    tag = self.random.choice(self.home_tags(port))
                    damage = self.random.choice(DAMAGE) if self.random.random() < 0.06 else ()
                    items.append((port, cursor, tag, length, damage))
                    cursor += beat_count(length) + self.random.choice((0, 0, 0, 1, 3))
                cursor = max(cursor, stop + beats)

        # numbered in the order the checker takes them, by last beat, so every flow is in order
        seq = {}
        numbered = []
        for port, cycle, tag, length, damage in sorted(items, key=lambda item: (item[1] + beat_count(item[3]), item[0])):
            numbered.append((port, cycle, tag, seq.get(tag, 0), length, damage))
            seq[tag] = seq.get(tag, 0) + 1
        for port, cycle, tag, number, length, damage in sorted(numbered, key=lambda item: (item[0], item[1])):
            self.injector.cell(port, cycle, tag, number, length, damage=damage)
        self.sent = seq

    async def scenario(self):
        env = self.env
        regs = self.regs
        ports = env.num_ports
        per_port = env.flows_per_port
        self.random = random.Random(self.SEED)
        self.boundary_tag = 3
        await self.wait_init()
        echo_credits(self.bench, delay=8)
        for port in range(ports):
            await self.set_histogram(port, 2 * port * CYCLE_UNITS, 18 + port % 3)
        await self.set_rx_corr(ports - 1, 4321)

        # port 0 transmits back to back, so its transmit counters move every other cycle
        await self.write_profile(0, Profile(length=64, a=cycles(2)))
        await self.write_profile(1, Profile(length=128, a=cycles(9.5)))
        await self.apply_profiles()
        flows = {port * per_port + per_port - 1: FlowConfig(enable=True, tag=port * per_port + per_port - 1,
                                                            profile=min(port, 1), channel=port % 8)
                 for port in range(ports)}
        await self.setup_flows(flows, credit=64, channels=range(8))
        n0 = await self.start_run(lead=200)
        await self.bench.wait_cycle(n0 + 50)

        self.injector = Injector(self.bench, env.timebase, per_port, seed=self.SEED)
        snap_time = env.timebase.time(self.cycle + SNAP_LEAD)
        await regs.write64("SNAP_TIME_LO", snap_time)
        armed = await regs.control("ARM_SNAPSHOT")
        self.p = p = env.timebase.fire_cycle(armed, snap_time)
        self.plan(p, self.cycle + 30, p + TRAFFIC_AFTER)
        await self.watch_copy(p)

        await self.bench.wait_cycle(p + TRAFFIC_AFTER + 16)
        await self.drain(stop_at=self.cycle + 20)
        self.replay()
        await self.check_everything(flows)

    async def watch_copy(self, p: int):
        """Polls STATUS and ERR through the copy, arming a second snapshot once the first is busy."""
        regs = self.regs
        busy = regs.map.mask("STATUS", "SNAP_BUSY")
        armed = regs.map.mask("STATUS", "SNAP_ARMED")
        done = regs.map.mask("ERR", "SNAP_DONE")
        self.status_trace = []
        self.err_trace = []
        self.second = None
        while True:
            status, accepted = await regs.read_timed("STATUS")
            self.status_trace.append((accepted, status))
            err, err_accepted = await regs.read_timed("ERR")
            self.err_trace.append((err_accepted, err))
            if self.second is None and status & busy and accepted >= p:
                # a time already passed fires two cycles after the arming write
                past = self.env.timebase.time(p)
                await regs.write64("SNAP_TIME_LO", past)
                second_armed = await regs.control("ARM_SNAPSHOT")
                self.second = self.env.timebase.fire_cycle(second_armed, past)
            if accepted > p and not status & (busy | armed) and err & done:
                break
            if accepted > p + 2 * SNAP_LIMIT:
                self.scoreboard.error(f"snapshot fired in cycle {p} still not done in cycle {accepted}")
                break
        for _ in range(20):
            self.status_trace.append((await regs.read_timed("STATUS"))[::-1])

    def check_copy_timing(self, p: int):
        board = self.scoreboard
        regs = self.regs
        busy = regs.map.mask("STATUS", "SNAP_BUSY")
        armed = regs.map.mask("STATUS", "SNAP_ARMED")
        done = regs.map.mask("ERR", "SNAP_DONE")
        refused = regs.map.mask("ERR", "SNAP_REFUSED")
        early = [cycle for cycle, status in self.status_trace if status & busy and cycle < p - READ_SLACK]
        board.expect(not early, f"SNAP_BUSY set in cycle {early[:1]}, before the snapshot cycle {p}")
        unarmed = [cycle for cycle, status in self.status_trace if not status & armed and cycle < p - READ_SLACK]
        board.expect(not unarmed, f"SNAP_ARMED clear in cycle {unarmed[:1]} before the snapshot fired in {p}")
        busy_cycles = [cycle for cycle, status in self.status_trace if status & busy and cycle >= p]
        board.expect(bool(busy_cycles), "SNAP_BUSY never seen after the snapshot fired")
        if not busy_cycles:
            return
        last_busy = max(busy_cycles)
        cleared = min((cycle for cycle, status in self.status_trace if cycle > last_busy and not status & busy),
                      default=None)
        self.scoreboard.notes.append(f"snapshot in cycle {p}: busy seen until {last_busy}, clear from {cleared}")
        board.expect(last_busy < p + SNAP_LIMIT, f"SNAP_BUSY still set in cycle {last_busy}, {last_busy - p} after {p}")
        done_clear = max((cycle for cycle, err in self.err_trace if not err & done), default=None)
        done_set = min((cycle for cycle, err in self.err_trace if err & done), default=None)
        board.expect(done_set is not None, "ERR.SNAP_DONE never set")
        if done_set is not None:
            board.expect(done_clear is None or done_clear <= p + SNAP_LIMIT + READ_SLACK,
                         f"ERR.SNAP_DONE still clear in cycle {done_clear}, {done_clear - p} after {p}")
            board.expect(done_set >= p, f"ERR.SNAP_DONE set in cycle {done_set} before the snapshot")
            board.expect(done_set + READ_SLACK >= last_busy,
                         f"ERR.SNAP_DONE set in cycle {done_set} while SNAP_BUSY was still set in {last_busy}")

        # the second snapshot fired inside the copy, so it is refused and the copy goes on
        board.expect(self.second is not None and self.second + READ_SLACK < last_busy,
                     f"the second snapshot (cycle {self.second}) did not fire inside the copy (busy until {last_busy})")
        final_err = self.err_trace[-1][1]
        board.expect(final_err & refused, f"ERR {final_err:#x} without SNAP_REFUSED after a snapshot during the copy")
        again = [cycle for cycle, status in self.status_trace if cycle > (cleared or last_busy) and status & busy]
        board.expect(not again, f"SNAP_BUSY set again in cycle {again[:1]}: the refused snapshot started a copy")

    async def check_everything(self, flows):
        env = self.env
        board = self.scoreboard
        regs = self.regs
        p = self.p
        analyzer = env.analyzer
        arrivals = self.bench.arrivals()
        self.injector.check_schedule(board)
        peaks = misdelivery_peaks(arrivals, env.num_ports, env.flows_per_port)
        board.expect(max(peaks) <= MISDELIVERY_LIMIT, f"stimulus breaks the misdelivery limit: {peaks}")

        frozen = analyzer.snapshot(arrivals, p, self.model)
        # the boundary flow changes in the cycles on both sides of p, so an off-by-one copy shows
        around = [analyzer.snapshot(arrivals, cycle, self.model).stats[self.boundary_tag].cells
                  for cycle in (p - 1, p, p + 1)]
        board.expect(len(set(around)) == 3, f"boundary flow cells around the snapshot {around}: stimulus too sparse")
        later = analyzer.snapshot(arrivals, self.second or p, self.model)
        board.expect(later.stats[self.boundary_tag].cells != frozen.stats[self.boundary_tag].cells,
                     "the refused snapshot's cycle holds the same counts, so a restarted copy would not show")
        self.check_copy_timing(p)

        ports = env.num_ports
        tags = sorted({self.boundary_tag} | {tag for bank in range(ports) for tag in self.home_tags(bank)})
        tags += [env.flows_per_port + 2, ports * env.flows_per_port - 2]
        for tag in tags:
            words = await regs.table_read("STATS_SNAP", tag)
            board.check_flow_stats(tag, words, frozen, "snapshot")
        values = await read_port_counters(regs, ports, "PORT_SNAP")
        check_port_counters(board, values, frozen, "snapshot")
        await self.check_histograms("HIST_SNAP", frozen)

        await check_receive_flows(self, tags, self.sent)
        values = await read_port_counters(regs, ports)
        check_port_counters(board, values, analyzer)
