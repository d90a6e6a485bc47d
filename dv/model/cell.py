import zlib
from dataclasses import dataclass

import numpy as np

BEAT_BYTES = 32
HEADER_BYTES = 32
MIN_LENGTH = 64
MAX_LENGTH = 256
MAX_BEATS = MAX_LENGTH // BEAT_BYTES
MASK31 = 0x7FFF_FFFF
MASK32 = 0xFFFF_FFFF
MASK64 = (1 << 64) - 1

CHECK_BYTE = 21
EPOCH_BYTE = 23
TIME_BYTE = 24


def crc16_ccitt_false(data: bytes) -> int:
    crc = 0xFFFF
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else crc << 1
            crc &= 0xFFFF
    return crc


def crc32(data: bytes) -> int:
    return zlib.crc32(data) & MASK32


def beat_count(length: int) -> int:
    return (length + BEAT_BYTES - 1) // BEAT_BYTES


def clamp_length(length: int) -> int:
    return min(max(length, MIN_LENGTH), MAX_LENGTH) & ~3


def prbs_seed(tag: int, seq: int) -> int:
    seed = ((tag & 0xFFFF) << 15) ^ (seq & MASK31) ^ (((seq >> 31) & 1) << 30)
    return seed or MASK31


def prbs_bits(seed: int, count: int) -> np.ndarray:
    # u[0..30] is the register oldest bit first, so output i is u[31 + i] = u[i] ^ u[i + 3]
    bits = np.zeros(31 + count, dtype=np.uint8)
    bits[:31] = [(seed >> (30 - j)) & 1 for j in range(31)]
    for start in range(31, 31 + count, 28):
        stop = min(start + 28, 31 + count)
        bits[start:stop] = bits[start - 31:stop - 31] ^ bits[start - 28:stop - 28]
    return bits[31:]


def prbs_bytes(tag: int, seq: int, count: int) -> bytes:
    bits = prbs_bits(prbs_seed(tag, seq), 8 * count)
    return np.packbits(bits, bitorder="little").tobytes()


@dataclass
class Header:
    tag: int
    length: int
    seq: int
    channel: int
    check: int = 0
    epoch: int = 0
    timestamp: int = 0
    channel_byte: int = 0
    reserved: bytes = bytes(12)

    def checked_bytes(self) -> bytes:
        return (
            (self.tag & 0xFFFF).to_bytes(2, "little")
            + (self.length & 0xFFFF).to_bytes(2, "little")
            + (self.seq & MASK32).to_bytes(4, "little")
            + bytes([self.channel & 7])
            + bytes(12)
        )


def encode_header(tag, length, seq, channel, epoch=0, timestamp=0) -> bytes:
    checked = Header(tag, length, seq, channel).checked_bytes()
    check = crc16_ccitt_false(checked)
    return (
        checked
        + check.to_bytes(2, "little")
        + bytes([epoch & 0xFF])
        + (timestamp & MASK64).to_bytes(8, "little")
    )


def decode_header(data: bytes) -> Header:
    return Header(
        tag=int.from_bytes(data[0:2], "little"),
        length=int.from_bytes(data[2:4], "little"),
        seq=int.from_bytes(data[4:8], "little"),
        channel=data[8] & 7,
        check=int.from_bytes(data[21:23], "little"),
        epoch=data[EPOCH_BYTE],
        timestamp=int.from_bytes(data[TIME_BYTE:TIME_BYTE + 8], "little"),
        channel_byte=data[8],
        reserved=bytes(data[9:21]),
    )


def header_check_ok(data: bytes) -> bool:
    return crc16_ccitt_false(data[:CHECK_BYTE]) == int.from_bytes(data[21:23], "little")


def encode_cell(tag, length, seq, channel, epoch=0, timestamp=0) -> bytes:
    header = encode_header(tag, length, seq, channel, epoch, timestamp)
    body = header + prbs_bytes(tag, seq, length - HEADER_BYTES - 4)
    return body + crc32(body).to_bytes(4, "little")


def restamp(cell: bytes, epoch: int, timestamp: int) -> bytes:
    """Cell with new epoch and timestamp fields and its trailer recomputed."""
    length = len(cell)
    body = bytearray(cell[:length - 4])
    body[EPOCH_BYTE] = epoch & 0xFF
    body[TIME_BYTE:TIME_BYTE + 8] = (timestamp & MASK64).to_bytes(8, "little")
    return bytes(body) + crc32(bytes(body)).to_bytes(4, "little")


def expected_payload(tag: int, seq: int, length: int) -> bytes:
    return prbs_bytes(tag, seq, length - HEADER_BYTES - 4)


def payload_bit_errors(cell: bytes, tag: int, seq: int, length: int) -> int:
    actual = np.frombuffer(cell[HEADER_BYTES:length - 4], dtype=np.uint8)
    reference = np.frombuffer(expected_payload(tag, seq, length), dtype=np.uint8)
    return int(np.unpackbits(actual ^ reference).sum())


def trailer_ok(cell: bytes, length: int) -> bool:
    return crc32(cell[:length - 4]) == int.from_bytes(cell[length - 4:length], "little")


def keep_of(length: int, beat: int) -> int:
    beats = beat_count(length)
    if beat < beats - 1:
        return MASK32
    return (1 << (length - BEAT_BYTES * (beats - 1))) - 1


def to_beats(cell: bytes):
    """(tdata, tkeep, tlast) per beat, padding bytes zero."""
    length = len(cell)
    beats = beat_count(length)
    padded = cell + bytes(beats * BEAT_BYTES - length)
    return [
        (
            int.from_bytes(padded[m * BEAT_BYTES:(m + 1) * BEAT_BYTES], "little"),
            keep_of(length, m),
            m == beats - 1,
        )
        for m in range(beats)
    ]


def from_beats(beats) -> bytes:
    """Bytes of every beat, kept bytes only on the last one."""
    data = bytearray()
    for index, (tdata, tkeep, _) in enumerate(beats):
        raw = tdata.to_bytes(BEAT_BYTES, "little")
        if index == len(beats) - 1:
            kept = bin(tkeep & MASK32).count("1")
            data += raw[:kept]
        else:
            data += raw
    return bytes(data)
