import sys
import zlib
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dv.model import cell as cellfmt
from dv.model.emission import (
    Emitter, FlowConfig, Profile, cycles, next_gap, FlowState, xorshift32,
    KIND_ON_OFF, KIND_RAMP, KIND_RANDOM, KIND_PACED,
)
from dv.model.fabric import (
    Fabric, FabricSettings, DROP, DUPLICATE, HOLD, MISROUTE, FLIP_HEADER, FLIP_PAYLOAD, FLIP_TRAILER, TRUNCATE,
    OVERLONG, BAD_KEEP,
)
from dv.model.receive import (
    Analyzer, Arrival, Framer, IN_ORDER, REORDERED, DUPLICATE as CLASS_DUPLICATE, BEYOND,
    RX_IN_ORDER, RX_CELLS, HEADER_ERROR, FRAMING_ERROR, CRC_ERROR, STALE_EPOCH, MISDELIVERED,
)
from dv.model.timebase import Correction, TimeBase, RESET_INC, correction_at
from dv.env.regmap import HEADER, RegisterMap, parse_header_text


# cell format
def test_header_check_standard_vector():
    assert cellfmt.crc16_ccitt_false(b"123456789") == 0x29B1


def prbs_reference(seed, count):
    register = seed
    out = []
    for _ in range(count):
        bit = ((register >> 30) ^ (register >> 27)) & 1
        register = ((register << 1) | bit) & 0x7FFF_FFFF
        out.append(bit)
    return np.array(out, dtype=np.uint8)


@pytest.mark.parametrize("tag,seq", [(0, 0), (1, 0), (0x1234, 0xDEADBEEF), (0xFFFF, 0x8000_0000), (0, 0x7FFF_FFFF)])
def test_prbs_matches_shift_register(tag, seq):
    seed = cellfmt.prbs_seed(tag, seq)
    assert np.array_equal(cellfmt.prbs_bits(seed, 1800), prbs_reference(seed, 1800))


def test_prbs_seed_rules():
    assert cellfmt.prbs_seed(0, 0) == 0x7FFF_FFFF
    assert cellfmt.prbs_seed(1, 0) == 1 << 15
    assert cellfmt.prbs_seed(0, 0x8000_0000) == 1 << 30
    # seq bit 31 folds onto bit 30, so this pair cancels to zero
    assert cellfmt.prbs_seed(0, 0xC000_0000) == 0x7FFF_FFFF


def test_prbs_first_bits_by_hand():
    # seed 1: p[30] and p[27] stay zero for 27 steps, then bit 0 reaches p[27]
    bits = cellfmt.prbs_bits(1, 40)
    assert bits[:27].sum() == 0
    assert bits[27] == 1
    assert bits[30] == 1


def test_cell_layout():
    data = cellfmt.encode_cell(tag=0x0102, length=100, seq=0x0A0B0C0D, channel=5, epoch=7, timestamp=0x1122334455667788)
    assert len(data) == 100
    assert data[0:2] == b"\x02\x01"
    assert data[2:4] == (100).to_bytes(2, "little")
    assert data[4:8] == b"\x0D\x0C\x0B\x0A"
    assert data[8] == 5
    assert data[9:21] == bytes(12)
    assert int.from_bytes(data[21:23], "little") == cellfmt.crc16_ccitt_false(data[:21])
    assert data[23] == 7
    assert data[24:32] == (0x1122334455667788).to_bytes(8, "little")
    assert int.from_bytes(data[96:100], "little") == zlib.crc32(data[:96])
    bits = prbs_reference(cellfmt.prbs_seed(0x0102, 0x0A0B0C0D), 8 * 64)
    assert data[32:96] == np.packbits(bits, bitorder="little").tobytes()


def test_beats_and_keep():
    data = cellfmt.encode_cell(3, 100, 9, 0)
    beats = cellfmt.to_beats(data)
    assert len(beats) == 4
    assert [beat[2] for beat in beats] == [False, False, False, True]
    assert beats[0][1] == 0xFFFF_FFFF
    assert beats[3][1] == 0xF
    assert beats[3][0] >> 32 == 0
    assert cellfmt.from_beats(beats) == data
    assert cellfmt.keep_of(64, 1) == 0xFFFF_FFFF


def test_restamp_recomputes_trailer():
    data = cellfmt.encode_cell(3, 64, 9, 0)
    stamped = cellfmt.restamp(data, 2, 12345)
    assert cellfmt.trailer_ok(stamped, 64)
    assert cellfmt.header_check_ok(stamped)
    assert cellfmt.decode_header(stamped).timestamp == 12345


def test_length_clamp():
    assert cellfmt.clamp_length(10) == 64
    assert cellfmt.clamp_length(511) == 256
    assert cellfmt.clamp_length(99) == 96


# time base
def test_time_reset_increment():
    timebase = TimeBase()
    assert timebase.time(0) == 0
    assert timebase.time(1) == RESET_INC >> 32
    assert timebase.time(3) == (3 * RESET_INC) >> 32
    # 384 MHz is 2.6041 ns, 170,666.67 units a cycle
    assert timebase.time(384) == 65536000 - 1 or timebase.time(384) == 65536000


def test_time_step_and_epoch():
    timebase = TimeBase()
    timebase.write_step(100, -5000)
    assert timebase.epoch(104) == 0
    assert timebase.epoch(105) == 1
    assert timebase.time(105) == ((105 * RESET_INC) >> 32) - 5000
    assert timebase.time(104) == (104 * RESET_INC) >> 32


def test_time_inc_change():
    timebase = TimeBase()
    timebase.write_inc(10, 1 << 32)
    # INC(n) changes for n >= 14
    assert timebase.accumulator(14) == 14 * RESET_INC
    assert timebase.accumulator(16) == 14 * RESET_INC + 2 * (1 << 32)


def test_tx_correction_halves_take_effect_two_cycles_after_bvalid():
    old = (-(8 << 32) + 0x1234) & 0xFFFF_FFFF_FFFF_FFFF
    correction = Correction(old)
    assert correction.at(0) == old and correction_at(correction, 50) == old
    assert correction_at(-5, 50) == -5

    # low half alone
    correction.write(0, 100, 0xAAAA_0000)
    assert correction.at(101) == old
    assert correction.at(102) == (old & ~0xFFFF_FFFF) | 0xAAAA_0000

    # high half alone
    correction.write(1, 200, 0xFFFF_FFF6)
    assert correction.at(201) >> 32 == old >> 32
    assert correction.at(202) == (0xFFFF_FFF6 << 32) | 0xAAAA_0000

    # a pair, low first: one new and one old half from b1 + 2 to b2 + 1
    correction.write(0, 300, 0x5555_0000)
    correction.write(1, 304, 0xFFFF_FFF9)
    assert correction.at(301) == (0xFFFF_FFF6 << 32) | 0xAAAA_0000
    assert [correction.at(cycle) for cycle in range(302, 306)] == [(0xFFFF_FFF6 << 32) | 0x5555_0000] * 4
    assert correction.at(306) == (0xFFFF_FFF9 << 32) | 0x5555_0000


def test_event_fire_cycle():
    timebase = TimeBase()
    target = timebase.time(5000)
    assert timebase.fire_cycle(100, target) == 5000
    assert timebase.fire_cycle(100, 0) == 102
    timebase.write_step(200, 1 << 40)
    assert timebase.fire_cycle(100, 1 << 40) == 205


# emission
def make_emitter(ports=1, flows_per_port=16, credit=100):
    emitter = Emitter(ports, flows_per_port)
    for port in range(ports):
        emitter.credit_init[port] = [credit] * 8
    return emitter


def set_profile(emitter, index, profile):
    emitter.active[index] = profile
    emitter.shadow[index] = profile


def accepts(emitter, flow=None):
    return [cell.first_accept - emitter.n0 for cell in emitter.sent if flow is None or cell.flow == flow]


def test_constant_rate_exact_cycles():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True, tag=0, start_offset=5))
    emitter.schedule_start(50)
    emitter.run_until(50 + 16 + 16 + 100)
    assert emitter.n0 == 50 + 16 + 16
    assert accepts(emitter)[:9] == [5 + 10 * k for k in range(9)]
    assert emitter.flows[0].slip.slipped == 0
    assert [cell.seq for cell in emitter.sent[:3]] == [0, 1, 2]
    assert all(cell.chosen - emitter.n0 == cell.due - 2 for cell in emitter.sent)


def test_back_to_back_zero_slip():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(2)))
    emitter.write_flow(0, FlowConfig(enable=True, start_offset=0))
    emitter.schedule_start(0)
    emitter.run_until(32 + 60)
    assert accepts(emitter)[:20] == list(range(0, 40, 2))
    assert emitter.flows[0].slip.total == 0


def test_fractional_gap():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(2.5)))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    emitter.run_until(32 + 30)
    assert accepts(emitter)[:6] == [0, 3, 5, 8, 10, 13]


def test_back_to_back_long_cells():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=256, a=cycles(8)))
    emitter.write_flow(0, FlowConfig(enable=True, start_offset=3))
    emitter.schedule_start(0)
    emitter.run_until(32 + 60)
    assert accepts(emitter)[:5] == [3, 11, 19, 27, 35]
    assert emitter.flows[0].slip.slipped == 0


def test_tready_stall_slips():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True, start_offset=5))
    emitter.schedule_start(0)
    n0 = 32
    emitter.tready = lambda port, cycle: not (n0 + 5 <= cycle < n0 + 8)
    emitter.run_until(n0 + 40)
    assert accepts(emitter)[:3] == [8, 15, 25]
    cell = emitter.sent[0]
    assert [beat - n0 for beat in cell.beat_accepts] == [8, 9]
    slip = emitter.flows[0].slip
    assert (slip.slipped, slip.total, slip.largest, slip.sent) == (1, 3, 3, 4)


def test_two_flows_same_due_order():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(20)))
    emitter.write_flow(1, FlowConfig(enable=True, tag=1, start_offset=4))
    emitter.write_flow(0, FlowConfig(enable=True, tag=0, start_offset=4))
    emitter.schedule_start(0)
    emitter.run_until(32 + 30)
    first = emitter.sent[:4]
    assert [(cell.flow, cell.first_accept - 32) for cell in first] == [(0, 4), (1, 6), (0, 24), (1, 26)]


def test_lower_channel_wins_tie():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(20)))
    emitter.write_flow(0, FlowConfig(enable=True, tag=0, channel=3, start_offset=4))
    emitter.write_flow(1, FlowConfig(enable=True, tag=1, channel=1, start_offset=4))
    emitter.schedule_start(0)
    emitter.run_until(32 + 10)
    assert [cell.flow for cell in emitter.sent[:2]] == [1, 0]


def test_credit_limit_and_return_delay():
    emitter = make_emitter(credit=2)
    set_profile(emitter, 0, Profile(length=64, a=cycles(4)))
    emitter.write_flow(0, FlowConfig(enable=True, start_offset=0))
    emitter.schedule_start(0)
    n0 = 32
    # a return in cycle t is counted in C(t + 2)
    emitter.add_return(n0 + 20, 0, 0, 1)
    emitter.run_until(n0 + 40)
    assert accepts(emitter) == [0, 4, 24]
    assert emitter.sent[2].chosen == n0 + 22
    assert emitter.credits_at(n0 + 22, 0)[0] == 1
    assert emitter.credits_at(n0 + 21, 0)[0] == 0
    assert emitter.credits_at(n0 + 23, 0)[0] == 0


def test_credit_overflow_clamps():
    emitter = make_emitter(credit=3)
    set_profile(emitter, 0, Profile(length=64, a=cycles(1000)))
    emitter.write_flow(0, FlowConfig(enable=True, start_offset=100))
    emitter.schedule_start(0)
    emitter.add_return(40, 0, 0, 5)
    emitter.run_until(60)
    assert emitter.credits_at(43, 0)[0] == 3
    assert emitter.credit_overflow[0] == [41]


def saturated_emitter(credit):
    """Four flows on channel 0 that keep the port choosing in every second cycle."""
    emitter = make_emitter(credit=credit)
    set_profile(emitter, 0, Profile(length=64, a=cycles(2)))
    for flow in range(4):
        emitter.write_flow(flow, FlowConfig(enable=True, tag=flow, start_offset=flow))
    emitter.schedule_start(0)
    return emitter


def test_ceiling_write_clamps_the_next_counter():
    n0 = 32
    # a write of 0 standing from cycle b still lets b choose, and C(b + 1) is 0
    for landing, last in ((20, 20), (21, 20)):
        emitter = saturated_emitter(credit=100)
        emitter.schedule_credit_init(n0 + landing, 0, 0, 0)
        emitter.run_until(n0 + 40)
        assert [choice.cycle - n0 for choice in emitter.choices][-1] == last
        assert emitter.credits_at(n0 + landing + 1, 0)[0] == 0
        assert emitter.credit_overflow[0] == [n0 + landing]
    # a write from 0 in the cycle after a transfer still counts that return
    for landing, chosen, overflows in ((21, [22, 24], []), (22, [], [21])):
        emitter = saturated_emitter(credit=0)
        emitter.add_return(n0 + 20, 0, 0, 2)
        emitter.schedule_credit_init(n0 + landing, 0, 0, 3)
        emitter.run_until(n0 + 40)
        assert [choice.cycle - n0 for choice in emitter.choices] == chosen
        assert [cycle - n0 for cycle in emitter.credit_overflow[0]] == overflows



@pytest.mark.parametrize("offset, overflows", [(-1, [20, 21]), (0, [21]), (1, [21, 22])])
def test_ceiling_lowered_as_another_channel_overflows(offset, overflows):
    n0 = 32
    emitter = make_emitter(credit=100)
    emitter.credit_init[0][5] = 10
    emitter.schedule_start(0)
    # a return of 3 in cycle 20 overflows channel 5 in cycle 21
    emitter.add_return(n0 + 20, 0, 5, 3)
    emitter.schedule_credit_init(n0 + 21 + offset, 0, 2, 50)
    emitter.run_until(n0 + 40)
    clamps = sorted((cycle - n0, channel) for cycle, channel in emitter.credit_clamps[0])
    assert clamps == sorted([(21 + offset, 2), (21, 5)])
    assert [cycle - n0 for cycle in emitter.credit_overflow[0]] == overflows
    assert emitter.credits_at(n0 + 23, 0)[2] == 50
    assert emitter.credits_at(n0 + 23, 0)[5] == 10
    assert emitter.credits_at(n0 + 21 + offset, 0)[2] == 100

def test_on_off_profile():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(kind=KIND_ON_OFF, length=64, a=cycles(2), b=cycles(10), burst=3))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    emitter.run_until(32 + 40)
    assert accepts(emitter)[:7] == [0, 2, 4, 14, 16, 18, 28]


def test_on_off_zero_burst_counts_as_one():
    state = FlowState(FlowConfig())
    profile = Profile(kind=KIND_ON_OFF, a=cycles(2), b=cycles(7), burst=0)
    state.restart_profile()
    assert [next_gap(state, profile) for _ in range(3)] == [cycles(7)] * 3


def test_ramp_profile_down_and_hold():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(kind=KIND_RAMP, length=64, a=cycles(10), b=cycles(4), step=(-cycles(2)) & ((1 << 40) - 1)))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    emitter.run_until(32 + 40)
    assert accepts(emitter)[:6] == [0, 10, 18, 24, 28, 32]


def test_ramp_up_stops_at_limit():
    state = FlowState(FlowConfig())
    profile = Profile(kind=KIND_RAMP, a=cycles(3), b=cycles(4), step=cycles(0.75))
    state.restart_profile()
    gaps = [next_gap(state, profile) / (1 << 24) for _ in range(4)]
    assert gaps == [3, 3.75, 4, 4]


def ramp(a, b, step, length=64):
    return Profile(kind=KIND_RAMP, length=length, a=cycles(a), b=cycles(b), step=cycles(step) & ((1 << 40) - 1))


def test_ramp_steps_with_the_table_of_its_formation():
    # seven gaps of 20 + 2k, then STEP -3 and B 10 from the apply 21 cycles before cell 7 is formed
    emitter = make_emitter()
    set_profile(emitter, 0, ramp(20, 40, 2))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    emitter.write_profile(0, ramp(25, 10, -3), 32 + 120)
    emitter.schedule_apply(32 + 128)
    emitter.run_until(32 + 300)
    assert accepts(emitter)[:11] == [0, 20, 42, 66, 92, 120, 150, 182, 211, 237, 260]


def test_ramp_steps_with_the_last_of_two_applies():
    # gaps 200, 220, 240, 260, then two applies before cell 4 is formed in 659
    emitter = make_emitter()
    set_profile(emitter, 0, ramp(200, 400, 20))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    emitter.write_profile(0, ramp(30, 900, 70), 32 + 440)
    emitter.schedule_apply(32 + 450)
    emitter.write_profile(0, ramp(250, 100, -30), 32 + 540)
    emitter.schedule_apply(32 + 550)
    emitter.run_until(32 + 1400)
    assert accepts(emitter)[:7] == [0, 200, 420, 660, 920, 1150, 1350]
def test_ramp_steps_with_the_active_profile():
    state = FlowState(FlowConfig())
    rising = Profile(kind=KIND_RAMP, a=cycles(20), b=cycles(40), step=cycles(2))
    falling = Profile(kind=KIND_RAMP, a=cycles(25), b=cycles(10), step=(-cycles(3)) & ((1 << 40) - 1))
    state.restart_profile()
    gaps = [next_gap(state, rising) for _ in range(7)] + [next_gap(state, falling) for _ in range(9)]
    assert [gap / (1 << 24) for gap in gaps] == [20, 22, 24, 26, 28, 30, 32, 29, 26, 23, 20, 17, 14, 11, 10, 10]


def test_random_profile_gap():
    state = FlowState(FlowConfig(seed=0))
    profile = Profile(kind=KIND_RANDOM, a=cycles(4), b=cycles(16))
    state.restart_profile()
    x = 1
    for _ in range(5):
        x = xorshift32(x)
        expected = cycles(4) + (((x >> 16) * 16) << 8)
        assert next_gap(state, profile) == expected


def test_xorshift_vector():
    # 32-bit xorshift of Marsaglia from 1: 270369, then 67634689
    assert xorshift32(1) == 270369
    assert xorshift32(270369) == 67634689


def test_random_gap_saturates():
    state = FlowState(FlowConfig(seed=0xFFFF_0000))
    profile = Profile(kind=KIND_RANDOM, a=(1 << 40) - 10, b=(0xFFFF << 24))
    state.restart_profile()
    assert next_gap(state, profile) == (1 << 40) - 1


def test_credit_paced_profile():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(kind=KIND_PACED, length=96))
    emitter.write_flow(0, FlowConfig(enable=True, start_offset=1))
    emitter.schedule_start(0)
    n0 = 32
    emitter.tready = lambda port, cycle: cycle != n0 + 2
    emitter.run_until(n0 + 20)
    # P_0 = 1 and I_1 = 4 although the stall delays the cell
    assert accepts(emitter)[:4] == [1, 5, 8, 11]
    assert emitter.sent[0].planned == 1


def test_holding_and_late_queue_priority():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(2)))
    set_profile(emitter, 1, Profile(length=64, a=cycles(100)))
    emitter.write_flow(0, FlowConfig(enable=True, tag=0, profile=0, start_offset=0))
    emitter.write_flow(1, FlowConfig(enable=True, tag=1, profile=1, start_offset=2))
    emitter.schedule_start(0)
    emitter.run_until(32 + 12)
    # flow 1 is due at 2 with flow 0's second cell, and wins from the wheel queue
    assert [(cell.flow, cell.first_accept - 32) for cell in emitter.sent[:4]] == [(0, 0), (1, 2), (0, 4), (0, 6)]


def test_no_cell_before_ideal_time_random_stall():
    emitter = make_emitter(flows_per_port=8)
    set_profile(emitter, 0, Profile(kind=KIND_RANDOM, length=160, a=cycles(3.3), b=cycles(9)))
    for flow in range(4):
        emitter.write_flow(flow, FlowConfig(enable=True, tag=flow, channel=flow % 2, seed=flow + 1, start_offset=flow))
    emitter.schedule_start(0)
    generator = np.random.default_rng(4)
    stalls = generator.random(3000) < 0.3
    emitter.tready = lambda port, cycle: not stalls[cycle % 3000]
    emitter.run_until(2000)
    assert not emitter.violations
    assert len(emitter.sent) > 100
    last = -1
    for cell in emitter.sent:
        assert cell.first_accept >= emitter.absolute(cell.due)
        assert cell.beat_accepts[0] > last
        last = cell.beat_accepts[-1]


def test_stop_chooses_nothing_after():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    emitter.schedule_stop(32 + 28)
    emitter.run_until(200)
    assert accepts(emitter) == [0, 10, 20, 30]
    assert not emitter.running


def test_second_run_continues_the_sequence():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True, initial_seq=7))
    emitter.schedule_start(0)
    emitter.schedule_stop(32 + 28)
    emitter.schedule_start(300)
    emitter.run_until(300 + 32 + 25)
    # the cell formed before the stop was never sent, so the second run starts with its number
    assert [cell.seq for cell in emitter.sent] == [7, 8, 9, 10, 11, 12, 13]


def test_flow_write_drops_cell():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    set_profile(emitter, 1, Profile(length=128, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True, initial_seq=0))
    emitter.schedule_start(0)
    emitter.schedule_flow_write(32 + 12, 0, FlowConfig(enable=True, profile=1, initial_seq=100))
    emitter.run_until(32 + 60)
    assert len(emitter.dropped) == 1
    cycle, dropped = emitter.dropped[0]
    assert dropped.seq == 2 and cycle == 32 + 18
    # the next cell keeps the dropped cell's ideal time 20 and is placed two cycles after the drop
    sent = [(cell.seq, cell.length, cell.first_accept - 32) for cell in emitter.sent]
    assert sent[:4] == [(0, 64, 0), (1, 64, 10), (100, 128, 22), (101, 128, 30)]


@pytest.mark.parametrize("write,drop", [(40, 43), (1, 4)])
def test_stale_cell_leaves_a_channel_without_credit(write, drop):
    # the stale cell waits on channel 2 without credit, and is dropped from the third cycle after the write
    emitter = make_emitter()
    emitter.credit_init[0][2] = 0
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True, channel=2, start_offset=5))
    emitter.schedule_start(0)
    emitter.schedule_flow_write(32 + write, 0, FlowConfig(enable=True, channel=5, initial_seq=700, start_offset=5))
    emitter.run_until(32 + 200)
    assert [cycle - 32 for cycle, _ in emitter.dropped] == [drop]
    sent = [(cell.seq, cell.channel) for cell in emitter.sent]
    assert sent[:3] == [(700, 5), (701, 5), (702, 5)] and len(sent) >= 18
    # no choice in the drop cycle or the next, and the replacement keeps the dropped cell's ideal time
    assert emitter.sent[0].chosen - 32 == drop + 2 and emitter.sent[0].due == 5


def test_stale_cell_purged_after_a_choice():
    # the write in 40 makes flow 0's cell the purge candidate of 42 and 43, and flow 1 on channel 0 is
    # offered from 43 and chosen there, so the cycle after that choice purges the stale cell
    emitter = make_emitter()
    emitter.credit_init[0][2] = 0
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True, channel=2, start_offset=5))
    emitter.write_flow(1, FlowConfig(enable=True, channel=0, start_offset=45))
    emitter.schedule_start(0)
    emitter.schedule_flow_write(32 + 40, 0, FlowConfig(enable=True, channel=5, initial_seq=700, start_offset=5))
    emitter.run_until(32 + 100)
    assert [cycle - 32 for cycle, _ in emitter.dropped] == [44]
    assert accepts(emitter, 1)[0] == 45


def test_stale_cell_behind_the_head_is_purged():
    # flow 1's cell, second on channel 2 behind flow 0's, is classified in 32 after the write in 30 and
    # purged in 33, when no channel with credit offers; flow 2 is chosen in 34 all the same, and the
    # enable of flow 3 performed in 32 waits for 35, the first cycle without a choice or drop
    emitter = make_emitter()
    emitter.credit_init[0][2] = 0
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True, channel=2))
    emitter.write_flow(1, FlowConfig(enable=True, channel=2, tag=1, start_offset=20))
    emitter.write_flow(2, FlowConfig(enable=True, channel=0, tag=2, start_offset=36))
    emitter.schedule_start(0)
    emitter.schedule_flow_write(32 + 30, 1, FlowConfig(enable=True, channel=5, tag=1, initial_seq=700))
    emitter.schedule_flow_command(32 + 28, 3, FlowConfig(enable=True, channel=0, tag=3, start_offset=10))
    emitter.run_until(32 + 80)
    assert [(cycle - 32, cell.flow, cell.seq) for cycle, cell in emitter.dropped] == [(33, 1, 0)]
    assert emitter.flow_writes == [(32 + 28, 32 + 32, 3)]
    assert emitter.enable_placements[0] == 32 + 37
    sent = [(cell.flow, cell.seq, cell.chosen - 32) for cell in emitter.sent]
    assert sent[:5] == [(2, 0, 34), (1, 700, 36), (1, 701, 38), (1, 702, 40), (3, 0, 42)]
    assert not any(cell.flow == 0 for cell in emitter.sent)


def test_no_choice_in_the_cycle_after_a_drop():
    # flow 0's stale cell is dropped in 18; flow 1, due 21 and offered from 19, waits for 20 and
    # then loses to the replacement, whose due cycle 20 is earlier
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(100)))
    emitter.write_flow(0, FlowConfig(enable=True, start_offset=20))
    emitter.write_flow(1, FlowConfig(enable=True, channel=1, tag=1, start_offset=21))
    emitter.schedule_start(0)
    emitter.schedule_flow_write(32 + 10, 0, FlowConfig(enable=True, initial_seq=50))
    emitter.run_until(32 + 60)
    assert [cycle - 32 for cycle, _ in emitter.dropped] == [18]
    assert [(cell.flow, cell.seq, cell.chosen - 32, cell.first_accept - 32) for cell in emitter.sent] == \
        [(0, 50, 20, 22), (1, 0, 22, 24)]


@pytest.mark.parametrize("write,drop,first", [(20, False, 25), (17, False, 23), (22, True, 28)])
def test_enable_placed_after_choice_or_drop(write, drop, first):
    # flow 0 is chosen in 8, 18 and 28; with drop, flow 2's cell due 25 is stale and dropped in 23
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True))
    if drop:
        emitter.write_flow(2, FlowConfig(enable=True, channel=1, start_offset=5))
        emitter.schedule_flow_write(32 + 14, 2, FlowConfig(enable=False, channel=1))
    emitter.schedule_start(0)
    emitter.schedule_flow_write(32 + write, 1, FlowConfig(enable=True))
    emitter.run_until(32 + 40)
    assert [cycle - 32 for cycle, _ in emitter.dropped] == ([23] if drop else [])
    # placed in write + 3, or write + 4 after a choice or drop in write + 1, and chosen there
    assert accepts(emitter, 1)[0] == first


def test_burst_position_kept_across_kinds():
    emitter = make_emitter()
    bursts = Profile(kind=KIND_ON_OFF, length=64, a=cycles(2), b=cycles(10), burst=4)
    set_profile(emitter, 0, bursts)
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    # two cells of a burst, three constant ones and bursts again from position 2
    emitter.write_profile(0, Profile(length=64, a=cycles(5)), 31)
    emitter.schedule_apply(32)
    emitter.write_profile(0, bursts, 40)
    emitter.schedule_apply(32 + 10)
    emitter.run_until(32 + 60)
    assert accepts(emitter)[:12] == [0, 2, 4, 9, 14, 19, 21, 31, 33, 35, 37, 47]


@pytest.mark.parametrize("written,active,found", [
    (31, 5, [0, 10, 20, 25, 30, 35, 40, 45]),
    (32, 10, [0, 10, 20, 30, 40, 45, 50, 55]),
    (33, 10, [0, 10, 20, 30, 40, 45, 50, 55]),
])
def test_shadow_write_around_the_apply(written, active, found):
    # a write in the apply cycle lands in the new shadow, as one during the refill, and waits for the next apply
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    emitter.write_profile(0, Profile(length=64, a=cycles(5)), written)
    emitter.schedule_apply(32)
    emitter.schedule_apply(32 + 25)
    emitter.run_until(32 + 24)
    assert (emitter.active[0].a, emitter.shadow[0].a) == (cycles(active), cycles(5))
    emitter.run_until(32 + 80)
    assert accepts(emitter)[:8] == found


@pytest.mark.parametrize("burst,gaps", [(2, [10, 2, 10]), (3, [10, 2, 2]), (6, [2, 2, 10])])
def test_burst_count_changed_mid_burst(burst, gaps):
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(kind=KIND_ON_OFF, length=64, a=cycles(2), b=cycles(10), burst=4))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    # three cells formed under N = 4 leave the flow at position 3 for the cell formed in 3
    emitter.write_profile(0, Profile(kind=KIND_ON_OFF, length=64, a=cycles(2), b=cycles(10), burst=burst), 32)
    emitter.schedule_apply(32 + 2)
    emitter.run_until(32 + 50)
    found = accepts(emitter)
    assert found[:4] == [0, 2, 4, 6]
    assert [after - before for before, after in zip(found[3:], found[4:7])] == gaps


def test_write_in_the_formation_cycle_drops_the_new_cell():
    # seq 1 is chosen in 8, seq 2 is formed in 9 from the old entry and dropped at its choice in 18
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    emitter.schedule_flow_write(32 + 9, 0, FlowConfig(enable=True, initial_seq=40))
    emitter.run_until(32 + 40)
    assert [(cycle - 32, cell.seq) for cycle, cell in emitter.dropped] == [(18, 2)]
    assert [(cell.seq, cell.first_accept - 32) for cell in emitter.sent][:4] == [(0, 0), (1, 10), (40, 22), (41, 30)]


def test_write_in_the_choice_cycle_comes_first():
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    emitter.schedule_flow_write(32 + 8, 0, FlowConfig(enable=True, initial_seq=40))
    # a second write in 9, where the replacement is formed, makes it stale as well
    emitter.schedule_flow_write(32 + 9, 0, FlowConfig(enable=True, initial_seq=60))
    emitter.run_until(32 + 40)
    assert [(cycle - 32, cell.seq) for cycle, cell in emitter.dropped] == [(8, 1), (10, 40)]
    assert [(cell.seq, cell.first_accept - 32) for cell in emitter.sent][:3] == [(0, 0), (60, 14), (61, 20)]


@pytest.mark.parametrize("write,counted", [(9, 1), (10, 0)])
def test_cell_accepted_after_a_write_counts_in_the_new_counters(write, counted):
    # seq 1 is chosen in 8 and accepted in 10, after or in the cycle of the write
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    emitter.schedule_flow_write(32 + write, 0, FlowConfig(enable=True, initial_seq=40))
    emitter.run_until(32 + 15)
    assert accepts(emitter) == [0, 10]
    assert emitter.flows[0].slip.sent == counted


@pytest.mark.parametrize("accepted,performed", [(32 + 2, 32 + 6), (32 + 6, 32 + 11)])
def test_flow_write_waits_for_a_placement_of_another_flow(accepted, performed):
    # flow 0 is chosen in 8 and its next cell placed in 10, where the enable of flow 1 would fall
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    emitter.schedule_flow_command(accepted, 1, FlowConfig(enable=True, channel=1, start_offset=20))
    emitter.run_until(32 + 60)
    assert emitter.flow_writes == [(accepted, performed, 1)]
    assert accepts(emitter, 1)[0] == performed - 32 + 2 + 20


def test_flow_write_in_its_own_placement_is_performed_at_once():
    # the cell placed in 10 was formed from the old entry and is dropped at its choice
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(10)))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.schedule_start(0)
    emitter.schedule_flow_command(32 + 6, 0, FlowConfig(enable=True, initial_seq=40))
    emitter.run_until(32 + 40)
    assert emitter.flow_writes == [(32 + 6, 32 + 10, 0)]
    assert [(cycle - 32, cell.seq) for cycle, cell in emitter.dropped] == [(18, 2)]


def test_flow_writes_wait_through_the_start():
    # the start in 0 places flows 3 to 9 in 7 to 13 and flow 15 in 19 (run cycle -13); the
    # enable of flow 2 waits for them, and is pending up to 18 and placed in 20
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(1000)))
    for flow in list(range(3, 10)) + [15]:
        emitter.write_flow(flow, FlowConfig(enable=True, channel=1, tag=flow, start_offset=100 + flow))
    emitter.schedule_start(0)
    emitter.schedule_flow_command(3, 2, FlowConfig(enable=True, tag=2, start_offset=60))
    emitter.schedule_flow_command(14, 1, FlowConfig(enable=True, tag=1, start_offset=80))
    emitter.run_until(32 + 120)
    assert emitter.flow_writes == [(3, 14, 2), (14, 21, 1)]
    assert accepts(emitter, 2) == [14 - 32 + 2 + 60]
    assert accepts(emitter, 1) == [21 - 32 + 2 + 80]


@pytest.mark.parametrize("write,placed", [(2 + 5, True), (2 + 5 + 1, False)])
def test_start_takes_writes_up_to_the_flow_placement(write, placed):
    # flow 5 is placed in cycle n + 7 of the start fired in 0, the run starts in 32
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(100)))
    emitter.write_flow(5, FlowConfig(enable=True, start_offset=20))
    emitter.write_flow(6, FlowConfig(enable=False, start_offset=60))
    emitter.write_flow(7, FlowConfig(enable=True, start_offset=30))
    emitter.schedule_start(0)
    emitter.schedule_flow_write(write, 5, FlowConfig(enable=True, start_offset=40, initial_seq=9))
    emitter.schedule_flow_write(write, 7, FlowConfig(enable=False))
    emitter.schedule_flow_write(write + 1, 6, FlowConfig(enable=True, start_offset=60))
    emitter.run_until(32 + 80)
    sent = [(cell.flow, cell.seq, cell.first_accept - 32) for cell in emitter.sent]
    if placed:
        assert sent == [(5, 9, 40), (6, 0, 60)]
        assert emitter.dropped == []
    else:
        # flow 5 keeps its placed cell's ideal time, the replacement slips by two; flow 6 was
        # reached disabled and is enabled as during the run
        assert sent == [(5, 9, 22), (6, 0, write + 1 - 32 + 2 + 60)]
        assert [(cycle - 32, cell.flow) for cycle, cell in emitter.dropped] == [(18, 5)]


def test_resync_reloads_counters():
    emitter = make_emitter(credit=4)
    set_profile(emitter, 0, Profile(length=64, a=cycles(4)))
    emitter.write_flow(0, FlowConfig(enable=True))
    emitter.drain_time[0] = 5
    emitter.schedule_start(0)
    emitter.schedule_resync(0, 32 + 20)
    emitter.run_until(32 + 60)
    times = accepts(emitter)
    assert times[:4] == [0, 4, 8, 12]
    # stop in cycle 21 with no cell in flight, drain 22 to 26, load at 27
    assert emitter.credits_at(32 + 28, 0)[0] == 4
    assert emitter.credits_at(32 + 27, 0)[0] == 0
    assert times[4] == 30


# receive side
def make_analyzer(ports=2, flows=16, window=8):
    return Analyzer(ports, flows, window, TimeBase())


def arrival(port, cycle, tag, seq, length=64, epoch=0, timestamp=0, data=None):
    data = data or cellfmt.encode_cell(tag, length, seq, 0, epoch, timestamp)
    return Arrival(port, cycle, cellfmt.to_beats(data))


def test_sequence_classes_and_lost():
    analyzer = make_analyzer(window=8)
    results = [analyzer.classify(0, seq) for seq in (0, 1, 4, 3, 3, 2, 20, 5, 12, 13)]
    assert results == [
        (IN_ORDER, 0), (IN_ORDER, 0), (IN_ORDER, 0), (REORDERED, 0), (CLASS_DUPLICATE, 0),
        (REORDERED, 0),
        # 20 skips 5..19, and only 13..19 enter the window
        (IN_ORDER, 8),
        (BEYOND, 0),
        (BEYOND, 0),
        (REORDERED, 0),
    ]


def test_lost_bits_shifted_out():
    analyzer = make_analyzer(window=8)
    analyzer.classify(0, 0)
    analyzer.classify(0, 5)
    # 1 and 2 are shifted out unseen
    _, lost = analyzer.classify(0, 10)
    assert lost == 2
    # then 3, 4 and 6
    _, lost = analyzer.classify(0, 14)
    assert lost == 3


def test_sequence_wrap_inside_window():
    analyzer = make_analyzer(window=8)
    analyzer.write_rx_flow(0, 0xFFFF_FFFE)
    assert analyzer.classify(0, 0xFFFF_FFFE) == (IN_ORDER, 0)
    assert analyzer.classify(0, 1) == (IN_ORDER, 0)
    assert analyzer.classify(0, 0xFFFF_FFFF) == (REORDERED, 0)
    assert analyzer.classify(0, 0) == (REORDERED, 0)
    assert analyzer.classify(0, 0xFFFF_FFFF) == (CLASS_DUPLICATE, 0)


def test_duplicate_of_lost_is_beyond():
    analyzer = make_analyzer(window=4)
    analyzer.classify(0, 0)
    assert analyzer.classify(0, 6) == (IN_ORDER, 2)
    assert analyzer.classify(0, 1) == (BEYOND, 0)
    assert analyzer.classify(0, 1) == (BEYOND, 0)


@pytest.mark.parametrize("window", [32, 64, 128])
def test_largest_skip_in_order_and_one_more_beyond(window):
    analyzer = make_analyzer(window=window)
    analyzer.write_rx_flow(0, 0x9000_0000)
    analyzer.classify(0, 0x9000_0000)
    assert analyzer.classify(0, 0x1000_0000) == (IN_ORDER, (1 << 31) - window)
    assert analyzer.sequence[0].bitmap == 1
    assert analyzer.sequence[0].next == 0x1000_0001
    assert analyzer.classify(0, 0x9000_0001) == (BEYOND, 0)
    assert analyzer.classify(0, 0x0FFF_FFFE) == (REORDERED, 0)
    # the bitmap holds two ones, so the next skip also declares the other zeros
    assert analyzer.classify(0, 0x9000_0000) == (IN_ORDER, (1 << 31) - 2)


@pytest.mark.parametrize("window", [32, 64, 128])
def test_lost_saturates(window):
    analyzer = make_analyzer(window=window)
    seq = 0x9000_0000
    analyzer.write_rx_flow(3, seq)
    cells = [arrival(0, 10, 3, seq)]
    for index in range(3):
        seq = (seq + (1 << 31)) & 0xFFFF_FFFF
        cells.append(arrival(0, 20 + 10 * index, 3, seq))
    analyzer.process(cells[:3])
    assert analyzer.stats[3].lost == (1 << 32) - window - 1
    analyzer.process(cells[3:] + [arrival(0, 60, 3, (seq + 6) & 0xFFFF_FFFF)])
    stats = analyzer.stats[3]
    assert stats.lost == 0xFFFF_FFFF
    assert stats.cells == 5 and stats.beyond == stats.reordered == stats.duplicated == 0
    assert analyzer.counters[0][RX_IN_ORDER] == 5


def test_conservation_invariant():
    analyzer = make_analyzer(window=8)
    generator = np.random.default_rng(7)
    order = list(range(200))
    for index in range(0, 190, 5):
        swap = index + int(generator.integers(1, 12))
        if swap < 200:
            order[index], order[swap] = order[swap], order[index]
    delivered = [seq for seq in order if generator.random() > 0.05]
    delivered += delivered[10:13]
    counts = {IN_ORDER: 0, REORDERED: 0, CLASS_DUPLICATE: 0, BEYOND: 0}
    lost = 0
    for seq in delivered:
        klass, declared = analyzer.classify(0, seq)
        counts[klass] += 1
        lost += declared
    state = analyzer.sequence[0]
    not_arrived = 200 - state.next
    assert 200 == counts[IN_ORDER] + counts[REORDERED] + lost + state.open_bits(8) + not_arrived


def test_analyzer_counts_and_latency():
    analyzer = make_analyzer()
    analyzer.rx_corr[1] = 100
    timebase = analyzer.timebase
    stamp = timebase.time(50)
    cells = [
        arrival(1, 60, 17, 0, timestamp=stamp),
        arrival(1, 70, 17, 1, timestamp=stamp),
    ]
    analyzer.process(cells)
    stats = analyzer.stats[17]
    expected = timebase.time(60) - 100 - stamp
    assert stats.cells == 2 and stats.bytes == 128
    assert stats.latency_min == expected
    assert stats.latency_max == timebase.time(70) - 100 - stamp
    assert analyzer.counters[1][RX_IN_ORDER] == 2
    assert analyzer.counters[1][RX_CELLS] == 2


def test_latency_epoch_correction():
    analyzer = make_analyzer()
    timebase = analyzer.timebase
    timebase.step(100, 1 << 30)
    timebase.step(200, -(1 << 20))
    stamp = timebase.time(90)
    cells = [arrival(0, 300, 1, 0, epoch=0, timestamp=stamp)]
    analyzer.process(cells)
    expected = timebase.time(300) - stamp - (1 << 30) + (1 << 20)
    assert analyzer.stats[1].latency_min == expected
    assert expected == ((300 * RESET_INC) >> 32) - ((90 * RESET_INC) >> 32)



def test_unapplied_steps_count_zero():
    analyzer = make_analyzer()
    timebase = analyzer.timebase
    stamp = timebase.time(20)
    # epoch 0, every field at distance 1 to 3 names a step never applied
    cells = [arrival(0, 50, tag, 0, epoch=(-tag) & 0xFF, timestamp=stamp) for tag in range(4)]
    timebase.step(100, 1 << 30)
    # epoch 1, S_1 applied and older steps not
    cells += [arrival(0, 150, 4 + distance, 0, epoch=(1 - distance) & 0xFF, timestamp=stamp) for distance in range(4)]
    analyzer.process(cells)
    before = timebase.time(50) - stamp
    after = timebase.time(150) - stamp - (1 << 30)
    assert [analyzer.stats[tag].latency_sum for tag in range(4)] == [before] * 4
    assert analyzer.stats[4].latency_sum == timebase.time(150) - stamp
    assert [analyzer.stats[tag].latency_sum for tag in range(5, 8)] == [after] * 3

def test_stale_epoch_and_clamp():
    analyzer = make_analyzer()
    timebase = analyzer.timebase
    for when in range(4):
        timebase.step(10 + when, 0)
    cells = [
        arrival(0, 100, 1, 0, epoch=0, timestamp=0),
        arrival(0, 110, 2, 0, epoch=4, timestamp=1 << 50),
    ]
    analyzer.process(cells)
    assert analyzer.counters[0][STALE_EPOCH] == 1
    assert analyzer.stats[1].latency_sum == 0 and analyzer.stats[1].cells == 1
    assert analyzer.stats[2].latency_min == 0 and analyzer.stats[2].latency_max == 0


def test_error_classes():
    analyzer = make_analyzer()
    good = cellfmt.encode_cell(3, 96, 0, 0)
    header_bad = bytearray(good)
    header_bad[4] ^= 1
    payload_bad = bytearray(good)
    payload_bad[40] ^= 0x11
    trailer_bad = bytearray(good)
    trailer_bad[94] ^= 0x80
    stamp_bad = bytearray(good)
    stamp_bad[25] ^= 1
    big_tag = cellfmt.encode_cell(40, 64, 0, 0)
    arrivals = [
        Arrival(0, 10, cellfmt.to_beats(bytes(header_bad))),
        Arrival(0, 20, cellfmt.to_beats(big_tag)),
        Arrival(0, 30, cellfmt.to_beats(good)[:2]),
        Arrival(0, 40, cellfmt.to_beats(bytes(payload_bad))),
        Arrival(0, 50, cellfmt.to_beats(bytes(trailer_bad))),
        Arrival(0, 60, cellfmt.to_beats(bytes(stamp_bad))),
    ]
    analyzer.process(arrivals)
    kinds = [verdict.kind for verdict in analyzer.verdicts]
    assert kinds == ["header", "header", "framing", "classified", "classified", "classified"]
    counters = analyzer.counters[0]
    assert counters[HEADER_ERROR] == 2 and counters[FRAMING_ERROR] == 1 and counters[CRC_ERROR] == 3
    assert analyzer.stats[3].bit_errors == 2
    assert analyzer.verdicts[3].klass == IN_ORDER
    assert analyzer.verdicts[4].klass == CLASS_DUPLICATE
    assert analyzer.stats[3].latency_max == 0


def test_framer_overlong_discards_rest():
    framer = Framer(0)
    beats = cellfmt.to_beats(cellfmt.encode_cell(1, 64, 0, 0))
    for index in range(10):
        framer.beat(index, beats[0][0], 0xFFFF_FFFF, index == 9)
    framer.beat(20, beats[0][0], beats[0][1], False)
    framer.beat(21, beats[1][0], beats[1][1], True)
    assert len(framer.cells) == 2
    assert framer.cells[0].overlong and len(framer.cells[0].beats) == 8
    assert framer.cells[1].cycle == 20


def test_misdelivered_counts_at_arrival_and_bank():
    analyzer = make_analyzer(ports=2, flows=16)
    analyzer.process([arrival(0, 10, 20, 0), arrival(1, 12, 20, 1)])
    assert analyzer.counters[0][MISDELIVERED] == 1
    assert analyzer.counters[1][RX_IN_ORDER] == 2
    assert analyzer.counters[0][RX_CELLS] == 1
    assert analyzer.stats[20].misdelivered == 1


def test_same_cycle_ordered_by_port():
    analyzer = make_analyzer(ports=2, flows=16)
    analyzer.process([arrival(1, 10, 3, 0), arrival(0, 10, 3, 1)])
    assert [verdict.seq for verdict in analyzer.verdicts] == [1, 0]
    assert analyzer.stats[3].reordered == 1


def test_cells_classified_by_last_beat():
    analyzer = make_analyzer(ports=2, flows=16)
    # the long cell of port 0 starts first and ends last, so it is taken after both cells of port 1
    long_cell = arrival(0, 10, 20, 2, length=256)
    long_cell.last_cycle = 40
    analyzer.process([long_cell, arrival(1, 12, 20, 0), arrival(1, 20, 20, 1)])
    assert [verdict.seq for verdict in analyzer.verdicts] == [0, 1, 2]
    assert analyzer.counters[1][RX_IN_ORDER] == 3
    # latency still runs from the first beat
    assert analyzer.verdicts[2].cycle == 10


def test_same_last_beat_ordered_by_port():
    analyzer = make_analyzer(ports=2, flows=16)
    spread = arrival(0, 4, 3, 1, length=96)
    spread.last_cycle = 11
    analyzer.process([arrival(1, 10, 3, 0), spread])
    assert [verdict.seq for verdict in analyzer.verdicts] == [1, 0]
    assert analyzer.stats[3].reordered == 1


def test_framer_keeps_the_last_beat_cycle():
    framer = Framer(1)
    beats = cellfmt.to_beats(cellfmt.encode_cell(1, 96, 0, 0))
    for cycle, (tdata, tkeep, tlast) in zip((5, 9, 30), beats):
        framer.beat(cycle, tdata, tkeep, tlast)
    assert (framer.cells[0].cycle, framer.cells[0].last_cycle) == (5, 30)
    assert Arrival(0, 7, beats).last_cycle == 9


def test_histogram_bins():
    analyzer = make_analyzer()
    analyzer.hist_base[0] = 1000
    analyzer.hist_shift[0] = 4
    assert analyzer.bin_of(0, 10) == 0
    assert analyzer.bin_of(0, 1015) == 0
    assert analyzer.bin_of(0, 1016) == 1
    assert analyzer.bin_of(0, 1 << 30) == 63


def test_snapshot_before_cycle():
    analyzer = make_analyzer()
    cells = [arrival(0, 10 * k, 1, k) for k in range(1, 6)]
    analyzer.process(cells)
    frozen = analyzer.snapshot(cells, 30)
    assert frozen.stats[1].cells == 2
    assert analyzer.stats[1].cells == 5


def test_snapshot_takes_cells_by_last_beat():
    analyzer = make_analyzer()
    cells = [arrival(0, 10, 1, 0), arrival(0, 20, 1, 1, length=128), arrival(0, 40, 1, 2)]
    # the second cell ends in cycle 31 after idle cycles between its beats
    cells[1].last_cycle = 31
    analyzer.process(cells)
    assert analyzer.snapshot(cells, 31).stats[1].cells == 1
    assert analyzer.snapshot(cells, 32).stats[1].cells == 2
    assert analyzer.snapshot(cells, 11).stats[1].cells == 0
    assert analyzer.snapshot(cells, 12).stats[1].cells == 1


# fabric
def run_fabric(fabric, cells):
    for index, (tag, seq) in enumerate(cells):
        data = cellfmt.encode_cell(tag, 64, seq, 0)
        fabric.transmit(0, 10 * index, data, tag // 16)
    fabric.flush(10 * len(cells))
    delivered = []
    for port, queue in enumerate(fabric.queues):
        for delivery in queue:
            header = cellfmt.decode_header(cellfmt.from_beats(delivery.beats))
            delivered.append((port, header.tag, header.seq))
    return delivered


def test_fabric_script():
    fabric = Fabric(2, window=8, seed=3)
    fabric.plan(1, 1, DROP)
    fabric.plan(1, 2, DUPLICATE)
    fabric.plan(1, 3, HOLD, depth=2)
    fabric.plan(1, 4, MISROUTE)
    delivered = run_fabric(fabric, [(1, seq) for seq in range(8)])
    assert delivered == [
        (0, 1, 0), (0, 1, 2), (0, 1, 2), (0, 1, 5), (0, 1, 3), (0, 1, 6), (0, 1, 7), (1, 1, 4),
    ]
    assert len(fabric.take_credits()) == 8


def test_fabric_misdelivery_budget():
    fabric = Fabric(2, window=8, seed=3, settings=FabricSettings(misroute=1.0, misdelivery_budget=4))
    delivered = run_fabric(fabric, [(1, seq) for seq in range(100)])
    at_one = [port for port, _, _ in delivered]
    assert at_one.count(1) == 4


def test_fabric_impairments_classified():
    fabric = Fabric(1, window=8, seed=5)
    fabric.plan(2, 0, FLIP_HEADER)
    fabric.plan(2, 1, FLIP_PAYLOAD)
    fabric.plan(2, 2, FLIP_TRAILER)
    fabric.plan(2, 3, TRUNCATE)
    fabric.plan(2, 4, BAD_KEEP)
    fabric.plan(2, 5, OVERLONG)
    for seq in range(6):
        fabric.transmit(0, seq * 10, cellfmt.encode_cell(2, 96, seq, 0), 0)
    analyzer = make_analyzer(ports=1, flows=16)
    framer = Framer(0)
    cycle = 0
    for delivery in fabric.queues[0]:
        for tdata, tkeep, tlast in delivery.beats:
            framer.beat(cycle, tdata, tkeep, tlast)
            cycle += 1
    analyzer.process(framer.cells)
    kinds = [verdict.kind for verdict in analyzer.verdicts]
    assert kinds == ["header", "classified", "classified", "framing", "framing", "framing"]
    assert analyzer.stats[2].bit_errors == 1
    assert analyzer.counters[0][CRC_ERROR] == 2


# register header parsing
HEADER_TEXT = """
#ifndef JTG_REGS_H
#define JTG_REGS_H
#define JTG_ID_OFFSET            0x0000u
#define JTG_STATUS_OFFSET        (0x0008U)
#define JTG_STATUS_INIT_DONE_BIT 0
#define JTG_STATUS_RUNNING_MASK  (1u << 1)
#define JTG_PORT_STRIDE          0x40u
#define JTG_TX_CORR_LO_OFFSET(p) (0x0100u + JTG_PORT_STRIDE * (p))
#define JTG_CREDIT_INIT_OFFSET(p, ch) (0x0400u + 0x20u * (uint32_t)(p) + 4u * (ch))
#define JTG_TBL_TX_FLOW          1
#endif
"""


def test_header_parser():
    macros = parse_header_text(HEADER_TEXT)
    assert macros["JTG_ID_OFFSET"] == 0
    assert macros["JTG_STATUS_OFFSET"] == 8
    assert macros["JTG_STATUS_RUNNING_MASK"] == 2
    assert macros["JTG_TX_CORR_LO_OFFSET"](3) == 0x1C0
    assert macros["JTG_CREDIT_INIT_OFFSET"](1, 2) == 0x428


def test_register_map_from_spec():
    regs = RegisterMap.from_spec()
    assert regs.address("TBL_DATA", 3) == 0x8C
    assert regs.address("RX_CORR_HI", port=2) == 0x108 + 0x80 + 4
    assert regs.address("CREDIT_COUNT", port=1, channel=7) == 0x600 + 0x20 + 28
    assert regs.address("STARVE_TIMEOUT", port=0, channel=1) == 0x804


def test_register_header_matches_register_map():
    assert HEADER.exists(), "sw/jtg_regs.h is missing"
    regs = RegisterMap.load()
    assert regs.source != "spec"
    assert regs.differences_from_spec(8) == []
    assert regs.mask("CONTROL", "APPLY_STEP") == 1 << 5
    assert regs.table("PORT_SNAP") == 10


# closed loop: transmit model, fabric and receive model together
def deliver(fabric, num_ports):
    arrivals = []
    for port in range(num_ports):
        free = 0
        for delivery in fabric.queues[port]:
            start = max(free, delivery.earliest)
            framer_cells = Framer(port)
            for offset, (tdata, tkeep, tlast) in enumerate(delivery.beats):
                framer_cells.beat(start + offset, tdata, tkeep, tlast)
            arrivals += framer_cells.cells
            free = start + len(delivery.beats)
    return arrivals


def test_closed_loop_every_class_and_conservation():
    window = 16
    emitter = make_emitter(ports=2, flows_per_port=16, credit=1000)
    set_profile(emitter, 0, Profile(length=64, a=cycles(6)))
    first = 0xFFFF_FFF8
    emitter.write_flow(0, FlowConfig(enable=True, tag=0, initial_seq=first))
    emitter.write_flow(16, FlowConfig(enable=True, tag=17, channel=2, start_offset=1))
    emitter.schedule_start(0)
    emitter.run_until(32 + 1200)

    fabric = Fabric(2, window, seed=9, settings=FabricSettings(duplicate=0.05, reorder=0.05, drop=0.03, misroute=0.05))

    def seq(offset):
        return (first + offset) & 0xFFFF_FFFF

    fabric.plan(0, seq(6), HOLD, depth=3)
    fabric.plan(0, seq(20), HOLD, DUPLICATE, depth=window + 2, copy_depth=window + 5)
    fabric.plan(0, seq(30), FLIP_HEADER)
    fabric.plan(0, seq(31), OVERLONG)
    fabric.plan(0, seq(32), FLIP_PAYLOAD)
    for cell in sorted(emitter.sent, key=lambda item: item.last_accept):
        data = cellfmt.encode_cell(cell.tag, cell.length, cell.seq, cell.channel)
        fabric.transmit(cell.port, cell.last_accept, data, cell.tag // 16)
    fabric.flush(32 + 1300)

    analyzer = Analyzer(2, 16, window, TimeBase())
    analyzer.write_rx_flow(0, first)
    analyzer.process(deliver(fabric, 2))
    classes = {verdict.klass for verdict in analyzer.verdicts}
    assert {IN_ORDER, REORDERED, CLASS_DUPLICATE, BEYOND} <= classes
    assert {"header", "framing"} <= {verdict.kind for verdict in analyzer.verdicts}
    assert any(verdict.misdelivered for verdict in analyzer.verdicts)
    for flow, tag, initial in ((0, 0, first), (16, 17, 0)):
        sent = sum(1 for cell in emitter.sent if cell.flow == flow)
        stats = analyzer.stats[tag]
        state = analyzer.sequence[tag]
        in_order = stats.cells - stats.duplicated - stats.reordered - stats.beyond
        not_arrived = (initial + sent - state.next) & 0xFFFF_FFFF
        assert sent == in_order + stats.reordered + stats.lost + state.open_bits(window) + not_arrived


def test_snapshot_refused_while_busy():
    analyzer = Analyzer(2, 16, 64, TimeBase())
    assert analyzer.snapshot_taken(snapshot_busy=False, clear_busy=False)
    assert analyzer.errors == 0
    assert not analyzer.snapshot_taken(snapshot_busy=False, clear_busy=True)
    assert analyzer.errors == 1 << 4
    assert not analyzer.snapshot_taken(snapshot_busy=True, clear_busy=False)


def test_writes_during_start():
    # with 16 flows the start in 0 forms flow f in 2 + f and n0 is 32
    emitter = make_emitter()
    set_profile(emitter, 0, Profile(length=64, a=cycles(100)))
    emitter.write_flow(4, FlowConfig(enable=True, channel=4, tag=4, start_offset=50))
    emitter.schedule_start(0)
    emitter.schedule_flow_write(5, 3, FlowConfig(enable=True, channel=3, tag=3, start_offset=40))
    emitter.schedule_flow_write(7, 4, FlowConfig(enable=True, channel=4, tag=4, start_offset=50, initial_seq=100))
    emitter.schedule_flow_write(8, 5, FlowConfig(enable=True, channel=5, tag=5))
    emitter.run_until(32 + 60)
    assert [(cycle - 32, cell.flow) for cycle, cell in emitter.dropped] == [(48, 4)]
    # flow 5 was enabled after its turn: I_0 = -24 + 2, placed and chosen in -12
    sent = [(cell.flow, cell.seq, cell.chosen - 32, cell.first_accept - 32) for cell in emitter.sent]
    assert sent == [(5, 0, -12, -10), (3, 0, 38, 40), (4, 100, 50, 52)]
