"""jtg_fifo and jtg_ram_1r1w against Python models, behavioural RAMs."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

TOPLEVEL = "jtg_prim_harness"
SOURCES = ["dv/tests/unit/jtg_prim_harness.sv", "formal/jtg_fifo_props.sv"]
INCLUDES = ["formal"]

CLOCK_PS = 2604
FIFO_DEPTHS = (5, 8)
FIFO_DATA_BITS = 16
# depth, width and whether collisions are allowed, in harness order
RAMS = ((256, 72, False), (64, 128, False), (32, 200, False), (16, 8, True))
RAM_DATA_BITS = 200
CYCLES = 3000


def four_state() -> bool:
    # a random two-state start turns the whole harness two-state
    two_state = os.environ.get("JTG_TWO_STATE", "0") != "0"
    return "verilator" not in cocotb.SIM_NAME.lower() and not two_state


async def start(dut):
    Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
    dut.rst_ni.value = 0
    dut.fifo_push_i.value = 0
    dut.fifo_pop_i.value = 0
    dut.fifo_push_data_i.value = 0
    dut.ram_read_i.value = 0
    dut.ram_write_i.value = 0
    dut.ram_read_addr_i.value = 0
    dut.ram_write_addr_i.value = 0
    dut.ram_write_data_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


def field(value, index: int, width: int) -> int:
    """One entry of a packed array port, the others may be unknown."""
    return value[(index + 1) * width - 1 : index * width].to_unsigned()


@cocotb.test()
async def test_fifo(dut):
    """Random push and pop within the flags, checking order, flags and count."""
    await start(dut)
    models = [collections.deque() for _ in FIFO_DEPTHS]
    saw_full = [False] * len(FIFO_DEPTHS)
    for cycle in range(CYCLES):
        # outputs of the state after the last rising edge
        full = dut.fifo_full_o.value.to_unsigned()
        empty = dut.fifo_empty_o.value.to_unsigned()
        for index, depth in enumerate(FIFO_DEPTHS):
            model = models[index]
            assert (full >> index) & 1 == (len(model) == depth), (cycle, index)
            assert (empty >> index) & 1 == (len(model) == 0), (cycle, index)
            assert field(dut.fifo_count_o.value, index, 4) == len(model), (cycle, index)
            if model:
                assert field(dut.fifo_pop_data_o.value, index, FIFO_DATA_BITS) == model[0], (cycle, index)
            saw_full[index] |= len(model) == depth

        # phases that favour filling and then draining
        push_bias = 0.7 if (cycle // 200) % 2 == 0 else 0.3
        data = random.getrandbits(FIFO_DATA_BITS)
        push = pop = 0
        for index, depth in enumerate(FIFO_DEPTHS):
            model = models[index]
            do_push = len(model) < depth and random.random() < push_bias
            do_pop = len(model) > 0 and random.random() < 1 - push_bias
            if do_pop:
                model.popleft()
            if do_push:
                model.append(data)
            push |= do_push << index
            pop |= do_pop << index
        dut.fifo_push_i.value = push
        dut.fifo_pop_i.value = pop
        dut.fifo_push_data_i.value = data
        await FallingEdge(dut.clk_i)
    assert all(saw_full)


@cocotb.test()
async def test_ram(dut):
    """Random reads and writes, registered read data held between reads."""
    await start(dut)
    contents = [{} for _ in RAMS]
    # what each read port shows: None before any read, else an address or data
    shown = [None] * len(RAMS)
    checked = 0
    for cycle in range(CYCLES):
        for index, (depth, width, _) in enumerate(RAMS):
            if shown[index] is not None and shown[index] != "x":
                assert field(dut.ram_read_data_o.value, index, RAM_DATA_BITS) == shown[index], (cycle, index)
                checked += 1

        read = write = 0
        read_address = random.getrandbits(8)
        write_address = random.getrandbits(8)
        write_data = random.getrandbits(RAM_DATA_BITS)
        for index, (depth, width, collision_ok) in enumerate(RAMS):
            read_row = read_address % depth
            write_row = write_address % depth
            do_write = random.random() < 0.5
            do_read = random.random() < 0.4 and read_row in contents[index]
            if do_read and do_write and read_row == write_row and not collision_ok:
                do_write = False
            if do_read:
                if do_write and read_row == write_row:
                    shown[index] = "x"
                else:
                    shown[index] = contents[index][read_row]
            if do_write:
                contents[index][write_row] = write_data & ((1 << width) - 1)
            read |= do_read << index
            write |= do_write << index
        dut.ram_read_i.value = read
        dut.ram_write_i.value = write
        dut.ram_read_addr_i.value = read_address
        dut.ram_write_addr_i.value = write_address
        dut.ram_write_data_i.value = write_data
        await FallingEdge(dut.clk_i)
    assert checked > CYCLES


@cocotb.test()
async def test_ram_collision(dut):
    """A colliding read on the permissive RAM is unknown, and the write lands."""
    await start(dut)
    dut.ram_write_i.value = 0b1000
    dut.ram_write_addr_i.value = 3
    dut.ram_write_data_i.value = 0x5A
    await FallingEdge(dut.clk_i)
    dut.ram_read_i.value = 0b1000
    dut.ram_read_addr_i.value = 3
    dut.ram_write_data_i.value = 0xA5
    await FallingEdge(dut.clk_i)
    dut.ram_write_i.value = 0
    value = dut.ram_read_data_o.value
    if four_state():
        assert not value[607:600].is_resolvable, str(value[607:600])
    await FallingEdge(dut.clk_i)
    assert field(dut.ram_read_data_o.value, 3, RAM_DATA_BITS) == 0xA5
    dut.ram_read_i.value = 0
    await FallingEdge(dut.clk_i)
    assert field(dut.ram_read_data_o.value, 3, RAM_DATA_BITS) == 0xA5


def has_block(parent, name: str) -> bool:
    try:
        parent._id(name, extended=False)
    except AttributeError:
        return False
    return True


@cocotb.test()
async def test_mapping(dut):
    """Without the macro define every RAM is behavioural."""
    for name in ("u_ram_deep", "u_ram_square", "u_ram_wide", "u_ram_collide"):
        ram = getattr(dut, name)
        assert has_block(ram, "g_behavioural") and not has_block(ram, "g_macro"), name
