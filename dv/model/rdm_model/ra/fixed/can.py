from dataclasses import dataclass, field

import numpy as np

from ... import tcm
from ...fixed.arith import ATAN, CORDIC_ITER, rnd, sat, wrap
from .. import tables
from . import front

SQRT_HALF = 23170          # round(2^15/sqrt(2))
TIMING_GAIN = 7404         # round(2^8·64/2.21284)
TIMING_STEP_MAX = 16
EARLY_LATE = 16            # 1/64 symbol
ESTIMATE_LOG2 = 3          # 8-symbol segments in both iterations
ANGLE_BITS = 22
VECTOR_BITS = 20
CORDIC_SCALE = 19898       # round(2^15/K_cordic)
GAIN_FRAC = 4
FREQ_W = 16
STORE_W = 12
HALF_SPAN = 256            # four symbols in 1/64 symbol
PULSE = tables.pulse_table()


# BURST SYMBOLS

def burst_phases(cfg, bits):
    """(m_k, a_k) of the whole burst from the decoded payload bits."""
    coded = tcm.encode_block(np.asarray(bits, dtype=np.uint8), cfg.rows, cfg.cols)
    sync = [(cfg.sync >> (2 * k)) & 3 for k in range(cfg.sync_len)]
    m = np.concatenate([2 * np.array(sync, dtype=np.int64),
                        tcm.interleave(coded, cfg.rows, cfg.cols)])
    return m, np.mod(np.cumsum(m), 8)


def rot(x, y, a):
    """Turn (x, y) by a·45 degrees counter-clockwise, on ints or int64 arrays."""
    a = np.asarray(a, dtype=np.int64)
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    odd = (a & 1) == 1
    x, y = (np.where(odd, rnd_np((x - y) * SQRT_HALF, 15), x),
            np.where(odd, rnd_np((x + y) * SQRT_HALF, 15), y))
    quarter = (a >> 1) & 3
    turned_x = np.select([quarter == 0, quarter == 1, quarter == 2], [x, -y, -x], y)
    turned_y = np.select([quarter == 0, quarter == 1, quarter == 2], [y, x, -y], -x)
    return turned_x, turned_y


def rnd_np(value, shift):
    return (np.asarray(value, dtype=np.int64) + (1 << (shift - 1))) >> shift


# SEGMENTS

def derotated(m, a):
    """z_k = rot(m_k, -a_k) of payload symbols; m is (N, 2), a their phase indices."""
    return np.stack(rot(m[:, 0], m[:, 1], np.mod(8 - a, 8)), axis=1)


def segment_sums(z, length_log2, count):
    """S_j of the first `count` segments of 2^l symbols (the last one may be short)."""
    size = 1 << length_log2
    return np.array([z[j * size:(j + 1) * size].sum(axis=0) for j in range(count)],
                    dtype=np.int64).reshape(-1, 2)


def gain_segments(n, length_log2):
    """Lengths of the gain segments of n payload symbols, the last one taking the remainder."""
    size = 1 << length_log2
    count = max(1, n >> length_log2)
    return np.array([size] * (count - 1) + [n - (count - 1) * size], dtype=np.int64)


def vector_angle22(re, im):
    """Angle of (re, im) at 2^-22 turn, signed, by the vectoring CORDIC."""
    if re == 0 and im == 0:
        return 0
    largest = max(abs(re), abs(im))
    shift = max(0, largest.bit_length() - VECTOR_BITS)
    x, y = re >> shift, im >> shift
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << 21
    x, y = 4 * x, 4 * y
    for i in range(CORDIC_ITER):
        if y < 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
    return wrap(z, ANGLE_BITS)


def timing_step(err, power):
    if power == 0:
        return 0
    q = min(TIMING_STEP_MAX, (2 * abs(err) * TIMING_GAIN + 256 * power) // (512 * power))
    return q if err >= 0 else -q


# RE-ESTIMATION

@dataclass
class Estimate:
    pos: int
    freq: int


def segment_means(bank, cfg, pos, freq, a_payload, length_log2, count):
    m, _ = front.front_end(bank, cfg, pos + 64 * cfg.sync_len, 0, cfg.rows * cfg.cols, freq)
    sums = segment_sums(derotated(m, a_payload), length_log2, count)
    return rnd_np(sums, length_log2)


def slope_lag_log2(count):
    """log2 of the second iteration's slope lag, the largest power of two up to J/2."""
    return count.bit_length() - 2


def offset_step(means, lag_log2):
    """df in 2^-16 cycle a symbol from the phase slope of segment means 2^lag_log2 apart."""
    lag = 1 << lag_log2
    slope_re = slope_im = 0
    for j in range(lag, len(means)):
        re0, im0 = int(means[j - lag, 0]), int(means[j - lag, 1])
        re1, im1 = int(means[j, 0]), int(means[j, 1])
        slope_re += re1 * re0 + im1 * im0
        slope_im += im1 * re0 - re1 * im0
    return rnd(vector_angle22(slope_re, slope_im), 6 + ESTIMATE_LOG2 + lag_log2)


def refine(bank, cfg, cand, a):
    """Timing and offset of the own copy after the two iterations."""
    n = cfg.rows * cfg.cols
    frame = 4 * cfg.num_slots * cfg.slot_len
    a_payload = a[cfg.sync_len:]
    count = int(n) >> ESTIMATE_LOG2
    pos, freq = int(cand.pos), int(cand.freq)

    for lag_log2 in (0, slope_lag_log2(count)):
        prompt = segment_means(bank, cfg, pos, freq, a_payload, ESTIMATE_LOG2, count)
        early = segment_means(bank, cfg, pos - EARLY_LATE, freq, a_payload, ESTIMATE_LOG2, count)
        late = segment_means(bank, cfg, pos + EARLY_LATE, freq, a_payload, ESTIMATE_LOG2, count)
        diff = late - early
        err = int(np.sum(prompt[:, 0] * diff[:, 0] + prompt[:, 1] * diff[:, 1]))
        power = int(np.sum(prompt[:, 0] ** 2 + prompt[:, 1] ** 2))
        dt = timing_step(err, power)

        df = offset_step(prompt, lag_log2)

        pos = min(max(pos + dt, 0), 16 * frame - 1)
        freq = sat(freq + df, FREQ_W)
    return Estimate(pos, freq)


# GAIN TRACK

def recip(d):
    return 65536 // d


def gain_track(bank, cfg, pos, freq, a):
    """(c_k of every burst symbol as (K, 2), rho of the gain pass)."""
    n = cfg.rows * cfg.cols
    sync_len = cfg.sync_len
    size = 1 << cfg.seg
    lengths = gain_segments(n, cfg.seg)
    count = lengths.size
    m, n_ref = front.front_end(bank, cfg, pos + 64 * sync_len, 0, n, freq)
    z = derotated(m, a[sync_len:])
    sums = np.array([z[j * size:j * size + lengths[j]].sum(axis=0) for j in range(count)],
                    dtype=np.int64).reshape(-1, 2)
    gains = rnd_np(sums * np.array([recip(int(x)) for x in lengths])[:, None], 12)
    centres = 2 * np.arange(count) * size + lengths - 1

    track = np.zeros((len(a), 2), dtype=np.int64)
    for k in range(len(a)):
        u = 2 * (k - sync_len)
        if count == 1 or u <= centres[0]:
            track[k] = gains[0]
        elif u >= centres[-1]:
            track[k] = gains[-1]
        else:
            j = int(np.flatnonzero(centres <= u)[-1])
            w = (u - int(centres[j])) * recip(int(centres[j + 1] - centres[j]))
            track[k] = gains[j] + rnd_np((gains[j + 1] - gains[j]) * w, 16)
    weights = np.stack(rot(track[:, 0], track[:, 1], a), axis=1)
    return weights, n_ref


# REGENERATION

def span(cfg, pos, symbols):
    frame = 4 * cfg.num_slots * cfg.slot_len
    low = max(0, (pos - HALF_SPAN + 15) >> 4)
    high = min(frame - 1, (pos + 64 * (symbols - 1) + HALF_SPAN) >> 4)
    return low, high


def rotate_sample(x0, y0, phi):
    quadrant = ((phi + (1 << 19)) >> 20) & 3
    z = wrap(phi - quadrant * (1 << 20), ANGLE_BITS)
    x, y = rot(x0, y0, 2 * quadrant)
    x, y = 4 * int(x), 4 * int(y)
    for i in range(CORDIC_ITER):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
    shift = 21 + front.M_FRAC
    return rnd(x * CORDIC_SCALE, shift), rnd(y * CORDIC_SCALE, shift)


def subtract(bank, cfg, pos, freq, weights, n_ref):
    """Regenerate one copy and subtract it in place; returns (low, high, saturations)."""
    symbols = weights.shape[0]
    low, high = span(cfg, pos, symbols)
    rho = n_ref
    limit = (1 << (STORE_W - 1)) - 1
    saturations = 0
    for n in range(low, high + 1):
        index = 16 * n - pos - 64 * np.arange(symbols) + HALF_SPAN
        inside = (index >= 0) & (index <= 2 * HALF_SPAN)
        taps = PULSE[index[inside]]
        v_re = int(np.dot(weights[inside, 0], taps))
        v_im = int(np.dot(weights[inside, 1], taps))
        phi = (freq * (16 * n - rho)) % (1 << ANGLE_BITS)
        wi, wq = rotate_sample(rnd(v_re, 15), rnd(v_im, 15), phi)
        new_i = int(bank[n, 0]) - wi
        new_q = int(bank[n, 1]) - wq
        if not (-limit - 1 <= new_i <= limit and -limit - 1 <= new_q <= limit):
            saturations += 1
        bank[n, 0] = sat(new_i, STORE_W)
        bank[n, 1] = sat(new_q, STORE_W)
    return low, high, saturations


# COMMAND

@dataclass
class Outcome:
    refined: Estimate
    touched: list = field(default_factory=list)       # (slot, touch_prev, touch_next)
    replicas: int = 0
    saturations: int = 0
    spans: list = field(default_factory=list)          # (slot, low, high, pos)


def cancel(bank, cfg, slot, twin, cand, bits):
    """Cancel an accepted burst on its own slot and on its twin's, in place in bank."""
    _, a = burst_phases(cfg, bits)
    frame = 4 * cfg.num_slots * cfg.slot_len
    slot_samples = 4 * cfg.slot_len
    estimate = refine(bank, cfg, cand, a)
    outcome = Outcome(estimate)

    copies = [(slot, estimate.pos)]
    if twin is not None:
        copies.append((twin, min(max(estimate.pos + 64 * cfg.slot_len * (twin - slot), 0),
                                 16 * frame - 1)))
    for copy_slot, pos in copies:
        weights, n_ref = gain_track(bank, cfg, pos, estimate.freq, a)
        low, high, saturations = subtract(bank, cfg, pos, estimate.freq, weights, n_ref)
        outcome.replicas += 1
        outcome.saturations += saturations
        outcome.spans.append((copy_slot, low, high, pos))
        outcome.touched.append((copy_slot, low < slot_samples * copy_slot,
                                high >= slot_samples * (copy_slot + 1)))
    return outcome
