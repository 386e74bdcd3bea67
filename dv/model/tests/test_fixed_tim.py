from fractions import Fraction

import numpy as np

from rdm_model.fixed import tim
from rdm_model.fixed.arith import rnd

FIELDS = {"ACQ_STEP": 2, "N_TRACK": 2, "N_MAX": 16, "FADE_STEP": 3}


def test_farrow_at_zero_gives_one_and_a_half():
    for b in (-32768, -3, 0, 1, 7, 1000, 32767):
        assert tim.farrow(123, b, -77, 5, 0) == rnd(3072 * b, 11)
    assert tim.farrow(0, 1000, 0, 0, 0) == 1500


def test_farrow_is_exact_on_cubics():
    rng = np.random.default_rng(2)
    for _ in range(200):
        c = [int(v) for v in rng.integers(-40, 40, 4)]

        def poly(x):
            return c[0] + c[1] * x + c[2] * x ** 2 + c[3] * x ** 3

        a, b, cc, d = (poly(x) for x in (-1, 0, 1, 2))
        mu = int(rng.integers(0, 8))
        exact = 3072 * poly(Fraction(mu, 8))
        assert exact.denominator == 1
        assert tim.farrow(a, b, cc, d, mu) == rnd(int(exact), 11)


def test_symbol_grid_without_power():
    timing = tim.Timing(FIELDS, lambda k: 0)
    samples = [(n, -n) for n in range(40)]
    symbols = [timing.step(i, q, 0, 0, 500 + n) for n, (i, q) in enumerate(samples)]
    emitted = [(n, s) for n, s in enumerate(symbols) if s is not None]
    assert [n for n, _ in emitted] == [7, 11, 15, 19, 23, 27, 31, 35, 39]
    first = emitted[0][1]
    # pos = 32: k = 3, mu = 0, points at samples 3 and 5
    assert first.minus == (rnd(3072 * 3, 11), rnd(-3072 * 3, 11))
    assert first.plus == (rnd(3072 * 5, 11), rnd(-3072 * 5, 11))
    assert first.stamp == 507 and first.track == 0


def test_fade_rule_doubles_and_halves_n():
    timing = tim.Timing(FIELDS, lambda k: 1)
    sizes = []
    n = 0

    def symbol(present):
        nonlocal n
        while True:
            out = timing.step(0, 0, present, 0, n)
            n += 1
            if out is not None:
                sizes.append(timing.n_size)
                return out

    modes = [symbol(0).track for _ in range(16)]
    assert modes == [0] * 4 + [1] * 12
    # tracking from j = 4, N doubles every third symbol in the fade
    assert sizes[:16] == [2] * 6 + [4] * 3 + [8] * 3 + [16] * 4
    for _ in range(12):
        symbol(1)
    # the first high symbol clears the counter, then N halves every third symbol
    assert sizes[16:] == [16, 16, 8, 8, 8, 4, 4, 4, 2, 2, 2, 2]


def test_acquisition_steps_follow_the_timing_wave():
    # a pulse train of period 4 centred at 1 mod 4 gives W with arg -pi/2
    timing = tim.Timing(FIELDS, lambda k: 0)
    positions = []
    for n in range(400):
        value = 3000 if n % 4 == 1 else 0
        out = timing.step(value, 0, 1, 20, n)
        if out is not None:
            positions.append(out.pos)
    steps = np.diff(positions)
    assert set(steps) <= {28, 30, 32, 34, 36}
    # the loop settles with the symbol centre on the pulse: pos mod 32 near 8
    assert abs(((positions[-1] - 8 + 16) % 32) - 16) <= 2


def test_fall_of_the_burst_state_keeps_the_timing_wave():
    # Burst state 1 for symbols 0 to 5, so symbols 4 to 9 track and symbol 10
    # is the first in acquisition after tracking. The twin never falls.
    falling = tim.Timing(FIELDS, lambda k: int(k <= 5))
    steady = tim.Timing(FIELDS, lambda k: 1)
    modes = []
    for n in range(60):
        i = 4000 if n % 4 == 1 else 500
        out = falling.step(i, 0, 1, 20, n)
        steady.step(i, 0, 1, 20, n)
        if out is not None:
            modes.append(out.track)
        assert (falling.w_re, falling.w_im, falling.power) == (steady.w_re, steady.w_im, steady.power)
    assert modes[:12] == [0] * 4 + [1] * 6 + [0] * 2
    assert falling.power > 0
