import itertools

import numpy as np
import pytest

from rdm_model import tcm, tx
from rdm_model.ra import air, traffic


def message_bits(data):
    return np.array([(byte >> (7 - i)) & 1 for byte in data for i in range(8)], dtype=np.uint8)


def table_crc(data):
    """Byte-wise CRC-16 with a 256-entry table, written apart from air.crc16."""
    table = []
    for byte in range(256):
        value = byte << 8
        for _ in range(8):
            value = ((value << 1) ^ 0x1021) if value & 0x8000 else value << 1
        table.append(value & 0xFFFF)
    register = 0xFFFF
    for byte in data:
        register = ((register << 8) & 0xFFFF) ^ table[((register >> 8) ^ byte) & 0xFF]
    return register


# CRC

def test_crc_check_value():
    # CRC-16 with this polynomial and start value, no reflection and no final XOR
    assert air.crc16(message_bits(b"123456789")) == 0x29B1


def test_crc_matches_table_on_random_messages():
    rng = np.random.default_rng(4)
    for size in (1, 2, 15, 37):
        data = bytes(rng.integers(0, 256, size).tolist())
        assert air.crc16(message_bits(data)) == table_crc(data)


def test_crc_empty_and_zero_messages():
    assert air.crc16([]) == 0xFFFF
    assert air.crc16(message_bits(b"\x00")) == table_crc(b"\x00") == 0xE1F0


def test_payload_crc_placement_and_receiver_check():
    fmt = air.FrameFormat()
    rng = np.random.default_rng(5)
    payload = air.random_payload(fmt, rng, [2, 11])
    assert payload.size == fmt.payload_bits == 2 * (fmt.rows * fmt.cols - 2)
    register = air.crc16(payload[:-16])
    for j in range(16):
        assert payload[fmt.payload_bits - 16 + j] == (register >> (15 - j)) & 1
    assert air.crc16(payload) == 0 and air.crc_ok(payload)
    for flip in (0, 17, fmt.payload_bits - 17, fmt.payload_bits - 1):
        broken = payload.copy()
        broken[flip] ^= 1
        assert not air.crc_ok(broken)


# HEADER

def test_header_layout():
    header = air.Header(2, 5, 12)
    assert header.value == 2 | 5 << 4 | 12 << 8
    bits = header.bits()
    assert [int(b) for b in bits] == [(header.value >> i) & 1 for i in range(16)]
    assert air.parse_header(np.concatenate([bits, np.zeros(40, dtype=np.uint8)])) == header


@pytest.mark.parametrize("replicas", [1, 2])
def test_header_round_trip_and_twin(replicas):
    fmt = air.FrameFormat(num_slots=8, replicas=replicas)
    rng = np.random.default_rng(replicas)
    for slots in itertools.combinations(range(fmt.num_slots), replicas):
        payload = air.random_payload(fmt, rng, slots)
        header = air.parse_header(payload)
        assert (header.replicas, header.slot_lo, header.slot_hi) == (replicas, slots[0], slots[-1])
        for own in slots:
            status, twin = air.check_header(header, fmt, own)
            assert status == air.HEADER_OK
            if replicas == 1:
                assert twin is None
            else:
                assert twin == (slots[1] if own == slots[0] else slots[0])


def test_every_header_error():
    two = air.FrameFormat(num_slots=8, replicas=2)
    one = air.FrameFormat(num_slots=8, replicas=1)
    assert air.check_header(air.Header(1, 3, 3), two, 3)[0] == air.HEADER_REPLICAS
    assert air.check_header(air.Header(2, 3, 5), one, 3)[0] == air.HEADER_REPLICAS
    assert air.check_header(air.Header(3, 3, 5), two, 3)[0] == air.HEADER_REPLICAS
    assert air.check_header(air.Header(2, 3, 5), two, 4)[0] == air.HEADER_OWN_SLOT
    assert air.check_header(air.Header(1, 3, 3), one, 4)[0] == air.HEADER_OWN_SLOT
    assert air.check_header(air.Header(2, 3, 8), two, 3)[0] == air.HEADER_TWIN_RANGE
    assert air.check_header(air.Header(2, 3, 15), two, 3)[0] == air.HEADER_TWIN_RANGE
    assert air.check_header(air.Header(2, 9, 3), two, 3)[0] == air.HEADER_TWIN_RANGE
    assert air.check_header(air.Header(2, 3, 3), two, 3)[0] == air.HEADER_SAME_SLOTS
    assert air.check_header(air.Header(1, 3, 5), one, 3)[0] == air.HEADER_SPLIT_SLOTS
    for status, twin in (air.check_header(air.Header(2, 3, 3), two, 3),
                         air.check_header(air.Header(2, 3, 5), two, 4)):
        assert twin is None


# FORMAT

def test_format_geometry_rules():
    air.FrameFormat()
    air.FrameFormat(num_slots=2, slot_length=48, sync=(1,) * 16, rows=3, cols=6, guard=7)
    bad = [dict(num_slots=1), dict(num_slots=17), dict(slot_length=47), dict(slot_length=129),
           dict(num_slots=16, slot_length=129), dict(sync=(0,) * 15), dict(sync=(0,) * 33),
           dict(sync=(4,) * 32), dict(rows=17), dict(rows=3, cols=5), dict(guard=9),
           dict(rows=10, cols=10), dict(replicas=3), dict(symbol_rate=1200),
           dict(num_slots=16, slot_length=128, rows=12, cols=8)]
    for changes in bad:
        with pytest.raises(ValueError):
            air.FrameFormat(**changes)
    with pytest.raises(ValueError):
        air.FrameFormat(num_slots=2, slot_length=48, sync=(1,) * 16, rows=3, cols=6, guard=8)


# BURST SYMBOLS

def test_burst_symbols_against_tcm():
    fmt = air.FrameFormat()
    rng = np.random.default_rng(9)
    payload = air.random_payload(fmt, rng, [0, 1])
    m, a = air.burst_symbols(fmt, payload)
    assert m.size == a.size == fmt.sync_length + fmt.rows * fmt.cols
    assert list(m[:fmt.sync_length]) == [2 * q for q in fmt.sync]

    # block symbols: coded symbol t = r*C + c is sent at index c*R + r
    coded = tcm.encode_block(payload, fmt.rows, fmt.cols)
    block = m[fmt.sync_length:]
    for r in range(fmt.rows):
        for c in range(fmt.cols):
            assert block[c * fmt.rows + r] == coded[r * fmt.cols + c]

    # one differential sequence from theta_(-1) = 0
    assert a[0] == pytest.approx(np.exp(1j * np.pi * m[0] / 4))
    assert np.allclose(a[1:] * np.conj(a[:-1]), np.exp(1j * np.pi * m[1:] / 4))
    assert np.allclose(air.sync_reference(fmt), (a[1:] * np.conj(a[:-1]))[:fmt.sync_length - 1])

    # payload bits 2t and 2t+1 ride on coded symbol t
    bits, _ = tcm.viterbi_block(tcm.POINTS[coded], fmt.rows, fmt.cols)
    assert np.array_equal(bits, payload)
    assert np.array_equal(coded[:3] & 6, 2 * payload[0:6:2] + 4 * payload[1:6:2])


# TRAFFIC

def test_stored_frame_levels_and_positions():
    fmt = air.FrameFormat(replicas=2)
    rng = np.random.default_rng(6)
    burst = traffic.make_burst(fmt, rng, [4, 9], delta=-1.75, offset=0.0, phases=(0.3, -2.0))
    frame = traffic.synthesize_stored(traffic.FrameDraw(fmt, [burst]), rng, esn0_db=20.0,
                                      noise=False)
    assert frame.amplitudes[0] == pytest.approx(10.0)
    taps = air.pulse_at(np.arange(-32, 33) / 4)
    y = np.convolve(frame.clean, taps)[32:32 + frame.clean.size]
    for replica, slot in enumerate((4, 9)):
        start = slot * fmt.slot_length + fmt.guard - 1.75
        assert start == burst.start(fmt, replica)
        index = (4 * start + 4 * np.arange(burst.a.size)).astype(int)
        z = y[index] * np.conj(burst.a) * np.exp(-1j * burst.phases[replica])
        assert np.allclose(z[5:-5], 10.0, atol=0.02)


def test_stored_noise_is_unit_power():
    fmt = air.FrameFormat()
    frame = traffic.synthesize_stored(traffic.FrameDraw(fmt, []), np.random.default_rng(1),
                                      esn0_db=0.0)
    assert np.mean(np.abs(frame.samples) ** 2) == pytest.approx(1.0, rel=0.05)
    assert not frame.clean.any()


def test_draw_is_reproducible_and_replicas_agree():
    fmt = air.FrameFormat()
    first = traffic.draw_frame(fmt, np.random.default_rng(3), 0.7, fading=True)
    second = traffic.draw_frame(fmt, np.random.default_rng(3), 0.7, fading=True)
    assert len(first.bursts) == len(second.bursts) > 0
    for one, two in zip(first.bursts, second.bursts):
        assert np.array_equal(one.payload, two.payload)
        assert np.array_equal(one.gain, two.gain)
        assert len(set(one.slots)) == 2 and one.slots[0] < one.slots[1]
        header = air.parse_header(one.payload)
        assert (header.slot_lo, header.slot_hi) == one.slots
        assert abs(one.delta) <= fmt.guard and abs(one.offset) <= traffic.MAX_OFFSET
        assert air.crc_ok(one.payload)


def test_weakest_reference_sets_the_weakest_level():
    fmt = air.FrameFormat(replicas=1)
    rng = np.random.default_rng(8)
    bursts = [traffic.make_burst(fmt, rng, [1], power_db=15.0),
              traffic.make_burst(fmt, rng, [1], power_db=3.0)]
    frame = traffic.synthesize_stored(traffic.FrameDraw(fmt, bursts), rng, ebn0_db=14.0,
                                      reference="weakest", noise=False)
    es_n0 = 14.0 + 10 * np.log10(2)
    assert 20 * np.log10(frame.amplitudes[1]) == pytest.approx(es_n0)
    assert 20 * np.log10(frame.amplitudes[0]) == pytest.approx(es_n0 + 12.0)


def test_input_stream_places_the_burst_at_its_mark():
    fmt = air.FrameFormat(num_slots=2, slot_length=48, sync=(1, 2) * 8, rows=3, cols=6,
                          replicas=1)
    rng = np.random.default_rng(12)
    burst = traffic.make_burst(fmt, rng, [1], delta=0.5, offset=0.01, phases=(0.7,))
    marks = traffic.frame_marks(1000, fmt.frame_symbols * fmt.input_sps, 1)
    carrier = traffic.CarrierStream(fmt, 0, -20.0, [traffic.FrameDraw(fmt, [burst])], lead=300)
    size = marks[0] + 300 + (fmt.frame_symbols + 16) * fmt.input_sps
    _, analog = traffic.synthesize_input([carrier], marks, size, rng)

    sps = fmt.input_sps
    taps = tx.pulse(sps)[:-1]
    y = np.convolve(analog, taps)[tx.PULSE_SPAN * sps:tx.PULSE_SPAN * sps + size]
    peak = marks[0] + 300 + burst.start(fmt, 0) * sps
    index = np.round(peak + sps * np.arange(burst.a.size)).astype(int)
    scale = tx.FULL_SCALE * 10 ** (-1.0) * np.sqrt(sps)
    k = np.arange(burst.a.size)
    z = y[index] * np.conj(burst.a) * np.exp(-1j * (0.7 + 2 * np.pi * 0.01 * k)) / scale
    assert np.allclose(z[3:-3], 1.0, atol=0.01)
