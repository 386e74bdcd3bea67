import numpy as np

from ...fixed import chan
from .. import tables

MF_TAP = tables.mf_taps()
MF_SHIFT = 15
ANGLE_MASK = (1 << 22) - 1
CORDIC_SCALE = 19898       # round(2^15/1.64676)
M_FRAC = 2                 # fractional bits of m_k over the stored samples


def weights(mu):
    """Interpolation weights V0..V3 at mu/16, with the rotator's gain taken out."""
    w = (-2 * mu * (mu - 16) * (mu - 32) // 3, 2 * (mu + 16) * (mu - 16) * (mu - 32),
         -2 * (mu + 16) * mu * (mu - 32), 2 * (mu + 16) * mu * (mu - 16) // 3)
    return np.array([(v * CORDIC_SCALE + (1 << 14)) >> 15 for v in w], dtype=np.int64)


WEIGHTS = np.array([weights(mu) for mu in range(16)])


def read(bank, first, count):
    out = np.zeros((count, 2), dtype=np.int64)
    lo, hi = max(first, 0), min(first + count, bank.shape[0])
    if hi > lo:
        out[lo - first:hi - first] = bank[lo:hi]
    return out


def front_end(bank, cfg, pos, first, count, freq):
    """m_k of symbols first .. first + count − 1 of a burst whose symbol 0 peaks at pos.

    Returns ((count, 2) of m_k, rho), rho being the position of zero de-rotation phase.
    """
    mu = pos & 15
    base = pos >> 4
    n0 = base + 4 * first - 17
    n = n0 + np.arange(4 * count + 32, dtype=np.int64)
    x = read(bank, n0, n.size)

    phase = (freq * (16 * n - pos)) & ANGLE_MASK
    r = chan.mixer(4 * x, phase << 10)

    windows = np.lib.stride_tricks.sliding_window_view(r, MF_TAP.size, axis=0)
    y = (windows @ MF_TAP + (1 << (MF_SHIFT - 1))) >> MF_SHIFT    # y[j] is sample n0 + 16 + j

    k = np.arange(count)
    i_k = base + 4 * (first + k) - (n0 + 16)
    points = np.stack([y[i_k - 1], y[i_k], y[i_k + 1], y[i_k + 2]], axis=1)   # (count, 4, 2)
    m = np.einsum("j,kjr->kr", WEIGHTS[mu], points)
    return (m + (1 << 13)) >> 14, pos
