import math

from rdm_model.fixed import ddet
from rdm_model.fixed.arith import phasor, rnd
from rdm_model.fixed.tim import Symbol


def symbol(j, minus, plus, present=1, level=20, track=0):
    return Symbol(j, 100 + j, minus, plus, present, level, track, 0)


def test_constant_points_without_doppler():
    detector = ddet.Detector()
    first = detector.step(symbol(0, (1000, 0), (1000, 0)))
    assert first.phi == 0 and (first.i, first.q) == (0, 0)      # y(-1) = 0
    second = detector.step(symbol(1, (1000, 0), (1000, 0)))
    p1 = phasor(0)
    y = 1000 + rnd(1000 * p1[0], 14), rnd(1000 * p1[1], 14)
    d = y[0] * y[0] + y[1] * y[1]
    d1 = min(rnd(d, 19), 2047)
    p2 = phasor(0)
    assert second.d2 == (rnd(d1 * p2[0], 14), rnd(d1 * p2[1], 14))
    assert (second.i, second.q) == (min(second.d2[0], 63), max(min(second.d2[1], 63), -63))


def test_doppler_estimate_and_removal():
    # x+ leads x- by phi and each symbol by 2*phi: the estimate is phi and d2
    # sits at the data phase. Points of 20000 are 1.5 times samples of 13333,
    # whose power has exponent 27.
    phi = 2 * math.pi * 0.03
    detector = ddet.Detector()
    data = [0, 2, 4, 6, 1, 3, 5, 7] * 8
    phase = 0.0
    outputs = []
    for j, m in enumerate(data):
        phase += math.pi * m / 4 + 2 * phi
        minus = 20000 * complex(math.cos(phase), math.sin(phase))
        plus = minus * complex(math.cos(phi), math.sin(phi))
        out = detector.step(symbol(j, (round(minus.real), round(minus.imag)),
                                   (round(plus.real), round(plus.imag)), level=27))
        outputs.append((m, out))
    for m, out in outputs[40:]:
        assert abs(((out.phi / 65536.0) - 0.03 + 0.5) % 1 - 0.5) < 0.002
        angle = math.atan2(out.d2[1], out.d2[0])
        error = (angle - math.pi * m / 4 + math.pi) % (2 * math.pi) - math.pi
        assert abs(error) < math.radians(2)
        assert 18 <= math.hypot(out.i, out.q) <= 36


def test_average_holds_and_restarts():
    detector = ddet.Detector()
    detector.step(symbol(0, (1000, 0), (0, 1000)))
    held = (detector.z_re, detector.z_im)
    detector.step(symbol(1, (5000, 0), (5000, 0), present=0))
    assert (detector.z_re, detector.z_im) == held
    # rise of present in acquisition clears Z before the update
    detector.step(symbol(2, (1000, 0), (1000, 0), present=1, track=0))
    assert (detector.z_re, detector.z_im) == (1000000 >> ddet.DOP_K, 0)
    # in tracking the rise keeps Z
    detector.step(symbol(3, (1000, 0), (1000, 0), present=0, track=1))
    before = detector.z_re
    detector.step(symbol(4, (1000, 0), (1000, 0), present=1, track=1))
    assert detector.z_re == before + ((1000000 - before) >> ddet.DOP_K)


def test_tracking_follows_the_level_slowly():
    detector = ddet.Detector()
    outputs = []
    levels = [(27, 0), (27, 0), (28, 0), (24, 1), (31, 1), (26, 0)]
    expected_level = []
    for j, (level, track) in enumerate(levels):
        outputs.append(detector.step(symbol(j, (20000, 0), (20000, 0), level=level, track=track)))
        expected_level.append(level << 8 if not track
                              else expected_level[-1] + (((level << 8) - expected_level[-1]) >> 5))
        assert detector.level == expected_level[-1]
    assert expected_level[3:5] == [7136, 7161]

    # with constant points only the exponent changes d1
    p1, p2 = phasor(0), phasor(0)
    y = (20000 + rnd(20000 * p1[0], 14), rnd(20000 * p1[1], 14))

    def expected(exponent):
        d1 = min(rnd(y[0] ** 2 + y[1] ** 2, exponent - ddet.NORM_C), 2047)
        return rnd(d1 * p2[0], 14), rnd(d1 * p2[1], 14)

    assert [out.d2 for out in outputs[2:]] == [expected(28)] * 3 + [expected(26)]
    assert expected(28) != expected(26)


def test_slow_level_rounds_to_the_nearest_exponent():
    detector = ddet.Detector()
    detector.step(symbol(0, (20000, 0), (20000, 0), level=20, track=0))
    steps = 0
    while detector.level < (20 << 8) + 128:
        detector.step(symbol(1 + steps, (20000, 0), (20000, 0), level=24, track=1))
        steps += 1
    assert steps == 5             # the update adds 32, 31, 30, 29 and 28
    first = detector.step(symbol(99, (20000, 0), (20000, 0), level=24, track=1))
    reference = ddet.Detector()
    reference.step(symbol(0, (20000, 0), (20000, 0), level=21, track=0))
    assert first.d2 == reference.step(symbol(1, (20000, 0), (20000, 0), level=21, track=0)).d2


def test_strong_symbol_keeps_its_angle():
    # |d| = 640^2 at exponent 10 gives d1 and d2 of about 800, a shift of 4
    detector = ddet.Detector()
    angle = math.radians(17.0)
    detector.step(symbol(0, (0, 0), (640, 0), level=10))
    out = detector.step(symbol(1, (0, 0), (round(640 * math.cos(angle)),
                                           round(640 * math.sin(angle))), level=10))
    assert 512 <= max(abs(out.d2[0]), abs(out.d2[1])) < 1024
    assert (out.i, out.q) == (rnd(out.d2[0], 4), rnd(out.d2[1], 4))
    assert out.i >= 32 and out.q > 0
    error = math.atan2(out.q, out.i) - angle
    assert abs(math.degrees(error)) < 2.0


def test_small_soft_values_are_not_shifted():
    detector = ddet.Detector()
    for j in range(2):
        out = detector.step(symbol(j, (0, 0), (30, 10), level=5))
    assert max(abs(out.d2[0]), abs(out.d2[1])) <= 63
    assert (out.i, out.q) == out.d2


def test_fall_of_the_burst_state_clears_z():
    detector = ddet.Detector()
    for j in range(6):
        detector.step(symbol(j, (1000, 0), (0, 1000), track=int(j >= 2)))
    assert detector.z_im != 0

    # present stays high: only the change of mode clears Z before the update
    detector.step(symbol(6, (1000, 0), (1000, 0), present=1, track=0))
    assert (detector.z_re, detector.z_im) == (1000000 >> ddet.DOP_K, 0)

    # a fall while present is low leaves Z at zero
    for j in range(7, 10):
        detector.step(symbol(j, (1000, 0), (0, 1000), track=1))
    detector.step(symbol(10, (1000, 0), (0, 1000), present=0, track=0))
    assert (detector.z_re, detector.z_im) == (0, 0)
