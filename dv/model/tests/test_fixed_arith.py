import math

import numpy as np

from rdm_model.fixed import arith
from rdm_model.fixed.chan import mixer

CORDIC_GAIN = 1.6467602581210654


def test_operators():
    assert arith.rnd(5, 1) == 3
    assert arith.rnd(-5, 1) == -2
    assert arith.rnd(-6, 2) == -1
    assert arith.rnd(7, 0) == 7
    assert arith.sat(40000, 16) == 32767
    assert arith.sat(-40000, 16) == -32768
    assert arith.sym(-64, 63) == -63
    assert arith.wrap(1 << 29, 30) == -(1 << 29)
    assert -7 >> 1 == -4          # floor shift on Python ints


def test_atan_table():
    assert arith.ATAN[0] == 1 << 19
    assert arith.ATAN[1] == 309505
    assert arith.ATAN[15] == 20


def test_mixer_against_rotation():
    rng = np.random.default_rng(3)
    iq = rng.integers(-32768, 32768, (4000, 2))
    phase = rng.integers(0, 1 << 32, 4000)
    out = mixer(iq, phase)
    x = iq[:, 0] + 1j * iq[:, 1]
    ideal = CORDIC_GAIN * x * np.exp(-2j * np.pi * phase / 2.0 ** 32)
    error = np.abs(out[:, 0] + 1j * out[:, 1] - ideal)
    assert error.max() < 6.0
    assert np.abs(out).max() < 1 << 17


def test_mixer_quadrants_exact_at_zero_fraction():
    iq = np.array([[1000, 0]] * 4)
    phase = np.array([0, 1 << 30, 2 << 30, 3 << 30])
    out = mixer(iq, phase)
    expected = np.array([[1647, 0], [0, -1647], [-1647, 0], [0, 1647]])
    assert np.abs(out - expected).max() <= 2


def test_phasor_and_angle():
    for theta in range(0, 1 << 16, 997):
        c, s = arith.phasor(theta)
        angle = 2 * math.pi * theta / 65536.0
        assert abs(c - 16384 * math.cos(angle)) <= 3
        assert abs(s - 16384 * math.sin(angle)) <= 3
    assert arith.vector_angle(0, 0) == 0
    rng = np.random.default_rng(4)
    for _ in range(2000):
        scale = 1 << int(rng.integers(12, 40))
        re, im = (int(v) for v in rng.integers(-scale, scale, 2))
        if max(abs(re), abs(im)) < 1 << 12:
            continue
        ideal = math.atan2(im, re) / (2 * math.pi) * 65536.0
        error = (arith.vector_angle(re, im) - ideal + 32768) % 65536 - 32768
        assert abs(error) <= 1.5
    assert abs(arith.vector_angle(-100000, 0) % 65536 - 32768) <= 1
    assert abs(arith.vector_angle(0, 100000) - 16384) <= 1
