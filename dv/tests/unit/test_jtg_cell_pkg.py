"""Cell format functions of jtg_cell_pkg against Python references."""

import random
import zlib

import cocotb
import numpy as np
from cocotb.triggers import Timer

TOPLEVEL = "jtg_cell_harness"
SOURCES = ["dv/tests/unit/jtg_cell_harness.sv"]

MASK32 = 0xFFFF_FFFF
MASK31 = 0x7FFF_FFFF
ITERATIONS = 200


def crc16_ccitt_false(data: bytes) -> int:
    crc = 0xFFFF
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
    return crc


def crc32_raw(register: int, data: bytes) -> int:
    """Register update without the initial value or final inversion."""
    return zlib.crc32(data, register ^ MASK32) ^ MASK32


def prbs_seed(tag: int, seq: int) -> int:
    state = (tag << 15) ^ (seq & MASK31) ^ ((seq >> 31) << 30)
    return state or MASK31


def prbs_stream(state: int, count: int) -> np.ndarray:
    """Outputs b1..b_count of x^31 + x^28 + 1 started from the state."""
    # u holds the state oldest first, and u[n + 31] = u[n] ^ u[n + 3]
    bits = np.zeros(31 + count, dtype=np.uint8)
    bits[:31] = [(state >> (30 - j)) & 1 for j in range(31)]
    for start in range(31, 31 + count, 28):
        stop = min(start + 28, 31 + count)
        width = stop - start
        bits[start:stop] = bits[start - 31 : start - 31 + width] ^ bits[start - 28 : start - 28 + width]
    return bits[31:]


def bits_to_int(bits: np.ndarray) -> int:
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


async def settle():
    await Timer(1, unit="ns")


@cocotb.test()
async def test_header_check(dut):
    """CRC-16/CCITT-FALSE over the 21 checked header bytes."""
    cases = [bytes(21), bytes([0xFF] * 21), b"123456789" + bytes(12)]
    cases += [random.randbytes(21) for _ in range(ITERATIONS)]
    for header in cases:
        dut.header_i.value = int.from_bytes(header, "little")
        await settle()
        assert dut.header_check_o.value.to_unsigned() == crc16_ccitt_false(header), header.hex()

    # published check value of the algorithm
    assert crc16_ccitt_false(b"123456789") == 0x29B1


@cocotb.test()
async def test_prbs_seed(dut):
    """Seed from tag and sequence, including the all-zero fallback."""
    cases = [(0, 0), (0x1234, 0x1234 << 15), (0, 1 << 31), (0, 1 << 30), (0xFFFF, MASK32)]
    cases += [(random.getrandbits(16), random.getrandbits(32)) for _ in range(ITERATIONS)]
    for tag, seq in cases:
        dut.tag_i.value = tag
        dut.seq_i.value = seq
        await settle()
        assert dut.seed_o.value.to_unsigned() == prbs_seed(tag, seq), (hex(tag), hex(seq))


@cocotb.test()
async def test_prbs_beats(dut):
    """Consecutive beats match the NumPy stream and the state is the last outputs."""
    beats = 8
    seeds = [1, MASK31, 0x4000_0000] + [random.getrandbits(31) or 1 for _ in range(20)]
    for seed in seeds:
        stream = prbs_stream(seed, beats * 256)
        state = seed
        for beat in range(beats):
            dut.state_i.value = state
            await settle()
            expected = bits_to_int(stream[beat * 256 : (beat + 1) * 256])
            assert dut.prbs_beat_o.value.to_unsigned() == expected, (hex(seed), beat)

            # after 256 steps the state is b226..b256 of this beat, newest in bit 0
            window = stream[beat * 256 + 225 : (beat + 1) * 256][::-1]
            state = dut.prbs_advance_o.value.to_unsigned()
            assert state == bits_to_int(window), (hex(seed), beat)


@cocotb.test()
async def test_crc32_beat(dut):
    """Full-beat update and its shift and contribution split."""
    for _ in range(ITERATIONS):
        register = random.getrandbits(32)
        data = random.randbytes(32)
        dut.crc_i.value = register
        dut.data_i.value = int.from_bytes(data, "little")
        await settle()
        beat = dut.crc_beat_o.value.to_unsigned()
        shift = dut.crc_shift_beat_o.value.to_unsigned()
        contribution = dut.crc_contribution_o.value.to_unsigned()
        assert beat == crc32_raw(register, data)
        assert shift == crc32_raw(register, bytes(32))
        assert contribution == crc32_raw(0, data)
        assert beat == shift ^ contribution


@cocotb.test()
async def test_crc32_bytes(dut):
    """Every partial form, the selected form and the byte shift."""
    for _ in range(ITERATIONS):
        register = random.getrandbits(32)
        data = random.randbytes(32)
        nbytes = 4 * random.randrange(8)
        dut.crc_i.value = register
        dut.data_i.value = int.from_bytes(data, "little")
        dut.nbytes_i.value = nbytes
        await settle()
        fixed = dut.crc_bytes_fixed_o.value.to_unsigned()
        for index in range(8):
            count = 4 * index
            value = (fixed >> (32 * index)) & MASK32
            assert value == crc32_raw(register, data[:count]), count
        selected = dut.crc_bytes_o.value.to_unsigned()
        shift = dut.crc_shift_bytes_o.value.to_unsigned()
        assert selected == crc32_raw(register, data[:nbytes]), nbytes
        assert shift == crc32_raw(register, bytes(nbytes)), nbytes

        # the split for this N, with the contribution taken at a zero register
        dut.crc_i.value = 0
        await settle()
        contribution = dut.crc_bytes_o.value.to_unsigned()
        assert selected == shift ^ contribution, nbytes

    # a count that is not a multiple of four leaves the register alone
    for nbytes in (1, 2, 3, 5, 30, 31):
        register = random.getrandbits(32)
        dut.crc_i.value = register
        dut.nbytes_i.value = nbytes
        await settle()
        assert dut.crc_bytes_o.value.to_unsigned() == register, nbytes
        assert dut.crc_shift_bytes_o.value.to_unsigned() == register, nbytes


@cocotb.test()
async def test_crc32_cell(dut):
    """A whole cell chained beat by beat equals zlib, trailer LSB first."""
    await settle()
    init = dut.crc_init_o.value.to_unsigned()
    assert init == MASK32
    for length in (64, 68, 92, 100, 128, 196, 252, 256):
        body = random.randbytes(length - 4)
        register = init
        offset = 0
        while len(body) - offset >= 32:
            dut.crc_i.value = register
            dut.data_i.value = int.from_bytes(body[offset : offset + 32], "little")
            await settle()
            register = dut.crc_beat_o.value.to_unsigned()
            offset += 32
        tail = body[offset:]
        dut.crc_i.value = register
        dut.data_i.value = int.from_bytes(tail.ljust(32, b"\0"), "little")
        dut.nbytes_i.value = len(tail)
        await settle()
        dut.crc_i.value = dut.crc_bytes_o.value.to_unsigned()
        await settle()
        final = dut.crc_final_o.value.to_unsigned()
        assert final == zlib.crc32(body), length
        # appending the value LSB first leaves zlib's fixed residue
        trailer = final.to_bytes(4, "little")
        assert zlib.crc32(body + trailer) == 0x2144_DF1C
