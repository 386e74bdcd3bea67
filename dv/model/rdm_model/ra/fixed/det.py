import numpy as np

from ...fixed.arith import ATAN, CORDIC_ITER, wrap
from .. import tables
from .config import Candidate

MF_TAP = tables.mf_taps()
MF_SHIFT = 13
PRODUCT_SHIFT = 8
FRACTION_STEPS = 8
CAND_MAX = 2


def mag(a, b):
    a, b = np.abs(a), np.abs(b)
    return np.maximum(a, b) + ((3 * np.minimum(a, b)) >> 3)


def read(bank, first, count):
    """count stored samples from `first` as (count, 2), zero outside the frame."""
    out = np.zeros((count, 2), dtype=np.int64)
    lo, hi = max(first, 0), min(first + count, bank.shape[0])
    if hi > lo:
        out[lo - first:hi - first] = bank[lo:hi]
    return out


def matched(x):
    """Matched filter of a run of samples, 32 shorter, per rail with rounding."""
    windows = np.lib.stride_tricks.sliding_window_view(x, MF_TAP.size, axis=0)
    acc = windows @ MF_TAP                    # (U, 2)
    return (acc + (1 << (MF_SHIFT - 1))) >> MF_SHIFT


def rot_quarter(re, im, q):
    """z·(-j)^q."""
    return ((re, im), (im, -re), (-re, -im), (-im, re))[q]


def angle_freq(re, im):
    """Offset of a correlation, angle by the vectoring CORDIC, in 2^-16 cycle a symbol."""
    x, y, z = int(re), int(im), 0
    if x < 0:
        x, y, z = -x, -y, 1 << 21
    for i in range(CORDIC_ITER):
        if y < 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
    return wrap((z + 32) >> 6, 16)


def metric(f, t):
    if f >= t:
        return 0xFFFF
    remainder, quotient = f, 0
    for _ in range(16):
        remainder <<= 1
        quotient <<= 1
        if remainder >= t:
            remainder -= t
            quotient |= 1
    return quotient


def fraction(strength, p):
    a, m, c = int(strength[p - 1]), int(strength[p]), int(strength[p + 1])
    den = 2 * m - a - c
    if den <= 0:
        return 0
    num = abs(c - a)
    k = sum(1 for n in range(1, FRACTION_STEPS + 1) if 16 * num >= (2 * n - 1) * den)
    return -k if c < a else k


def correlate(bank, cfg, slot):
    """(C, T, F) of every position of a slot's window; C is (P, 2)."""
    guard, length = cfg.guard, cfg.sync_len
    base = 4 * cfg.slot_len * slot
    count = 8 * guard + 4 * length + 33
    y = matched(read(bank, base - 18, count))
    d_re = (y[4:, 0] * y[:-4, 0] + y[4:, 1] * y[:-4, 1]) >> PRODUCT_SHIFT
    d_im = (y[4:, 1] * y[:-4, 0] - y[4:, 0] * y[:-4, 1]) >> PRODUCT_SHIFT
    magnitude = mag(d_re, d_im)
    positions = 8 * guard + 5
    sync = cfg.sync_values()
    corr = np.zeros((positions, 2), dtype=np.int64)
    total = np.zeros(positions, dtype=np.int64)
    for i in range(1, length):
        u = np.arange(positions) + 4 * i - 4          # d index u - 4 holds d_u
        re, im = rot_quarter(d_re[u], d_im[u], sync[i])
        corr[:, 0] += re
        corr[:, 1] += im
        total += magnitude[u]
    return corr, total, mag(corr[:, 0], corr[:, 1])


def detect(bank, cfg, slot):
    """Candidates of one slot visit, strongest first (at most two)."""
    corr, total, strength = correlate(bank, cfg, slot)
    positions = strength.size
    j = np.arange(positions)
    eligible = (j >= 2) & (j <= positions - 3) & (total > 0) & (256 * strength >= cfg.det_thr * total)
    if not eligible.any():
        return []
    chosen = [int(np.argmax(np.where(eligible, strength, -1)))]
    away = eligible & (np.abs(j - chosen[0]) >= 4)
    if away.any():
        chosen.append(int(np.argmax(np.where(away, strength, -1))))

    base = 4 * cfg.slot_len * slot
    candidates = []
    for position in chosen:
        p = position
        if strength[position - 1] > strength[p]:
            p = position - 1
        if strength[position + 1] > strength[p]:
            p = position + 1
        pos = max(0, 16 * (base + p - 2) + fraction(strength, p))
        candidates.append(Candidate(metric(int(strength[position]), int(total[position])),
                                    angle_freq(corr[position, 0], corr[position, 1]), pos))
    return candidates
