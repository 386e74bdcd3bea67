import numpy as np

from ...fixed.arith import rnd, sat, sym
from . import front

ENERGY_SYMBOLS = 16
ENERGY_SHIFT = 9
D1_W = 13
SOFT_BITS = 6
SOFT_MAX = 63


def soft_symbols(m, length):
    """Soft (I, Q) of payload symbols L .. K − 1 from the front end's m_k, in sending order."""
    m = [(int(i), int(q)) for i, q in m]
    energy = sum(i * i + q * q for i, q in m[:ENERGY_SYMBOLS])
    shift = max(energy.bit_length() - ENERGY_SHIFT, 0)
    soft = []
    for k in range(length, len(m)):
        (mi, mq), (pi, pq) = m[k], m[k - 1]
        d1i = sat(rnd(mi * pi + mq * pq, shift), D1_W)
        d1q = sat(rnd(mq * pi - mi * pq, shift), D1_W)
        limit = max(max(abs(d1i), abs(d1q)).bit_length() - SOFT_BITS, 0)
        soft.append((sym(rnd(d1i, limit), SOFT_MAX), sym(rnd(d1q, limit), SOFT_MAX)))
    return soft


def demodulate(bank, cfg, cand):
    """Decoder cells (I, Q, fade) of a candidate's block, in the decoder's row order."""
    length = cfg.sync_len
    m, _ = front.front_end(bank, cfg, cand.pos, 0, length + cfg.block_length, cand.freq)
    soft = soft_symbols(m, length)
    rows, cols = cfg.rows, cfg.cols
    return [soft[c * rows + r] + (0,) for r in range(rows) for c in range(cols)]
