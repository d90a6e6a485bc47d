from bisect import bisect_right

MASK64 = (1 << 64) - 1
MASK96 = (1 << 96) - 1
RESET_INC = 0x0002_9AAA_AAAA_AAAB
INC_DELAY = 4
STEP_DELAY = 4
EVENT_DELAY = 2
CORRECTION_DELAY = 2
MASK32 = 0xFFFF_FFFF


def to_signed64(value: int) -> int:
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


class TimeBase:
    """Accumulator A, time T and epoch E per cycle, with increment changes and steps."""

    def __init__(self, inc: int = RESET_INC):
        self.incs = [(0, inc)]
        self.steps = []
        self.cache = {}

    def set_inc(self, cycle: int, inc: int) -> None:
        """INC(n) = inc for n >= cycle."""
        self.incs = [entry for entry in self.incs if entry[0] < cycle] + [(cycle, inc & ((1 << 64) - 1))]
        self.incs.sort()
        self.cache.clear()

    def step(self, cycle: int, value: int) -> None:
        """Step applied in cycle, so T(cycle + 1) contains it."""
        self.steps.append((cycle, to_signed64(value)))
        self.steps.sort()
        self.cache.clear()

    def write_inc(self, bvalid_cycle: int, inc: int) -> None:
        self.set_inc(bvalid_cycle + INC_DELAY, inc)

    def write_step(self, bvalid_cycle: int, value: int) -> None:
        self.step(bvalid_cycle + STEP_DELAY, value)

    def inc_at(self, cycle: int) -> int:
        index = bisect_right([entry[0] for entry in self.incs], cycle) - 1
        return self.incs[index][1]

    def accumulator(self, cycle: int) -> int:
        total = 0
        bounds = self.incs + [(cycle, None)]
        for (start, inc), (stop, _) in zip(bounds, bounds[1:]):
            if start >= cycle:
                break
            total += inc * (min(stop, cycle) - start)
        for when, value in self.steps:
            if when < cycle:
                total += value << 32
        return total & MASK96

    def time(self, cycle: int) -> int:
        return self.accumulator(cycle) >> 32

    def epoch(self, cycle: int) -> int:
        return sum(1 for when, _ in self.steps if when < cycle) & 0xFF

    def step_for_epoch(self, epoch_count: int) -> int:
        """S_e for the step that raised the epoch count to epoch_count (1-based, unwrapped)."""
        return self.steps[epoch_count - 1][1]

    def epoch_unwrapped(self, cycle: int) -> int:
        return sum(1 for when, _ in self.steps if when < cycle)

    def fire_cycle(self, arm_bvalid_cycle: int, when: int, limit: int = 1 << 40) -> int:
        """First n >= b + 2 with T(n) >= when, unsigned."""
        cycle = arm_bvalid_cycle + EVENT_DELAY
        when &= MASK64
        breaks = sorted({entry[0] for entry in self.incs} | {entry[0] + 1 for entry in self.steps})
        while cycle < limit:
            if self.time(cycle) >= when:
                return cycle
            later = [point for point in breaks if point > cycle]
            segment_end = later[0] if later else limit
            inc = self.inc_at(cycle)
            base = self.accumulator(cycle)
            target = when << 32
            if inc and base < target:
                needed = -(-(target - base) // inc)
                if cycle + needed < segment_end and (base + needed * inc) <= MASK96:
                    return cycle + needed
            cycle = segment_end
        raise ValueError("event never fires")


class Correction:
    """A port's transmit correction, whose halves are written apart.

    A write of one half whose BVALID is first asserted in cycle b counts for the stamp of a first
    beat in cycle b + CORRECTION_DELAY and later.
    """

    def __init__(self, value: int = 0):
        value &= MASK64
        self.halves = ([(None, value & MASK32)], [(None, value >> 32)])

    def write(self, half: int, bvalid_cycle: int, word: int) -> None:
        """A write of the low (0) or high (1) half."""
        self.halves[half].append((bvalid_cycle, word & MASK32))

    def half_at(self, half: int, cycle: int) -> int:
        word = self.halves[half][0][1]
        for written, value in self.halves[half][1:]:
            if written + CORRECTION_DELAY <= cycle:
                word = value
        return word

    def at(self, cycle: int) -> int:
        """The correction, modulo 2^64, that stamps a first beat in cycle."""
        return self.half_at(0, cycle) | (self.half_at(1, cycle) << 32)


def correction_at(correction, cycle: int) -> int:
    """A correction given as a number or as a written Correction, in cycle."""
    return correction.at(cycle) if isinstance(correction, Correction) else correction
