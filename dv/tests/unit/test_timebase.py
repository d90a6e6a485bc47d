"""Time base against the reference accumulator: INC commits, steps and events."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from model.timebase import TimeBase

TOPLEVEL = "jtg_timebase"
SOURCES = []

CLOCK_PS = 2604
CYCLES = 6000
MASK64 = (1 << 64) - 1
EVENTS = ("start", "stop", "apply", "snapshot")
# bit of each event in time_events_t, start first
EVENT_BITS = {"start": 3, "stop": 2, "apply": 1, "snapshot": 0}
CYCLE_BITS = 48
TIME_BITS = 64


def unpack_word(value: int):
    cycle = value & ((1 << CYCLE_BITS) - 1)
    now = (value >> CYCLE_BITS) & MASK64
    epoch = (value >> (CYCLE_BITS + TIME_BITS)) & 0xFF
    return epoch, now, cycle


def random_inc() -> int:
    kind = random.random()
    if kind < 0.5:
        return random.getrandbits(52)
    if kind < 0.8:
        return random.getrandbits(64)
    return random.choice([0, 1, MASK64, 1 << 32, (1 << 32) - 1])


def random_step() -> int:
    if random.random() < 0.5:
        return random.getrandbits(64)
    return random.randint(-(1 << 40), 1 << 40) & MASK64


async def reset(dut):
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
    dut.inc_commit_i.value = 0
    dut.inc_i.value = 0
    dut.step_i.value = 0
    dut.step_value_i.value = 0
    dut.arm_i.value = 0
    for name in ("start_time_i", "stop_time_i", "apply_time_i", "snapshot_time_i"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


@cocotb.test()
async def test_time_and_events(dut):
    """T, E and the event pulses of every cycle against the model."""
    await reset(dut)
    model = TimeBase()
    armed = {}
    fired = {name: 0 for name in EVENTS}
    inc_value = 0
    step_value = 0
    for _ in range(CYCLES):
        await FallingEdge(dut.clk_i)
        epoch, now, cycle = unpack_word(dut.time_o.value.to_unsigned())
        assert now == model.time(cycle), f"T({cycle}) {now:#x} != {model.time(cycle):#x}"
        assert epoch == model.epoch(cycle), f"E({cycle})"
        ahead = unpack_word(dut.time_ahead_o.value.to_unsigned())
        assert ahead == (model.epoch(cycle + 1), model.time(cycle + 1), cycle + 1), f"ahead in {cycle}"

        # events of this cycle
        events = dut.events_o.value.to_unsigned()
        for name in EVENTS:
            expect = False
            if name in armed:
                when, arm_cycle = armed[name]
                if cycle >= arm_cycle + 2 and now >= when:
                    expect = True
                    del armed[name]
            got = bool((events >> EVENT_BITS[name]) & 1)
            assert got == expect, f"{name} event in cycle {cycle}: {got}, expected {expect}"
            fired[name] += got
        armed_bits = dut.armed_o.value.to_unsigned()
        for name in EVENTS:
            assert bool((armed_bits >> EVENT_BITS[name]) & 1) == (name in armed), f"{name} armed in {cycle}"

        # commands for this cycle
        commit = step = 0
        arm = 0
        choice = random.random()
        if choice < 0.01:
            commit = 1
            inc_value = random_inc() if random.random() < 0.7 else 0x0002_9AAA_AAAA_AAAB
            model.write_inc(cycle, inc_value)
        elif choice < 0.02:
            step = 1
            step_value = random_step()
            model.write_step(cycle, step_value)
        elif choice < 0.12:
            name = random.choice(EVENTS)
            offset = random.randint(-(1 << 20), 1 << 22)
            when = (now + offset) & MASK64 if random.random() < 0.95 else random.getrandbits(64)
            armed[name] = (when, cycle)
            arm = 1 << EVENT_BITS[name]
            getattr(dut, f"{name}_time_i").value = when
        dut.inc_commit_i.value = commit
        dut.inc_i.value = inc_value
        dut.step_i.value = step
        dut.step_value_i.value = step_value
        dut.arm_i.value = arm
    for name in EVENTS:
        assert fired[name] > 0, f"no {name} event fired"
