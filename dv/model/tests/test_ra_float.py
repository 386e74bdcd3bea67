import numpy as np
import pytest

from rdm_model.ra import air, float_rx, traffic


def frame_of(fmt, bursts, rng, noise=False, esn0_db=20.0):
    return traffic.synthesize_stored(traffic.FrameDraw(fmt, bursts), rng, esn0_db=esn0_db,
                                     noise=noise)


def energy(x):
    return float(np.sum(np.abs(x) ** 2))


# FRONT END AND ESTIMATES

def test_detector_finds_timing_and_offset():
    fmt = air.FrameFormat(replicas=1)
    rng = np.random.default_rng(21)
    for delta, offset in ((-3.9, 0.12), (0.3, -0.05), (3.95, -0.124)):
        burst = traffic.make_burst(fmt, rng, [6], delta=delta, offset=offset)
        frame = frame_of(fmt, [burst], rng)
        found = float_rx.detect(frame.samples, fmt, 6, float_rx.DEFAULT_THRESHOLD)
        assert len(found) == 1
        assert found[0].timing == pytest.approx(burst.start(fmt, 0), abs=1 / 32)
        assert found[0].offset == pytest.approx(offset, abs=2e-3)
        assert found[0].ratio > 0.95
        assert float_rx.detect(frame.samples, fmt, 5, float_rx.DEFAULT_THRESHOLD) == []


def test_refine_reaches_the_true_channel():
    fmt = air.FrameFormat(replicas=1)
    rng = np.random.default_rng(22)
    burst = traffic.make_burst(fmt, rng, [3], delta=1.23, offset=0.07)
    frame = frame_of(fmt, [burst], rng)
    start = burst.start(fmt, 0)
    estimate = float_rx.refine(frame.samples, fmt, start + 0.06, 0.07 + 0.004, burst.a,
                               float_rx.Settings())
    assert estimate.timing == pytest.approx(start, abs=1 / 64)
    assert estimate.offset == pytest.approx(0.07, abs=2e-5)

    # the gain track holds amplitude and phase of the replica
    turn = np.exp(1j * burst.phases[0])
    assert np.allclose(estimate.gains, frame.amplitudes[0] * turn, rtol=0.03, atol=0.1)


# WHOLE FRAMES

def test_noiseless_lone_burst_is_delivered_and_removed():
    fmt = air.FrameFormat(replicas=2)
    rng = np.random.default_rng(23)
    burst = traffic.make_burst(fmt, rng, [2, 13])
    frame = frame_of(fmt, [burst], rng)
    receiver = float_rx.Receiver(fmt)
    result = receiver.run(frame.samples)
    assert len(result.delivered) == 1
    delivered = result.delivered[0]
    assert np.array_equal(delivered.payload, burst.payload)
    assert (delivered.slot, delivered.twin) == (2, 13)
    assert result.header_failures == result.duplicates == 0
    assert len(result.cancellations) == 2
    assert energy(receiver.samples) < 1e-3 * energy(frame.clean)


def test_noiseless_collision_is_resolved_by_cancellation():
    fmt = air.FrameFormat(replicas=1)
    rng = np.random.default_rng(24)
    strong = traffic.make_burst(fmt, rng, [7], delta=0.4, offset=0.05, power_db=15.0)
    weak = traffic.make_burst(fmt, rng, [7], delta=-2.2, offset=-0.08)
    frame = frame_of(fmt, [strong, weak], rng)
    result = float_rx.receive(fmt, frame.samples)
    payloads = [d.payload for d in result.delivered]
    assert len(payloads) == 2
    assert np.array_equal(payloads[0], strong.payload)
    assert np.array_equal(payloads[1], weak.payload)
    assert result.delivered[1].pass_number == 2


def test_twin_removal_orders_the_passes():
    # Equal bursts. E's twin frees slot 5 for F later in pass 1. Slot 4 holds A and B, slot 7
    # holds B and C, and A and C are alone in slots 10 and 13, so B waits for pass 2.
    fmt = air.FrameFormat(replicas=2)
    rng = np.random.default_rng(25)
    slots = dict(a=[4, 10], b=[4, 7], c=[7, 13], e=[1, 5], f=[5, 9])
    bursts = {name: traffic.make_burst(fmt, rng, pair) for name, pair in slots.items()}
    frame = frame_of(fmt, list(bursts.values()), rng, noise=True, esn0_db=20.0)
    result = float_rx.receive(fmt, frame.samples)
    order = []
    for item in result.delivered:
        name = next(n for n, x in bursts.items() if np.array_equal(x.payload, item.payload))
        order.append((name, item.slot, item.pass_number))
    assert order == [("e", 1, 1), ("f", 5, 1), ("a", 10, 1), ("c", 13, 1), ("b", 4, 2)]


def test_twin_beside_a_stronger_burst():
    # A's twin in slot 9 lies 0.6 symbol from B, 10 dB stronger. B and C collide in slot 5,
    # and C is alone in slot 13.
    fmt = air.FrameFormat(replicas=2)
    rng = np.random.default_rng(30)
    a = traffic.make_burst(fmt, rng, [2, 9], delta=0.2)
    b = traffic.make_burst(fmt, rng, [5, 9], delta=0.8, offset=a.offset + 0.01, power_db=10.0)
    c = traffic.make_burst(fmt, rng, [5, 13], power_db=10.0)
    frame = frame_of(fmt, [a, b, c], rng, noise=True, esn0_db=20.0)
    result = float_rx.receive(fmt, frame.samples)
    order = []
    for item in result.delivered:
        name = next(n for n, x in zip("abc", (a, b, c)) if np.array_equal(x.payload, item.payload))
        order.append((name, item.slot))
    assert order == [("a", 2), ("b", 9), ("c", 13)]


def test_bursts_at_the_frame_ends():
    fmt = air.FrameFormat(replicas=1)
    rng = np.random.default_rng(26)
    early = traffic.make_burst(fmt, rng, [0], delta=-fmt.guard)
    late = traffic.make_burst(fmt, rng, [fmt.num_slots - 1], delta=fmt.guard)
    frame = frame_of(fmt, [early, late], rng, noise=True, esn0_db=20.0)
    samples = frame.samples.copy()
    result = float_rx.receive(fmt, frame.samples)
    assert len(result.delivered) == 2
    assert np.array_equal(frame.samples, samples)
    assert float_rx.read(samples, -5, 10)[:5].tolist() == [0] * 5
    assert float_rx.read(samples, samples.size - 2, 4)[2:].tolist() == [0, 0]


def test_duplicate_is_neither_delivered_nor_cancelled():
    fmt = air.FrameFormat(replicas=2)
    rng = np.random.default_rng(27)
    burst = traffic.make_burst(fmt, rng, [4, 8])
    frame = frame_of(fmt, [burst], rng)
    samples = frame.samples.copy()

    # a copy 2 symbols later in slot 8 stays after the twin's removal and decodes again
    copy = traffic.make_burst(fmt, rng, [4, 8], delta=burst.delta + 2 * np.sign(-burst.delta),
                              payload=burst.payload)
    first, wave = traffic.replica_wave(fmt, copy, 1, 10.0)
    samples[first:first + wave.size] += wave
    result = float_rx.receive(fmt, samples)
    assert len(result.delivered) == 1
    assert result.duplicates >= 1
    assert len(result.cancellations) == 2


def test_perfect_cancellation_subtracts_the_true_replicas():
    fmt = air.FrameFormat(replicas=2)
    rng = np.random.default_rng(28)
    draw = traffic.draw_frame(fmt, rng, 0.3)
    frame = traffic.synthesize_stored(draw, rng, ebn0_db=14.0)
    receiver = float_rx.Receiver(fmt, float_rx.Settings(perfect=True), truth=frame)
    result = receiver.run(frame.samples)
    assert result.delivered and result.unmatched == 0
    left = frame.samples.copy()
    for item in result.delivered:
        index = next(i for i, b in enumerate(draw.bursts)
                     if np.array_equal(b.payload, item.payload))
        for first, wave in frame.waves[index]:
            left[first:first + wave.size] -= wave
    assert np.allclose(receiver.samples, left)


def test_noise_alone_stays_within_the_false_candidate_target():
    fmt = air.FrameFormat()
    rng = np.random.default_rng(29)
    slots = candidates = deliveries = 0
    for _ in range(60):
        frame = traffic.synthesize_stored(traffic.FrameDraw(fmt, []), rng, esn0_db=0.0)
        result = float_rx.receive(fmt, frame.samples)
        slots += fmt.num_slots
        candidates += result.candidates
        deliveries += len(result.delivered)
    assert candidates <= 1e-2 * slots
    assert deliveries == 0
