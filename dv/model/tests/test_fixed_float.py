import math

import numpy as np
import pytest

from fixed_stimulus import BANKS, bursts, channel_set
from rdm_model import float_rx
from rdm_model.fixed import channel_rx, shadow

BOUND_DEGREES = 4.0
STEP_SLACK = 1          # eighths of a sample


@pytest.mark.parametrize("rate, offset", [(2400, 100.0), (4800, -500.0), (9600, 1200.0)])
def test_angle_of_d2_follows_the_float_receiver(rate, offset):
    rng = np.random.default_rng(rate + 1)
    cs = channel_set(rng, rate, 15000.0, rows=4 if rate == 2400 else 8)
    iq, _ = bursts(rng, cs, [1500], blocks=2, ebn0_db=40.0, offset_hz=offset)
    fixed = channel_rx.run(iq, [(0, "COMMIT", shadow.from_channel_set(cs))], BANKS, trace=True)
    cs.coefficients = BANKS[cs.bank]
    reference = float_rx.receive(iq[1:, 0] + 1j * iq[1:, 1], cs).trace

    compared = 0
    worst = 0.0
    for symbol, soft in fixed.symbols:
        j = symbol.j
        # Votes taken on a timing wave near zero can differ, which moves one loop a step
        # from the other for a while, so a symbol one step away is still compared.
        if j >= len(reference.pos) or abs(reference.pos[j] - symbol.pos) > STEP_SLACK:
            continue
        if not (symbol.present and reference.present[j]) or math.hypot(*soft.d2) < 12:
            continue
        d = reference.soft[j]
        error = math.degrees(math.atan2(soft.d2[1], soft.d2[0]) - np.angle(d))
        error = (error + 180.0) % 360.0 - 180.0
        worst = max(worst, abs(error))
        compared += 1
    burst_symbols = 32 + 16 + 2 * cs.rows * cs.cols + 16
    assert compared >= 0.9 * burst_symbols
    print("rate %d: %d symbols, worst %.2f degrees" % (rate, compared, worst))
    assert worst <= BOUND_DEGREES
