from dataclasses import dataclass, field

import numpy as np
from scipy.signal import lfilter

from . import tcm, tx
from .coeffs import FIR_DECIM

CORDIC_GAIN = 1.6467602581210654
CIC_SHIFT = 14
COEF_FRAC = 17
RAD_K = 4
TW_K = 5
DOP_K = 6
LEVEL_K = 5
VOTE_SHIFT = 3
F_DELAY = 4
HISTORY = 32

END_NORMAL, END_NO_POSTAMBLE, END_LOST, END_TRUNCATED = range(4)


@dataclass
class BurstOut:
    cause: int
    bits: np.ndarray
    fade: np.ndarray          # per decoded symbol
    mismatch: np.ndarray      # per decoded symbol
    open_symbol: int          # symbol index that completed the sync word
    close_symbol: int = -1

    def words(self):
        return tcm.pack_words(self.bits)

    def status_word(self, channel, dropped=False):
        return (self.bits.size & 0xFFFF) | (channel << 16) | (self.cause << 22) | (int(dropped) << 24)

    def word_fade(self):
        return _per_word(self.fade, np.any)

    def word_quality(self):
        return np.minimum(_per_word(self.mismatch, np.sum), 7)


def _per_word(flags, reduce):
    flags = np.asarray(flags, dtype=np.int64)
    count = -(-flags.size // 16)
    padded = np.zeros(count * 16, dtype=np.int64)
    padded[:flags.size] = flags
    return reduce(padded.reshape(count, 16), axis=1).astype(np.int64)


@dataclass
class Trace:
    """Per-symbol values for comparison with the bit-exact model."""
    x_minus: list = field(default_factory=list)
    x_plus: list = field(default_factory=list)
    pos: list = field(default_factory=list)
    mode: list = field(default_factory=list)
    present: list = field(default_factory=list)
    phi: list = field(default_factory=list)
    soft: list = field(default_factory=list)
    stamp: list = field(default_factory=list)     # 4-sps sample that completed the symbol


# CHANNELIZER

def mix(samples, freq_word):
    """Mixer with exact rotation, including the CORDIC gain."""
    k = np.arange(samples.size, dtype=np.int64)
    phase = (k * (int(freq_word) & 0xFFFFFFFF)) & 0xFFFFFFFF
    return samples * CORDIC_GAIN * np.exp(-2j * np.pi * phase / 2.0 ** 32)


def cic(mixed):
    boxcar = np.ones(8)
    kernel = boxcar
    for _ in range(3):
        kernel = np.convolve(kernel, boxcar)
    full = np.convolve(mixed, kernel)[:mixed.size]
    return full[7::8] / 2.0 ** CIC_SHIFT


def fir(cic_out, taps, symbol_rate):
    decim = FIR_DECIM[symbol_rate]
    full = np.convolve(cic_out, np.asarray(taps, dtype=float))[:cic_out.size]
    return full[decim - 1::decim] / 2.0 ** COEF_FRAC


def channelize(samples, cfg):
    return fir(cic(mix(np.asarray(samples, dtype=complex), cfg.freq_word)),
               cfg.coefficients, cfg.symbol_rate)


# RADIOMETER

def radiometer(x, cfg):
    s = np.abs(x) ** 2
    p = lfilter([2.0 ** -RAD_K], [1.0, -(1 - 2.0 ** -RAD_K)], s)
    present = np.zeros(x.size, dtype=bool)
    state = False
    for n in range(x.size):
        if not state and p[n] > cfg.det_thr:
            state = True
        elif state and p[n] < cfg.fade_thr:
            state = False
        present[n] = state
    level = np.zeros(x.size, dtype=np.int64)
    big = p >= 1.0
    level[big] = np.minimum(np.floor(np.log2(p[big])), 31).astype(np.int64)
    return p, present, level


# TIMING

def farrow(a, b, c, d, mu):
    c1 = -2 * a - 3 * b + 6 * c - d
    c2 = 3 * a - 6 * b + 3 * c
    c3 = -a + 3 * b - 3 * c + d
    return (3072 * b + mu * (64 * c1 + mu * (8 * c2 + mu * c3))) / 2048.0


def correlate(history, pattern):
    """(C, A) of `pattern` ending at the newest entry of `history`."""
    length = len(pattern)
    window = history[-length:]
    rotation = np.exp(-0.5j * np.pi * np.asarray(pattern))
    c = np.sum(np.real(window * rotation))
    a = np.sum(np.abs(window.real) + np.abs(window.imag))
    return c, a


def symbol_centre(sample, symbol_rate):
    """Position in eighths of a 4-sps sample at which the channelizer output
    centres a pulse that peaks at input sample `sample`."""
    decim = FIR_DECIM[symbol_rate]
    return (sample - 8 * decim + 267) / decim


class Receiver:
    """Floating-point receiver of one channel under one set, from its restart.

    The optional arguments replace an estimate by the truth, to find where the
    loss is: doppler_hz the Doppler estimate, centres (first symbol centre in
    eighths of a 4-sps sample and symbol count of each burst) the timing loop
    inside bursts, and level (a radiometer value) the measured level.
    """

    def __init__(self, cfg, doppler_hz=None, centres=None, level=None):
        self.cfg = cfg
        self.doppler_hz = doppler_hz
        self.centres = centres
        self.level = level
        self.trace = Trace()
        self.bursts = []
        self.fade_onsets = 0

    # DECODER

    def _decode(self, half, tags):
        cfg = self.cfg
        coded = np.empty(cfg.rows * cfg.cols, dtype=complex)
        fade = np.empty(cfg.rows * cfg.cols, dtype=bool)
        for i in range(cfg.rows * cfg.cols):
            t = (i % cfg.rows) * cfg.cols + i // cfg.rows
            coded[t] = half[i]
            fade[t] = tags[i]
        bits, points = tcm.viterbi_block(coded, cfg.rows, cfg.cols, erased=fade)
        mismatch = points != tcm.hard_points(coded)
        keep = cfg.rows * cfg.cols - 2
        return bits, fade[:keep], mismatch[:keep]

    def run(self, samples):
        cfg = self.cfg
        x = channelize(samples, cfg)
        _, present, level = radiometer(x, cfg)
        self.samples = x
        self.present = present

        # The clear of W and P on a rise of present uses the mode of the last
        # emitted symbol, acquisition before the first.

        # timing state
        w = 0j
        power = 0.0
        pos = 32
        mode_track = False
        votes = 0
        n_size = cfg.n_track
        fade_count = 0
        last_symbol_present = False
        prev_present = False

        # detector state
        z_avg = 0j
        slow_level = 0.0
        y_prev = 0j
        det_prev_present = False

        # framer state
        history = np.zeros(HISTORY, dtype=complex)
        burst_state = []
        in_payload = False
        block_index = 0
        block_count = 0
        fade_run = 0
        last_present = False
        half = np.zeros(cfg.rows * cfg.cols, dtype=complex)
        tags = np.zeros(cfg.rows * cfg.cols, dtype=bool)
        current = None
        searched = 0
        length = cfg.rows * cfg.cols
        post_len = len(cfg.postamble)

        j = 0
        for n in range(x.size):
            # timing wave
            s = abs(x[n]) ** 2 / 4.0
            if present[n]:
                if not mode_track and not prev_present:
                    w = 0j
                    power = 0.0
                r = s * (1, -1j, -1, 1j)[n % 4]
                w += (r - w) / 2 ** TW_K
                power += (s - power) / 2 ** TW_K
            prev_present = present[n]

            if n != int(pos // 8) + 3:
                continue

            # symbol j: mode, interpolation
            last_track = mode_track
            mode_track = j >= F_DELAY and burst_state[j - F_DELAY]
            burst_fell = last_track and not mode_track
            k = int(pos // 8) - 1
            mu = pos % 8
            x_minus = farrow(x[k - 1], x[k], x[k + 1], x[k + 2], mu)
            x_plus = farrow(x[k + 1], x[k + 2], x[k + 3], x[k + 4], mu)
            sym_present = bool(present[n])
            sym_level = int(level[n])
            if self.level is not None:
                sym_level = int(np.floor(np.log2(self.level)))
            if not mode_track:
                slow_level = sym_level
            else:
                slow_level += (sym_level - slow_level) / 2 ** LEVEL_K
            self.trace.x_minus.append(x_minus)
            self.trace.x_plus.append(x_plus)
            self.trace.pos.append(pos)
            self.trace.mode.append(mode_track)
            self.trace.present.append(sym_present)
            self.trace.stamp.append(n)

            # phase detector and loop
            tau = pos % 32
            e = np.imag(w * np.exp(2j * np.pi * tau / 32))
            if abs(w.real) + abs(w.imag) < power / 2 ** VOTE_SHIFT or e == 0:
                vote = 0
            else:
                vote = 1 if e < 0 else -1
            if not mode_track:
                delta = vote * cfg.acq_step
                votes = 0
                n_size = cfg.n_track
                fade_count = 0
            else:
                votes += vote
                delta = 0
                if votes >= n_size:
                    delta, votes = 1, 0
                elif votes <= -n_size:
                    delta, votes = -1, 0
                if sym_present != last_symbol_present:
                    fade_count = 0
                if not sym_present or n_size > cfg.n_track:
                    fade_count += 1
                    if fade_count >= cfg.fade_step:
                        fade_count = 0
                        if not sym_present:
                            n_size = min(2 * n_size, cfg.n_max)
                        else:
                            n_size = max(n_size >> 1, cfg.n_track)
            last_symbol_present = sym_present
            pos += 32 + delta
            if self.centres:
                pos = self._true_centre(pos)

            # Doppler estimate, pseudo-matched filter, differential detection
            z = x_plus * np.conj(x_minus)
            if burst_fell:
                z_avg = 0j
            if sym_present:
                if not mode_track and not det_prev_present:
                    z_avg = 0j
                z_avg += (z - z_avg) / 2 ** DOP_K
            det_prev_present = sym_present
            phi = np.angle(z_avg) if z_avg != 0 else 0.0
            if self.doppler_hz is not None:
                phi = np.pi * self.doppler_hz / cfg.symbol_rate
            y = x_plus + x_minus * np.exp(1j * phi)
            d = y * np.conj(y_prev)
            y_prev = y
            d1 = d / 2.0 ** max(np.floor(slow_level + 0.5) - 1, 0)
            soft = d1 * np.exp(-2j * phi)
            self.trace.phi.append(phi)
            self.trace.soft.append(soft)

            # framer
            history = np.roll(history, -1)
            history[-1] = soft
            if not in_payload:
                searched += 1
                if (sym_present and searched >= len(cfg.sync)
                        and self._detected(history, cfg.sync, cfg.sync_thr)):
                    in_payload = True
                    block_index = 0
                    block_count = 0
                    fade_run = 0
                    current = BurstOut(END_NORMAL, [], [], [], j)
            else:
                closed = False
                if sym_present:
                    fade_run = 0
                else:
                    if last_present:
                        self.fade_onsets += 1
                    fade_run += 1
                if fade_run > cfg.fade_limit:
                    closed = self._close(current, END_LOST, j)
                elif (block_count >= 1 and post_len - 1 <= block_index <= post_len - 1 + cfg.post_win
                      and self._detected(history, cfg.postamble, cfg.post_thr)):
                    closed = self._close(current, END_NORMAL, j)
                elif block_count == cfg.max_blocks and block_index == post_len - 1 + cfg.post_win:
                    closed = self._close(current, END_NO_POSTAMBLE, j)
                if closed:
                    in_payload = False
                    searched = 0
                else:
                    half[block_index] = soft
                    tags[block_index] = not sym_present
                    if block_index == length - 1:
                        bits, fade, mismatch = self._decode(half, tags)
                        current.bits.append(bits)
                        current.fade.append(fade)
                        current.mismatch.append(mismatch)
                        block_count += 1
                        block_index = 0
                    else:
                        block_index += 1
            burst_state.append(in_payload)
            last_present = sym_present
            j += 1

        if in_payload:
            self._close(current, END_TRUNCATED, j)
        return self.bursts

    def _true_centre(self, pos):
        for first, count in self.centres:
            if first - 4 * 32 <= pos <= first + (count + 4) * 32:
                return first + 32 * round((pos - first) / 32)
        return pos

    @staticmethod
    def _detected(history, pattern, threshold):
        c, a = correlate(history, pattern)
        return c > 0 and 16 * c >= threshold * a and a >= 8 * len(pattern)

    def _close(self, burst, cause, symbol):
        burst.cause = cause
        burst.close_symbol = symbol
        for name in ("bits", "fade", "mismatch"):
            parts = getattr(burst, name)
            setattr(burst, name, np.concatenate(parts) if parts else np.zeros(0, dtype=np.int64))
        self.bursts.append(burst)
        return True


def receive(samples, cfg, doppler_hz=None, centres=None, level=None):
    rx = Receiver(cfg, doppler_hz, centres, level)
    rx.run(samples)
    return rx
