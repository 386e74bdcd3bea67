import numpy as np
import pytest

from rdm_model import ber, channel, float_rx, tcm, tx

BLOCK = 128
SENT = 2
DECIDED = 3


def clean_block(seed, wrong_at):
    """Noise-free y' of one block and pass-1 points with one wrong decision."""
    rng = np.random.default_rng(seed)
    sent = rng.integers(0, 8, BLOCK)
    sent[wrong_at] = SENT
    gain = 37.0 * np.exp(1j * rng.uniform(-np.pi, np.pi))
    start = rng.integers(0, 8)
    prime = gain * np.exp(0.25j * np.pi * (start + np.cumsum(sent)))
    decided = sent.copy()
    decided[wrong_at] = DECIDED
    return prime, sent, decided


def neighbour_estimate(prime, points, i):
    """Estimate that sums z over i-2, i-1, i+1 and i+2 against a reference at i-1."""
    theta = np.cumsum(points) % 8
    z = prime * np.exp(-0.25j * np.pi * theta)
    near = [k for k in (i - 2, i - 1, i + 1, i + 2) if 0 <= k < prime.size]
    reference = np.exp(-0.25j * np.pi * theta[i - 1])
    return prime[i] * np.conj(np.sum(z[near])) * reference


def angle_error(value, point):
    return abs(np.angle(value * np.exp(-0.25j * np.pi * point)))


# INDEPENDENCE OF THE OWN DECISION

@pytest.mark.parametrize("span", [1, 2, 3])
@pytest.mark.parametrize("wrong_at", [1, 57, BLOCK - 2])
def test_wrong_decision_leaves_sent_angle(span, wrong_at):
    prime, sent, decided = clean_block(11 + wrong_at, wrong_at)
    tags = np.zeros(BLOCK, dtype=bool)
    u, valid = float_rx.redetect(prime, decided, tags, span)
    assert valid[wrong_at]
    assert angle_error(u[wrong_at], SENT) < 1e-9
    assert tcm.hard_points(u[wrong_at:wrong_at + 1])[0] == SENT


def test_neighbour_estimate_repeats_the_wrong_decision():
    prime, sent, decided = clean_block(12, 1)
    old = neighbour_estimate(prime, decided, 1)
    assert np.degrees(np.angle(old)) == pytest.approx(120.36, abs=0.01)
    assert tcm.hard_points(np.array([old]))[0] == DECIDED
    right = neighbour_estimate(prime, sent, 1)
    assert angle_error(right, SENT) < 1e-9


# EDGES AND FADE TAGS

def test_clean_block_gives_every_point_and_level():
    prime, sent, _ = clean_block(13, 40)
    tags = np.zeros(BLOCK, dtype=bool)
    for span in (1, 2, 3):
        u, valid = float_rx.redetect(prime, sent, tags, span)
        assert not valid[0]
        assert valid[1:].all()
        assert np.allclose(u[1:], 37.0 ** 2 * np.exp(0.25j * np.pi * sent[1:]))


def test_tagged_symbols_are_left_out():
    prime, sent, decided = clean_block(14, 30)
    tags = np.zeros(BLOCK, dtype=bool)
    tags[28:33] = True
    prime[tags] = 5000.0 * np.exp(1j * 0.3)
    u, valid = float_rx.redetect(prime, decided, tags, 2)
    assert not valid[29:34:2].any()
    assert valid[27] and valid[34]
    for i in (26, 27, 34, 35):
        assert angle_error(u[i], sent[i]) < 1e-9


# RECEIVER

def test_second_pass_and_coherent_decode_a_clean_burst():
    rng = np.random.default_rng(5)
    fmt = tx.BurstFormat(9600, rows=16, cols=8, num_blocks=2,
                         sync=tx.random_word(rng, 24), postamble=tx.random_word(rng, 16))
    burst = tx.random_burst(fmt, rng)
    sps = tx.samples_per_symbol(9600)
    placement = channel.BurstPlacement(burst, 40.3 * sps, carrier_offset_hz=600.0, phase=0.4)
    chan = channel.Channel(0, -20.0, [placement])
    clean = []
    samples, _ = channel.synthesize((fmt.length + 120) * sps, [chan], rng, ebn0_db=30.0,
                                    clean=clean)
    point, rx = ber.run_float(fmt, chan, np.concatenate([[0], samples]),
                              second_pass=(1, 2, 3), clean=np.concatenate([[0], clean[0]]))
    assert set(rx.decoded) == {float_rx.PASS_1, float_rx.COHERENT, "pass 2 L=1",
                               "pass 2 L=2", "pass 2 L=3", "pass 2 L=1 sent points",
                               "pass 2 L=2 sent points", "pass 2 L=3 sent points"}
    for name, bursts in rx.decoded.items():
        assert len(bursts) == 1, name
        assert bursts[0].cause == float_rx.END_NORMAL, name
        assert np.array_equal(bursts[0].bits, burst.bits), name
