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
