"""The tests of test_jtg_prim with the RAMs tiled from register-file models."""

import cocotb

from test_jtg_prim import has_block, test_fifo, test_ram, test_ram_collision  # noqa: F401

TOPLEVEL = "jtg_prim_harness"
SOURCES = [
    "syn/asap7_macros/fakeregfile_32x46.sv",
    "syn/asap7_macros/fakeregfile_64x64.sv",
    "syn/asap7_macros/fakeregfile_128x64.sv",
    "dv/tests/unit/jtg_prim_harness.sv",
]
DEFINES = {"JTG_ASAP7_MACROS": 1}

# harness instance and the macro each one must be tiled from
MACROS = {
    "u_ram_deep": "g_128x64",
    "u_ram_square": "g_64x64",
    "u_ram_wide": "g_32x46",
}


@cocotb.test()
async def test_mapping(dut):
    """Large RAMs are tiled from the expected macro, the small one is not."""
    for name, kind in MACROS.items():
        ram = getattr(dut, name)
        assert has_block(ram, "g_macro"), f"{name} is behavioural: JTG_ASAP7_MACROS was not defined"
        tile = ram.g_macro.g_bank[0].g_slice[0]
        assert has_block(tile, kind), (name, kind)
    assert has_block(dut.u_ram_collide, "g_behavioural")
