import random

import numpy as np
import pyuvm

from dv.env.jtg_env import JtgTest
from dv.env.rx_support import CYCLE_UNITS, Injector, check_errors
from dv.model import fabric as fab
from dv.model.emission import FlowConfig, KIND_RANDOM, Profile, cycles
from dv.model.fabric import FabricSettings
from dv.model.cell import decode_header
from dv.model.receive import LATENCY_MAX, STALE_DISTANCE, STALE_EPOCH
from dv.model.timebase import CORRECTION_DELAY

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600

STEPS = [1 << 20, -(1 << 19) + 5, 3, -(1 << 24), 1 << 30, 77, -1000]


def stall_pattern(seed: int, length: int = 8192):
    """Bursty tready: runs of low cycles, so first beats wait several cycles."""
    generator = np.random.default_rng(seed)
    ready = np.ones(length, dtype=bool)
    position = 0
    while position < length:
        position += int(generator.integers(4, 40))
        ready[position:position + int(generator.integers(1, 9))] = False
        position += 9
    return lambda cycle: bool(ready[cycle % length])


@pyuvm.test()
class LatencyThroughStepsAndStalls(JtgTest):
    """Corrections, steps while first beats wait on tready, epoch correction, stale cells and histograms."""

    CYCLE_LIMIT = 40_000
    FABRIC = FabricSettings(delay=12, jitter=30, credit_delay=5)
    SEED = 5

    async def scenario(self):
        await self.wait_init()
        await self.set_tx_corr(0, -5000)
        await self.set_rx_corr(0, 777)
        await self.set_tx_corr(1, 123456)
        await self.set_rx_corr(1, -99)
        await self.set_histogram(0, 1_000_000, 17)
        await self.set_histogram(1, 0, 20)
        await self.write_profile(0, Profile(kind=KIND_RANDOM, length=128, a=cycles(9), b=cycles(20)))
        await self.write_profile(1, Profile(length=64, a=cycles(11.5)))
        await self.apply_profiles()

        side = self.env.flows_per_port
        flows = {
            0: FlowConfig(enable=True, tag=0, profile=0, seed=0x1234_5678, start_offset=0),
            1: FlowConfig(enable=True, tag=1, channel=4, profile=1, start_offset=7),
            side: FlowConfig(enable=True, tag=side + 2, channel=0, profile=1, start_offset=2),
        }
        await self.setup_flows(flows, credit=64)
        # one cell of flow 1 is held back across four steps, so it arrives stale
        self.env.fabric.plan(1, 20, fab.HOLD, depth=WINDOW_HOLD)
        for port in range(self.env.num_ports):
            self.bench.tready_pattern[port] = stall_pattern(100 + port)

        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + 300)
        for step in STEPS:
            await self.step_time(step)
            await self.bench.wait_cycles(260)
        await self.bench.wait_cycle(self.cycle + 300)
        await self.drain(stop_at=self.cycle + 60)

        self.replay()
        self.check_transmit()
        analyzer = self.env.analyzer
        distances = {verdict.epoch_distance for verdict in analyzer.verdicts if verdict.kind == "classified"}
        self.scoreboard.expect({0, 1} <= distances, f"epoch distances seen {sorted(distances)}")
        self.scoreboard.expect(analyzer.counters[1][STALE_EPOCH] + analyzer.counters[0][STALE_EPOCH] >= 1,
                               "no stale cell")
        slipped = sum(1 for cell in self.model.sent if cell.first_accept > cell.first_present)
        self.scoreboard.expect(slipped > 20, f"only {slipped} first beats waited on tready")
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_histograms()
        await self.check_credit_counts(exact=True)


WINDOW_HOLD = 150

# the only step of LatencyBeforeAnyStep, large enough that a missing or doubled correction shows
ONLY_STEP = (1 << 30) + 12_345
ONLY_STEP_AT = 400
# cells of the port 0 flow sent shortly before the step and held until after it
HELD_ACROSS_STEP = range(24, 29)
INJECT_SPACING = 12


@pyuvm.test()
class LatencyBeforeAnyStep(JtgTest):
    """Latency correction while no step, and then exactly one step, has been applied since reset.

    Port 1 receives injected cells of bank 1, one receive flow each, so a flow's minimum,
    maximum and sum all equal its cell's latency. Before the step the time base is in epoch
    0, so epoch fields 255 to 253 name only steps never applied, and every correction term is
    zero. After the step, cells stamped before it carry epoch fields 0 to 254, which name S_1
    and, at distances 2 and 3, older steps never applied. A port 0 flow runs through both
    phases, with cells sent before the step held in the fabric until after it.
    """

    CYCLE_LIMIT = 12_000
    FABRIC = FabricSettings(delay=10, jitter=6, credit_delay=5)
    SEED = 7

    def inject(self, start: int, tags, fields, latencies):
        """One cell per tag on port 1, INJECT_SPACING cycles apart; returns their first-beat cycles."""
        planned = []
        for number, (tag, field, latency) in enumerate(zip(tags, fields, latencies)):
            cycle = start + INJECT_SPACING * number
            self.injector.cell(1, cycle, tag, 0, 64, latency=latency, epoch=field)
            planned.append(cycle)
        return planned

    async def scenario(self):
        env = self.env
        side = env.flows_per_port
        rx_corr = 4321
        await self.wait_init()
        await self.set_tx_corr(0, -3000)
        await self.set_rx_corr(0, 611)
        await self.set_rx_corr(1, rx_corr)
        await self.set_histogram(0, 0, 18)
        await self.set_histogram(1, 0, 19)
        await self.write_profile(0, Profile(length=96, a=cycles(14)))
        await self.apply_profiles()
        flows = {0: FlowConfig(enable=True, tag=0, profile=0, start_offset=3)}
        await self.setup_flows(flows, credit=32)
        for seq in HELD_ACROSS_STEP:
            env.fabric.plan(0, seq, fab.HOLD, depth=8)

        # (tag, written latency) of every injected cell, None when stale
        self.injector = Injector(self.bench, env.timebase, side, seed=self.SEED)
        written = {}
        distances = range(STALE_DISTANCE + 1)
        tags = [side + 10 + distance for distance in distances]
        latencies = [(8 + 7 * distance) * CYCLE_UNITS + 1000 * distance + 3 for distance in distances]
        self.inject(self.cycle + 30, tags, [-distance for distance in distances], latencies)
        for distance, tag, latency in zip(distances, tags, latencies):
            written[tag] = (distance, None if distance == STALE_DISTANCE else latency - rx_corr)

        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + ONLY_STEP_AT)
        bvalid = await self.step_time(ONLY_STEP)
        applied = env.timebase.steps[-1][0]
        await self.bench.wait_cycle(bvalid + 8)

        # stamps from before the step, but at distance 0 a stamp from after it
        tags = [side + 20 + distance for distance in distances]
        start = self.cycle + 30
        timebase = env.timebase
        latencies = []
        for distance in distances:
            cycle = start + INJECT_SPACING * distance
            sent = applied - 20 - 3 * distance if distance else applied + 2
            latencies.append(timebase.time(cycle) - timebase.time(sent))
        self.inject(start, tags, [1 - distance for distance in distances], latencies)
        for distance, tag, latency in zip(distances, tags, latencies):
            correction = ONLY_STEP if 1 <= distance < STALE_DISTANCE else 0
            written[tag] = (distance, None if distance == STALE_DISTANCE else latency - rx_corr - correction)

        await self.bench.wait_cycle(self.cycle + 300)
        await self.drain(stop_at=self.cycle + 40)
        self.replay()
        board = self.scoreboard
        analyzer = env.analyzer
        self.injector.check_schedule(board)
        self.check_transmit()

        # the model against the latencies written down from the epoch rule
        for tag, (distance, latency) in written.items():
            verdicts = [verdict for verdict in analyzer.verdicts if verdict.flow == tag]
            got = [(verdict.epoch_distance, verdict.latency) for verdict in verdicts]
            board.expect(got == [(distance, latency)], f"model flow {tag}: (distance, latency) {got},"
                                                       f" written {(distance, latency)}")
        crossed = sorted(verdict.seq for verdict in analyzer.verdicts
                         if verdict.flow == 0 and verdict.epoch_distance == 1)
        board.notes.append(f"port 0 cells received one epoch late {crossed}")
        board.expect(len(crossed) >= 3, f"only {crossed} of the port 0 cells crossed the step")

        for tag in written:
            words = await self.regs.table_read("STATS_LIVE", tag)
            board.check_flow_stats(tag, words, analyzer)
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_histograms()
        await self.check_credit_counts(exact=True)
        await check_errors(self)


MASK32 = 0xFFFF_FFFF
MASK64 = (1 << 64) - 1


@pyuvm.test()
class CorrectionWrittenDuringTraffic(JtgTest):
    """TX_CORR of port 0 written while its flow sends a first beat every other cycle.

    The low half alone, the high half alone and both halves, low first, are written eight times
    each, the issue cycle moving by one from write to write, so a write's BVALID falls two and
    three cycles before the first beat that must carry it. Every value keeps the correction
    negative, so every latency stays within 0 to 2^40 - 1 and shows the correction of its cell.
    Port 1 sends under tready stalls, and its low half is written after the sweep so that the
    change falls while a first beat waits.
    """

    CYCLE_LIMIT = 20_000
    FABRIC = FabricSettings(delay=10, jitter=4, credit_delay=5)
    SEED = 31
    INITIAL = -(8 << 32) + 0x1234
    MODES = ("low", "high", "pair")
    SWEEP = range(8)
    SPACING = 40
    FIRST_WRITE = 200
    STALLED_WRITES = 12

    async def scenario(self):
        await self.wait_init()
        await self.set_tx_corr(0, self.INITIAL)
        await self.set_rx_corr(0, 321)
        await self.set_tx_corr(1, -777_777)
        await self.set_rx_corr(1, 45)
        await self.set_histogram(0, 0, 30)
        await self.set_histogram(1, 0, 20)
        await self.write_profile(0, Profile(length=64, a=cycles(2)))
        await self.write_profile(1, Profile(length=96, a=cycles(3.5)))
        await self.apply_profiles()
        side = self.env.flows_per_port
        flows = {
            0: FlowConfig(enable=True, tag=0, channel=0, profile=0, start_offset=10),
            side: FlowConfig(enable=True, tag=side + 1, channel=2, profile=1, start_offset=12),
        }
        await self.setup_flows(flows, credit=64)
        self.bench.tready_pattern[1] = stall_pattern(300)

        n0 = await self.start_run()
        generator = random.Random(self.SEED)
        words = [self.INITIAL & MASK32, (self.INITIAL >> 32) & MASK32]
        writes = []
        start = n0 + self.FIRST_WRITE
        for number, (mode, offset) in enumerate((mode, offset) for mode in self.MODES for offset in self.SWEEP):
            await self.bench.wait_cycle(start + self.SPACING * number + offset)
            halves = {"low": [0], "high": [1], "pair": [0, 1]}[mode]
            done = []
            for half in halves:
                old = words[half]
                if half:
                    word = 0xFFFF_FFF8 + (old - 0xFFFF_FFF8 + 1 + generator.randrange(3)) % 4
                else:
                    word = generator.getrandbits(32)
                issued = self.cycle
                bvalid = await self.write_tx_corr(0, half, word)
                lag = bvalid - issued
                words[half] = word
                done.append((half, bvalid, old, word))
            writes.append((mode, offset, done))

        # port 1: the low half written so that its BVALID falls at the start of a tready stall
        stalled = []
        ready = self.bench.tready_pattern[1]
        for _ in range(self.STALLED_WRITES):
            start = self.cycle + lag + 10
            while ready(start) or not ready(start - 1) or ready(start + 1) or ready(start + 2):
                start += 1
            await self.bench.wait_cycle(start - lag)
            stalled.append(await self.write_tx_corr(1, 0, 0x8000_0000 | generator.getrandbits(31)))
        await self.bench.wait_cycles(200)
        await self.drain(stop_at=self.cycle + 40)
        self.replay()
        self.check_transmit()
        self.check_boundaries(writes)
        accepted = {record["first"] for record in self.bench.tx.cells[1]}
        waiting = {cycle for cycle, _ in self.bench.tx.first_beats[1] if cycle not in accepted}
        across = [bvalid for bvalid in stalled if {bvalid + 1, bvalid + 2} <= waiting]
        self.scoreboard.notes.append(f"port 1: writes with BVALID in {stalled}, a first beat waiting across the"
                                     f" change in {across}")
        self.scoreboard.expect(len(across) >= 2, f"port 1: only {len(across)} writes met a waiting first beat")
        await self.check_flows(flows)
        await self.check_latency(0, flows[0])
        await self.check_ports()
        await self.check_histograms()
        await self.check_credit_counts(exact=True)

    def observed_corrections(self, port):
        """First-beat accept cycle and the correction its stamp carries, for every cell of the port."""
        found = []
        for record in self.bench.tx.cells[port]:
            stamp = decode_header(record["data"]).timestamp
            found.append((record["first"], (stamp - self.env.timebase.time(record["first"])) & MASK64))
        return found

    def check_boundaries(self, writes):
        """For each half written, the last cell with the old half and the first with the new one."""
        board = self.scoreboard
        cells = self.observed_corrections(0)
        accepts = [cycle for cycle, _ in cells]
        met = {mode: set() for mode in self.MODES}
        for mode, offset, done in writes:
            for half, bvalid, old, word in done:
                where = f"{mode} write, offset {offset}, TX_CORR_{'HI' if half else 'LO'} = {word:#010x}" \
                        f" with BVALID in {bvalid}"
                first_new = min((cycle for cycle in accepts if cycle >= bvalid + CORRECTION_DELAY), default=None)
                last_old = max((cycle for cycle in accepts if cycle < bvalid + CORRECTION_DELAY), default=None)
                if first_new is None or last_old is None:
                    board.error(f"{where}: no first beat on both sides")
                    continue
                met[mode].add(first_new - bvalid)
                window = [(cycle, (value >> (32 * half)) & MASK32) for cycle, value in cells
                          if last_old - 8 <= cycle <= first_new + 8]
                seen_new = min((cycle for cycle, value in window if value == word and cycle > last_old - 8),
                               default=None)
                board.notes.append(f"{where}: first new half in {seen_new}, wanted {first_new}")
                if dict(window).get(last_old) != old or seen_new != first_new:
                    board.error(f"{where}: first cell with the new half accepted in {seen_new}, wanted {first_new}"
                                f" (last old in {last_old}); half by accept cycle"
                                f" {[(cycle, hex(value)) for cycle, value in window]}")
        board.notes.append(f"first new stamp this many cycles after BVALID, by mode {met}")
        for mode, found in met.items():
            wanted = {CORRECTION_DELAY, CORRECTION_DELAY + 1}
            board.expect(wanted <= found, f"{mode}: first new stamp {sorted(found)} cycles after BVALID,"
                                          f" {sorted(wanted)} wanted")

    async def check_latency(self, flow, config):
        """Latency minimum, maximum and sum that the receiver reports, from the model's stamps."""
        env = self.env
        timebase = env.timebase
        stamps = {(cell.tag, cell.seq): (timebase.time(cell.first_accept)
                                         + env.tx_corr[cell.port].at(cell.first_accept)) & MASK64
                  for cell in self.model.sent}
        latencies = []
        for verdict in env.analyzer.verdicts:
            if verdict.flow != config.tag or verdict.latency is None:
                continue
            received = (timebase.time(verdict.cycle) - env.analyzer.rx_corr[verdict.port]) & MASK64
            latency = (received - stamps[(config.tag, verdict.seq)]) & MASK64
            latency = latency - (1 << 64) if latency >> 63 else latency
            latencies.append(min(max(latency, 0), LATENCY_MAX))
        words = await self.regs.table_read("STATS_LIVE", config.tag)
        got = (words[10] | (words[11] & 0xFF) << 32, words[12] | (words[13] & 0xFF) << 32,
               words[14] | words[15] << 32)
        want = (min(latencies), max(latencies), sum(latencies) & MASK64) if latencies else None
        self.scoreboard.notes.append(f"flow {flow}: {len(latencies)} latencies, minimum, maximum, sum read {got},"
                                     f" from the model's stamps {want}")
        self.scoreboard.expect(got == want, f"flow {flow}: latency minimum, maximum, sum read {got},"
                                            f" from the model's stamps {want}")
