import numpy as np

from rdm_model import tcm
from rdm_model.ra import air
from rdm_model.ra.fixed import acc, can, config, fcol, out, seq


def small_format(**overrides):
    base = dict(symbol_rate=9600, num_slots=4, slot_length=64, guard=4, rows=8, cols=5,
                replicas=2, sync=air.STANDARD_SYNC[:16])
    base.update(overrides)
    return air.FrameFormat(**base)


# BURST SYMBOLS

def test_burst_phases_follow_the_air_interface():
    rng = np.random.default_rng(3)
    fmt = small_format()
    payload = air.random_payload(fmt, rng, (0, 2))
    m, a = air.burst_symbols(fmt, payload)
    cfg = config.from_format(fmt)
    m_model, a_model = can.burst_phases(cfg, payload)
    assert np.array_equal(m, m_model)
    assert np.allclose(tcm.POINTS[a_model], a)


def test_rotation_by_phase_index():
    for index in range(8):
        x, y = can.rot(1000, 0, index)
        angle = np.angle(complex(int(x), int(y)))
        assert abs(np.angle(np.exp(1j * (angle - np.pi * index / 4)))) < 1e-3
        assert abs(abs(complex(int(x), int(y))) - 1000) <= 1


def test_vector_angle_of_known_phases():
    for turn in (0.0, 0.1, -0.2, 0.37, 0.5, -0.49):
        value = 1e6 * np.exp(2j * np.pi * turn)
        angle = can.vector_angle22(int(value.real), int(value.imag))
        assert abs(np.angle(np.exp(2j * np.pi * (angle / 2 ** 22 - turn)))) < 1e-4


# RE-ESTIMATION

def tone_means(offset, count=10, amplitude=3000, phase=0.0):
    """Segment means of a tone of `offset` cycles a symbol, 8 symbols a segment."""
    angle = 2 * np.pi * offset * 8 * np.arange(count) + phase
    return np.stack([np.round(amplitude * np.cos(angle)), np.round(amplitude * np.sin(angle))],
                    axis=1).astype(np.int64)


def test_second_slope_lag_is_the_largest_power_of_two_up_to_half():
    lags = {count: 1 << can.slope_lag_log2(count) for count in range(2, 15)}
    assert lags == {2: 1, 3: 1, 4: 2, 5: 2, 6: 2, 7: 2, 8: 4, 9: 4, 10: 4, 11: 4, 12: 4, 13: 4,
                    14: 4}


def test_offset_step_scales_with_the_lag():
    # The slope over 8·D symbols must stay inside half a turn, so |f| < 1/64 at D = 4.
    for offset in (0.0013, -0.0042, 0.0110, -0.0151):
        means = tone_means(offset, phase=0.7)
        for lag_log2 in (0, 1, 2):
            assert abs(can.offset_step(means, lag_log2) - offset * 65536) <= 2


def test_offset_step_aliases_past_half_a_turn():
    offset = 0.02
    means = tone_means(offset)
    assert abs(can.offset_step(means, 0) - offset * 65536) <= 2
    assert abs(can.offset_step(means, 2) - (offset - 1 / 32) * 65536) <= 2


# ACCEPTOR

def test_acceptor_outcomes_in_order():
    rng = np.random.default_rng(4)
    fmt = small_format()
    payload = air.random_payload(fmt, rng, (1, 3))
    acceptor = acc.Acceptor(2, fmt.num_slots)
    assert acceptor.judge(payload, 1) == (acc.OK, 3)
    assert acceptor.judge(payload, 3) == (acc.DUPLICATE, None)
    assert acceptor.judge(payload, 2) == (acc.HEADER, None)
    broken = payload.copy()
    broken[40] ^= 1
    assert acceptor.judge(broken, 1)[0] == acc.CRC


def test_header_rules():
    assert acc.check_header(0x0311 & 0xFF3, 1, 4, 1) == (False, None)
    assert acc.check_header(0x0111, 1, 4, 1) == (True, None)
    assert acc.check_header(0x0312, 2, 4, 1) == (True, 3)
    assert acc.check_header(0x0312, 2, 4, 3) == (True, 1)
    assert acc.check_header(0x0412, 2, 4, 1) == (False, None)     # SLOT_HI outside the frame
    assert acc.check_header(0x0F32, 2, 4, 3) == (False, None)     # SLOT_LO outside the frame
    assert acc.check_header(0x0112, 2, 4, 1) == (False, None)     # equal slots
    assert acc.check_header(0xF31E, 2, 4, 1) == (True, 3)         # zero fields ignored


def test_resolved_table_holds_32_keys():
    rng = np.random.default_rng(5)
    fmt = small_format(replicas=1)
    acceptor = acc.Acceptor(1, fmt.num_slots)
    payloads = [air.random_payload(fmt, rng, (0,)) for _ in range(34)]
    assert all(acceptor.judge(p, 0)[0] == acc.OK for p in payloads)
    assert acceptor.judge(payloads[0], 0)[0] == acc.DUPLICATE
    assert acceptor.judge(payloads[33], 0)[0] == acc.OK


def test_packet_layout():
    rng = np.random.default_rng(6)
    fmt = small_format()
    payload = air.random_payload(fmt, rng, (0, 2))
    items = [(int(payload[2 * t]) | int(payload[2 * t + 1]) << 1, int(t == 5), int(t < 3))
             for t in range(fmt.payload_bits // 2)]
    words = acc.info_words(0x1234, 2, acc.header_value(payload), 3, 64 * 5 + 17, -300)
    packet = out.packets(1, acc.replay(words, items))[0]
    bits = fmt.payload_bits
    assert len(packet) == 3 + -(-bits // 32)
    assert packet[0] == (64 + bits | 1 << 16, 1 | 1 << 6, 0)
    assert packet[1] == (0x1234 | 2 << 16 | 0 << 20 | 2 << 24 | 3 << 28, 1, 0)
    assert packet[2] == (64 * 5 + 17 | (-300 & 0xFFFF) << 16, 1, 0)
    first = sum(int(payload[b]) << b for b in range(32))
    assert packet[3] == (first, 1 | 1 << 9 | 3 << 10, 0)
    assert packet[-1][2] == 1 and packet[-1][1] & (1 << 7)


# COLLECTOR

def test_collector_marks_retune_and_short_frames():
    cfg = config.CarrierSet(enable=1, num_slots=2, slot_len=48, offset=10, shift=1)
    length = cfg.frame_samples
    stamps = 16 * np.arange(1, 4 * length)
    rails = np.stack([stamps % 5000 - 2500, -(stamps % 3000)], axis=1)
    items = np.concatenate([stamps[:, None], rails], axis=1)
    period = 16 * length + 32
    marks = [6, 6 + period, 6 + 2 * period, 6 + 2 * period + 16 * 100]
    frames = fcol.collect(items, marks, cfg)
    assert [f.status for f in frames] == [seq.RETUNE, seq.DONE, seq.SHORT, seq.DONE]
    assert [f.number for f in frames] == [0, 1, 2, 3]
    first = int(np.flatnonzero(stamps >= marks[1] + 10)[0])
    assert frames[1].first_stamp == stamps[first]
    expected = np.clip((rails[first:first + length] + 1) >> 1, -2048, 2047)
    assert np.array_equal(frames[1].bank, expected)
    assert frames[1].saturations == int(np.count_nonzero(np.any(
        np.abs((rails[first:first + length] + 1) >> 1) > 2047, axis=1)))


def test_store_rounds_and_saturates():
    stored, count = fcol.store(np.array([[4095, -4097], [5, -5], [8190, 0]]), 1)
    assert stored.tolist() == [[2047, -2048], [3, -2], [2047, 0]]
    assert count == 2


# SEQUENCER

def test_slot_order_revisits_and_caps():
    order = seq.SlotOrder(4, 2)
    visits = []
    while True:
        slot = order.visit()
        visits.append((order.passes, slot))
        if (order.passes, slot) == (1, 1):
            order.mark(1, True, True)        # dirties 0, 1 and 2
        going, status = order.advance()
        if not going:
            break
    assert visits == [(1, 0), (1, 1), (1, 2), (1, 3), (2, 0), (2, 1)]
    assert status == seq.DONE
    order = seq.SlotOrder(2, 1)
    order.visit()
    order.mark(0, False, False)
    assert order.advance() == (True, None)
    order.visit()
    assert order.advance() == (False, seq.CAPPED)
