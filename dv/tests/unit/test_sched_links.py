"""Next-pointer store against a model whose writes land at the end of their cycle.

Every read returns the writes requested up to the cycle before it and none of
its own cycle, whatever the store does inside. The reads favour the entries
written in the cycle before and in the same cycle, which the store's request
registers hold apart from the array.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

TOPLEVEL = "jtg_sched_links"
SOURCES = ["rtl/sched/jtg_sched_links.sv"]
INCLUDES = ["rtl"]
PARAMETER_SETS = [
    dict(FLOWS=16, WRITES=19, READS=2),
    dict(FLOWS=512, WRITES=19, READS=2),
]

CLOCK_PS = 2604
CYCLES = 4000


def params(dut):
    flows = int(dut.FLOWS.value)
    return flows, int(dut.WRITES.value), int(dut.READS.value), (flows - 1).bit_length()


def pack(values, width: int) -> int:
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * width)
    return word


def field(value, index: int, width: int) -> int:
    return value[(index + 1) * width - 1 : index * width].to_unsigned()


async def start(dut):
    Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
    dut.rst_ni.value = 0
    dut.write_i.value = 0
    dut.write_flow_i.value = 0
    dut.write_next_i.value = 0
    dut.read_flow_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


@cocotb.test()
async def test_reads_see_earlier_writes(dut):
    """Random writes to distinct entries and reads of every age, each read checked."""
    await start(dut)
    flows, writes, reads, bits = params(dut)
    stored = [None] * flows
    previous = []
    seen = {"previous": 0, "same": 0, "older": 0}
    for cycle in range(CYCLES):
        # writes of this cycle, at most one port an entry
        load = random.choice((0.1, 0.5, 1.0))
        entries = random.sample(range(flows), min(writes, flows))
        enables = [random.random() < load for _ in entries]
        entries += [0] * (writes - len(entries))
        enables += [False] * (writes - len(enables))
        values = [random.randrange(flows) for _ in range(writes)]
        current = [entries[port] for port in range(writes) if enables[port]]

        # reads, many of them at an entry written one cycle ago or being written now
        read_flows = []
        for _ in range(reads):
            pick = random.random()
            if pick < 0.4 and previous:
                read_flows.append(random.choice(previous))
            elif pick < 0.6 and current:
                read_flows.append(random.choice(current))
            else:
                read_flows.append(random.randrange(flows))

        dut.write_i.value = pack([int(enable) for enable in enables], 1)
        dut.write_flow_i.value = pack(entries, bits)
        dut.write_next_i.value = pack(values, bits)
        dut.read_flow_i.value = pack(read_flows, bits)
        await ReadOnly()
        for port, flow in enumerate(read_flows):
            if stored[flow] is None:
                continue
            assert field(dut.read_next_o.value, port, bits) == stored[flow], (cycle, port, flow)
            if flow in previous:
                seen["previous"] += 1
            elif flow in current:
                seen["same"] += 1
            else:
                seen["older"] += 1

        for port in range(writes):
            if enables[port]:
                stored[entries[port]] = values[port]
        previous = current
        await FallingEdge(dut.clk_i)

    dut._log.info("reads checked: %s", seen)
    assert all(count > 100 for count in seen.values()), seen
