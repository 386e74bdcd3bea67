import numpy as np
import pytest

from rdm_model import tx
from rdm_model.fixed.vectors import coefficient_banks
from rdm_model.ra import air, traffic
from rdm_model.ra.fixed import acc, chain, config, receiver, seq, vectors


def frame_format(**overrides):
    base = dict(symbol_rate=9600, num_slots=4, slot_length=64, guard=4, rows=8, cols=5,
                replicas=2, sync=air.STANDARD_SYNC[:16])
    base.update(overrides)
    return air.FrameFormat(**base)


def run_stored(fmt, bursts, rng, esn0_db, scale=12.0, **settings):
    bank, frame = vectors.frame_with_bursts(rng, fmt, bursts, esn0_db, scale)
    cfg = config.from_format(fmt, **dict(dict(det_thr=200, seg=7, i_max=3), **settings))
    return receiver.receive(bank, cfg, 7), bank, frame


def delivered(result):
    return [j.bits for j in result.accepted]


def test_clean_lone_burst_is_delivered_once_and_cancelled():
    rng = np.random.default_rng(21)
    fmt = frame_format()
    burst = traffic.make_burst(fmt, rng, (1, 3))
    result, bank, frame = run_stored(fmt, [burst], rng, esn0_db=30.0)
    assert result.status == seq.DONE
    assert len(result.accepted) == 1
    assert np.array_equal(result.accepted[0].bits, burst.payload)
    assert result.accepted[0].slot == 1 and result.accepted[0].twin == 3
    assert result.cancellations == 2

    # both replicas leave a residual far below the burst
    noise = bank - vectors.stored_bank(frame, 12.0, noise=False)
    residual = result.bank - noise
    clean = bank - noise
    assert 10 * np.log10(np.sum(residual.astype(float) ** 2)
                         / np.sum(clean.astype(float) ** 2)) < -25.0


def test_clean_collision_of_two_bursts_is_resolved():
    rng = np.random.default_rng(22)
    fmt = frame_format(replicas=1)
    strong = traffic.make_burst(fmt, rng, (2,), power_db=10.0)
    weak = traffic.make_burst(fmt, rng, (2,))
    result, _, _ = run_stored(fmt, [strong, weak], rng, esn0_db=24.0)
    got = delivered(result)
    assert len(got) == 2
    assert any(np.array_equal(g, strong.payload) for g in got)
    assert any(np.array_equal(g, weak.payload) for g in got)
    assert np.array_equal(got[0], strong.payload)


def test_close_pair_is_resolved_at_80_payload_symbols():
    # 15 dB apart, the weaker 0.2 symbol later and 0.025 Rs above, Eb/N0 14 dB of the weaker
    fmt = frame_format(replicas=1, slot_length=128, rows=8, cols=10, sync=air.STANDARD_SYNC)
    lost = []
    for seed in range(10):
        rng = np.random.default_rng(40 + seed)
        strong = traffic.make_burst(fmt, rng, (1,), power_db=15.0)
        weak = traffic.make_burst(fmt, rng, (1,), delta=strong.delta + 0.2,
                                  offset=strong.offset + 0.025)
        result, _, _ = run_stored(fmt, [strong, weak], rng, esn0_db=17.0)
        got = delivered(result)
        if not all(any(np.array_equal(g, b.payload) for g in got) for b in (strong, weak)):
            lost.append(seed)
    assert lost == []


def test_twin_cancellation_frees_a_collided_burst():
    rng = np.random.default_rng(23)
    fmt = frame_format()
    bursts = [traffic.make_burst(fmt, rng, (0, 2)), traffic.make_burst(fmt, rng, (2, 3)),
              traffic.make_burst(fmt, rng, (1, 3))]
    result, _, _ = run_stored(fmt, bursts, rng, esn0_db=25.0)
    got = delivered(result)
    assert len(got) == 3
    for burst in bursts:
        assert any(np.array_equal(g, burst.payload) for g in got)


def test_noise_alone_delivers_nothing():
    rng = np.random.default_rng(24)
    fmt = frame_format(num_slots=8)
    result, _, _ = run_stored(fmt, [], rng, esn0_db=0.0, scale=30.0, det_thr=208)
    assert result.accepted == []
    assert result.status == seq.DONE and result.passes == 1


def test_flush_ends_after_the_step():
    rng = np.random.default_rng(25)
    fmt = frame_format()
    burst = traffic.make_burst(fmt, rng, (1, 3))
    bank, _ = vectors.frame_with_bursts(rng, fmt, [burst], 30.0, 12.0)
    cfg = config.from_format(fmt, det_thr=200, seg=7)
    result = receiver.receive(bank, cfg, 0, flush_after=2)
    assert result.status == seq.FLUSHED
    assert [slot for _, slot, _ in result.visits] == [0, 1]
    assert receiver.receive(bank, cfg, 0, flush_after=0).passes == 0


def test_lone_burst_through_the_channelizer_and_collector():
    rng = np.random.default_rng(26)
    fmt = frame_format()
    burst = traffic.make_burst(fmt, rng, (0, 2))
    decimation = 2
    delay = 14 + 4 * (32 * decimation - 1)
    lead = (-delay) % (8 * decimation)
    marks = [512, 1536]
    stream = traffic.CarrierStream(fmt, tx.word_from_frequency(40000.0), -24.0,
                                   [None, traffic.FrameDraw(fmt, [burst])], lead)
    length = marks[1] + delay + lead + fmt.frame_symbols * fmt.input_sps + 64
    samples, _ = traffic.synthesize_input([stream], marks, length, rng, ebn0_db=25.0)
    samples = np.stack([samples.real, samples.imag], axis=1).astype(np.int64)
    cfg = config.from_format(fmt, freq=tx.word_from_frequency(40000.0) & 0xFFFFFFFF,
                             offset=delay + lead, bank=0, shift=2, det_thr=200, seg=7)
    taps = {0: coefficient_banks()[2]}
    result = chain.run(samples, marks, {0: cfg}, taps)[0]
    assert [f.status for f in result.frames] == [seq.RETUNE, seq.DONE]
    assert [f.number for f in result.frames] == [0, 1]
    assert len(result.packets) == 1
    packet = result.packets[0]
    payload_words = [word for word, _, _ in packet[3:]]
    bits = [(payload_words[b // 32] >> (b % 32)) & 1 for b in range(fmt.payload_bits)]
    assert np.array_equal(bits, burst.payload)
    assert packet[1][0] & 0xFFFF == 1 and (packet[1][0] >> 16) & 15 == 0
    counts = result.counters()
    assert counts["FRAMES"] == 1 and counts["FRAMES_DROPPED"] == 1
    assert counts["BURSTS"] == 1 and counts["CANCELLATIONS"] == 2


@pytest.mark.parametrize("seed", range(3))
def test_vectors_of_the_canceller_agree_with_the_receiver(seed):
    rng = np.random.default_rng(30 + seed)
    fmt = frame_format()
    bank, cfg, slot, twin, cand, bits = vectors.can_case(rng, fmt)
    expected = vectors.can_expected(bank, cfg, slot, twin, cand, bits)
    assert expected["cancels"] == 2
    assert abs(expected["refined"].pos - cand.pos) <= 32
    changed = np.flatnonzero(np.any(expected["bank"] != bank, axis=1))
    spans = expected["spans"]
    assert all(any(lo <= n <= hi for _, lo, hi, _ in spans) for n in changed)
    found = vectors.det_expected(bank, cfg, slot)
    assert found["count"] >= 1 and found["cand"][0] == cand
