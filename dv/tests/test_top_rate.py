from bisect import bisect_left

import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import FlowConfig, KIND_CONSTANT, KIND_ON_OFF, KIND_RAMP, Profile, cycles

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 1200

WINDOW_CELLS = 10_000
RUN_CELLS = WINDOW_CELLS + 300
FRAC_BITS = 24
ONE = 1 << FRAC_BITS
GAP_MASK = (1 << 40) - 1


def signed40(value: int) -> int:
    value &= GAP_MASK
    return value - (1 << 40) if value >> 39 else value


def ideal_times(profile: Profile, start_offset: int, count: int):
    """I_0 to I_count in 48.24 cycles, from the gap of each profile kind."""
    times = [start_offset << FRAC_BITS]
    ramp = profile.a
    for k in range(count):
        if profile.kind == KIND_CONSTANT:
            gap = profile.a
        elif profile.kind == KIND_ON_OFF:
            burst = profile.burst or 1
            gap = profile.a if k % burst < burst - 1 else profile.b
        elif profile.kind == KIND_RAMP:
            gap = ramp
            step = signed40(profile.step)
            ramp = min(ramp + step, profile.b) if step >= 0 else max(ramp + step, profile.b)
        else:
            raise ValueError(f"profile kind {profile.kind} has no exact rate here")
        times.append(times[-1] + gap)
    return times


def rate_deviation(accepts, ideals):
    """Worst count error over every window of WINDOW_CELLS cells, and the worst span error in cycles.

    Window k starts at the observed accept cycle of cell k and lasts the exact span of cells k to
    k + WINDOW_CELLS - 1, I(k + WINDOW_CELLS) - I(k). The exact count of such a window is
    WINDOW_CELLS, and the observed count is the number of accepts in it.
    """
    scaled = [cycle << FRAC_BITS for cycle in accepts]
    worst_count = 0
    worst_span = 0
    windows = 0
    for k in range(len(accepts) - WINDOW_CELLS):
        span = ideals[k + WINDOW_CELLS] - ideals[k]
        count = bisect_left(scaled, scaled[k] + span) - k
        if abs(count - WINDOW_CELLS) > abs(worst_count):
            worst_count = count - WINDOW_CELLS
        error = (scaled[k + WINDOW_CELLS] - scaled[k]) - span
        if abs(error) > abs(worst_span):
            worst_span = error
        windows += 1
    return worst_count, worst_span / ONE, windows


class RateOverTenThousandCells(JtgTest):
    """One flow a port with tready high and credit to spare, run for more than 10,000 cells each."""

    CYCLE_LIMIT = 45_000
    PROFILES = []

    async def scenario(self):
        await self.wait_init()
        for index, profile in enumerate(self.PROFILES):
            await self.write_profile(index, profile)
        await self.apply_profiles()

        side = self.env.flows_per_port
        self.rate_flows = {0: 0, side + 7: 1}
        flows = {flow: FlowConfig(enable=True, tag=flow, channel=3 * port, profile=port, start_offset=5 + port)
                 for flow, port in self.rate_flows.items()}
        await self.setup_flows(flows, credit=64)

        times = {flow: ideal_times(self.PROFILES[port], flows[flow].start_offset, RUN_CELLS)
                 for flow, port in self.rate_flows.items()}
        n0 = await self.start_run()
        last = max(ideals[-1] for ideals in times.values()) >> FRAC_BITS
        await self.bench.wait_cycle(n0 + last + 4)
        await self.drain(stop_at=self.cycle + 20)

        self.replay()
        self.check_transmit()
        for flow, port in self.rate_flows.items():
            self.check_rate(flow, port, n0, times[flow])
        await self.check_flows(flows)
        await self.check_ports()
        await self.check_credit_counts(exact=True)

    def check_rate(self, flow, port, n0, ideals):
        board = self.scoreboard
        accepts = [record["first"] - n0 for record in self.bench.tx.cells[port]
                   if int.from_bytes(record["data"][0:2], "little") == flow]
        board.expect(len(accepts) > WINDOW_CELLS + 100, f"flow {flow}: only {len(accepts)} cells sent")
        accepts = accepts[:len(ideals)]
        late = [(accepts[k] << FRAC_BITS) - ideals[k] for k in range(len(accepts))]
        board.expect(min(late) >= 0 and max(late) < ONE,
                     f"flow {flow}: first beat accepted {min(late) / ONE:.4f} to {max(late) / ONE:.4f} cycles"
                     " after its ideal time")
        worst_count, worst_span, windows = rate_deviation(accepts, ideals)
        board.notes.append(f"rate flow {flow} ({self.PROFILES[port]}): {len(accepts)} cells, {windows} windows of"
                           f" {WINDOW_CELLS} cells, worst count deviation {worst_count:+d} cells, worst span error"
                           f" {worst_span:+.4f} cycles")
        print(f"rate: flow {flow} kind {self.PROFILES[port].kind}: worst deviation {worst_count:+d} cells over"
              f" {windows} windows of {WINDOW_CELLS}, span error {worst_span:+.4f} cycles")
        board.expect(windows > 0 and abs(worst_count) <= 1,
                     f"flow {flow}: {worst_count:+d} cells against the exact count of a {WINDOW_CELLS}-cell window")


@pyuvm.test()
class ConstantAndBurstRate(RateOverTenThousandCells):
    """Constant rate at gap 2.7183 on port 0, on/off bursts of four with gaps 2.0 and 5.4366 on port 1."""

    PROFILES = [
        Profile(kind=KIND_CONSTANT, length=64, a=cycles(2.7183)),
        Profile(kind=KIND_ON_OFF, length=64, a=cycles(2.0), b=cycles(5.4366), burst=4),
    ]


@pyuvm.test()
class RampHeldAtLimitRate(RateOverTenThousandCells):
    """A ramp down from 6.0 to 2.2361 on port 0 and a ramp up from 2.0 to 2.6458 on port 1, held there."""

    PROFILES = [
        Profile(kind=KIND_RAMP, length=64, a=cycles(6.0), b=cycles(2.2361), step=(-cycles(0.25)) & GAP_MASK),
        Profile(kind=KIND_RAMP, length=64, a=cycles(2.0), b=cycles(2.6458), step=cycles(0.0078125)),
    ]
