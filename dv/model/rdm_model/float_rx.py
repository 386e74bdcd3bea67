from dataclasses import dataclass, field

import numpy as np
from scipy.signal import lfilter

from . import tcm, tx
from .coeffs import FIR_DECIM, TAPS_PER_DECIM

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
    taps = np.asarray(taps, dtype=float)[:TAPS_PER_DECIM * decim]
    full = np.convolve(cic_out, taps)[:cic_out.size]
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


PASS_1 = "pass 1"
COHERENT = "coherent"


def second_pass_name(span, sent=False):
    return "pass 2 L=%d" % span + (" sent points" if sent else "")


def redetect(prime, points, tags, span):
    """Second-pass soft symbols of one block, in transmission order.

    prime holds y' and points pass 1's decoded points m. Returns (u, valid),
    where u_i = e^(j*pi*m_i/4)*F_i*conj(P_i)/(nF*nP) and valid is false where
    F_i or P_i has no usable symbol.
    """
    length = prime.size
    usable = ~np.asarray(tags, dtype=bool)
    theta = np.cumsum(points) % 8
    z = np.where(usable, prime * np.exp(-0.25j * np.pi * theta), 0)
    sums = np.concatenate([[0], np.cumsum(z)])
    counts = np.concatenate([[0], np.cumsum(usable)])
    index = np.arange(length)
    late_end = np.minimum(index + span + 1, length)
    early_start = np.maximum(index - 1 - span, 0)
    late = sums[late_end] - sums[index]
    early = sums[index] - sums[early_start]
    late_count = counts[late_end] - counts[index]
    early_count = counts[index] - counts[early_start]
    valid = (late_count > 0) & (early_count > 0)
    weight = np.where(valid, 1.0 / np.maximum(late_count * early_count, 1), 0.0)
    u = np.exp(0.25j * np.pi * np.asarray(points)) * late * np.conj(early) * weight
    return u, valid


class Receiver:
    """Floating-point receiver of one channel under one set, from its restart.

    The optional arguments replace an estimate by the truth, to find where the
    loss is: doppler_hz the Doppler estimate, centres (first symbol centre in
    eighths of a 4-sps sample and symbol count of each burst) the timing loop
    inside bursts, and level (a radiometer value) the measured level.

    Each block is also decoded by the second pass for every span in
    second_pass, and with coherent soft symbols when reference is given
    (noise-free input samples, and the first symbol centre and differential
    symbols of each burst). With both, the second pass is also run from the
    sent points in place of pass 1's decisions. These decodings share the
    framing of pass 1 and go to decoded[name]. bursts is the pass-1 output.
    """

    def __init__(self, cfg, doppler_hz=None, centres=None, level=None, second_pass=(),
                 reference=None):
        self.cfg = cfg
        self.doppler_hz = doppler_hz
        self.centres = centres
        self.level = level
        self.second_pass = tuple(second_pass)
        self.reference = reference
        self.trace = Trace()
        self.decoded = {PASS_1: []}
        for span in self.second_pass:
            self.decoded[second_pass_name(span)] = []
        if reference is not None:
            self.decoded[COHERENT] = []
            for span in self.second_pass:
                self.decoded[second_pass_name(span, sent=True)] = []
        self.bursts = self.decoded[PASS_1]
        self.fade_onsets = 0

    # DECODER

    def _decode(self, half, tags, prime, coherent, sent):
        cfg = self.cfg
        length = cfg.rows * cfg.cols
        order = np.array([(i % cfg.rows) * cfg.cols + i // cfg.rows for i in range(length)])
        fade = np.empty(length, dtype=bool)
        fade[order] = tags
        keep = length - 2

        def decode(soft):
            coded = np.empty(length, dtype=complex)
            coded[order] = soft
            bits, points = tcm.viterbi_block(coded, cfg.rows, cfg.cols, erased=fade)
            mismatch = points != tcm.hard_points(coded)
            return (bits, fade[:keep], mismatch[:keep]), points[order]

        first, points = decode(half)
        result = {PASS_1: first}
        for span in self.second_pass:
            u, valid = redetect(prime, points, tags, span)
            result[second_pass_name(span)] = decode(np.where(valid, u, half))[0]
        if self.reference is not None:
            result[COHERENT] = decode(coherent)[0]
            for span in self.second_pass:
                u, valid = redetect(prime, sent, tags, span)
                result[second_pass_name(span, sent=True)] = decode(np.where(valid, u, half))[0]
        return result

    def _true_symbol(self, pos):
        """Differential symbol sent at a symbol centre, or None outside every burst."""
        for first, differential in self.reference[1]:
            k = int(round((pos - first) / 32))
            if 0 <= k < differential.size:
                return int(differential[k])
        return None

    def run(self, samples):
        cfg = self.cfg
        x = channelize(samples, cfg)
        x_clean = channelize(self.reference[0], cfg) if self.reference is not None else None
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
        psi = 0.0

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
        prime = np.zeros(cfg.rows * cfg.cols, dtype=complex)
        coherent = np.zeros(cfg.rows * cfg.cols, dtype=complex)
        sent_points = np.zeros(cfg.rows * cfg.cols, dtype=np.int64)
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
            symbol_pos = pos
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
            shift = max(np.floor(slow_level + 0.5) - 1, 0)
            d1 = d / 2.0 ** shift
            soft = d1 * np.exp(-2j * phi)

            # second-pass input and coherent reference
            psi -= 2 * phi
            y_prime = y * np.exp(1j * psi) / 2.0 ** (shift / 2)
            coherent_soft = soft
            sent = None
            if x_clean is not None:
                sent = self._true_symbol(symbol_pos)
                if sent is not None:
                    y_clean = (farrow(x_clean[k + 1], x_clean[k + 2], x_clean[k + 3], x_clean[k + 4], mu)
                               + farrow(x_clean[k - 1], x_clean[k], x_clean[k + 1], x_clean[k + 2], mu)
                               * np.exp(1j * phi))
                    coherent_soft = (y * np.conj(y_clean) * np.exp(0.25j * np.pi * sent)
                                     / 2.0 ** shift)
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
                    current = {name: BurstOut(END_NORMAL, [], [], [], j) for name in self.decoded}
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
                    prime[block_index] = y_prime
                    coherent[block_index] = coherent_soft
                    sent_points[block_index] = 0 if sent is None else sent
                    if block_index == length - 1:
                        decoded = self._decode(half, tags, prime, coherent, sent_points)
                        for name, (bits, fade, mismatch) in decoded.items():
                            current[name].bits.append(bits)
                            current[name].fade.append(fade)
                            current[name].mismatch.append(mismatch)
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

    def _close(self, bursts, cause, symbol):
        for name, burst in bursts.items():
            burst.cause = cause
            burst.close_symbol = symbol
            for part in ("bits", "fade", "mismatch"):
                pieces = getattr(burst, part)
                setattr(burst, part, np.concatenate(pieces) if pieces else np.zeros(0, dtype=np.int64))
            self.decoded[name].append(burst)
        return True


def receive(samples, cfg, doppler_hz=None, centres=None, level=None, second_pass=(),
            reference=None):
    rx = Receiver(cfg, doppler_hz, centres, level, second_pass, reference)
    rx.run(samples)
    return rx
