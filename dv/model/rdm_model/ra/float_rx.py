from dataclasses import dataclass, field

import numpy as np

from .. import tcm
from . import air

SPS = air.STORED_SPS
MF_SPAN = 4                  # symbols each side, one pulse table for DET, DEM and CAN
MF_HALF = SPS * MF_SPAN
MF_TAPS = air.pulse_at(np.arange(-MF_HALF, MF_HALF + 1) / SPS, MF_SPAN)
MF_PEAK = float(np.sum(MF_TAPS ** 2))    # matched-filter output of a unit symbol at its peak
TIMING_STEPS = 64            # per symbol
EARLY_LATE = 16              # early and late sampling offset in 1/64 symbol
ESTIMATE_SEGMENT = 8         # symbols, timing and offset re-estimation

DEFAULT_THRESHOLD = 0.70
DEFAULT_PASSES = 4
DEFAULT_SEGMENT = 7
DEFAULT_ITERATIONS = 2


@dataclass
class Settings:
    threshold: float = DEFAULT_THRESHOLD    # |corr| >= threshold * sum |products|
    max_passes: int = DEFAULT_PASSES        # I_MAX
    segment: int = DEFAULT_SEGMENT          # s, gain segments of 2^s payload symbols
    iterations: int = DEFAULT_ITERATIONS    # timing and offset re-estimation passes
    perfect: bool = False                   # cancel from the true channel of the draw
    sync_gain: bool = False                 # sync word in the gain track, segments of its own
    true_replica: str = ""                  # "own" or "twin", that replica alone from the draw
    twin_segment: int = None                # s of the twin's gain track, segment when None
    adjacent: bool = False                  # re-estimation from adjacent segment means only


@dataclass
class Candidate:
    slot: int
    position: int           # stored sample of the local peak's quarter-symbol position
    timing: float           # first symbol's peak, symbols from the frame start, 1/64 grid
    offset: float           # cycles per symbol
    strength: float         # |corr|
    ratio: float            # |corr| / sum |products|


@dataclass
class Estimate:
    timing: float
    offset: float
    gains: np.ndarray = field(repr=False)     # per burst symbol, stored-sample amplitude


@dataclass
class Delivered:
    payload: np.ndarray = field(repr=False)
    slot: int
    twin: int
    pass_number: int
    timing: float
    offset: float


@dataclass
class Cancellation:
    slot: int
    first: int
    wave: np.ndarray = field(repr=False)
    estimate: Estimate = None


@dataclass
class FrameResult:
    delivered: list = field(default_factory=list)
    cancellations: list = field(default_factory=list)
    candidates: int = 0
    decodes: int = 0
    crc_failures: int = 0
    header_failures: int = 0
    duplicates: int = 0
    passes: int = 0
    visits: int = 0
    unmatched: int = 0      # perfect mode, deliveries with no burst of the draw
    log: list = field(default_factory=list)     # (pass, candidate, outcome) of every decode


# FRAME ACCESS

def read(x, first, count):
    """count samples from `first`, zero outside the frame."""
    out = np.zeros(count, dtype=complex)
    lo, hi = max(first, 0), min(first + count, x.size)
    if hi > lo:
        out[lo - first:hi - first] = x[lo:hi]
    return out


def subtract(x, first, wave):
    lo, hi = max(first, 0), min(first + wave.size, x.size)
    if hi > lo:
        x[lo:hi] -= wave[lo - first:hi - first]


def matched(samples):
    """Matched filter on a run of samples, MF_HALF samples shorter at each end."""
    return np.convolve(samples, MF_TAPS, mode="valid")


def quantize_timing(t):
    return np.round(t * TIMING_STEPS) / TIMING_STEPS


def cubic(y, index, mu):
    """Cubic Lagrange interpolation between y[index] and y[index + 1]."""
    c_m1 = -mu * (mu - 1) * (mu - 2) / 6
    c_0 = (mu + 1) * (mu - 1) * (mu - 2) / 2
    c_1 = -(mu + 1) * mu * (mu - 2) / 2
    c_2 = (mu + 1) * mu * (mu - 1) / 6
    return c_m1 * y[index - 1] + c_0 * y[index] + c_1 * y[index + 1] + c_2 * y[index + 2]


# FRONT END

def front_end(x, timing, offset, count, shifts=(0,)):
    """Matched-filter outputs at timing + k + shift/64 for k < count, one row per shift.

    The samples are turned back by the offset, with zero phase at `timing`.
    """
    steps = int(round(timing * TIMING_STEPS))
    reach = max(abs(s) for s in shifts)
    lo = (steps - reach) // 16 - 2
    hi = (steps + TIMING_STEPS * (count - 1) + reach) // 16 + 3
    first = lo - MF_HALF
    n = np.arange(first, hi + MF_HALF)
    raw = read(x, first, n.size) * np.exp(-2j * np.pi * offset * (n / SPS - timing))
    y = matched(raw)                  # y[i] is sample lo + i
    rows = []
    for shift in shifts:
        position = steps + shift + TIMING_STEPS * np.arange(count)     # in 1/16 sample
        rows.append(cubic(y, position // 16 - lo, (position % 16) / 16.0))
    return np.array(rows)


def _early_late_gain():
    """Slope of Re(late - early) of a unit symbol against its timing error."""
    x = np.zeros(16 * SPS * 4, dtype=complex)
    centre = x.size // 2
    t = np.arange(x.size) / SPS - centre / SPS
    x[:] = air.pulse_at(t)
    step = 1.0 / TIMING_STEPS
    out = []
    for error in (-step, step):
        early, late = front_end(x, centre / SPS + error, 0.0, 1, (-EARLY_LATE, EARLY_LATE))
        out.append(np.real(late[0] - early[0]))
    return (out[1] - out[0]) / (2 * step)


EARLY_LATE_GAIN = _early_late_gain()


# DETECTOR

def detect(x, fmt, slot, threshold):
    """Up to two candidates of a slot, strongest first."""
    length = fmt.sync_length
    base = fmt.slot_start(slot)
    count = 8 * fmt.guard + 5          # positions -2 .. 8G+2, the outer four for the fine timing
    span = count + SPS * (length - 1)
    y = matched(read(x, base - 2 - MF_HALF, span + 2 * MF_HALF))

    index = np.arange(count)[:, None] + SPS * np.arange(length)[None, :]
    symbols = y[index]
    products = symbols[:, 1:] * np.conj(symbols[:, :-1])
    corr = products @ np.conj(air.sync_reference(fmt))
    total = np.sum(np.abs(products), axis=1)
    strength = np.abs(corr)

    above = strength >= threshold * total
    above &= total > 0
    above[:2] = above[-2:] = False
    if not above.any():
        return []
    best = int(np.argmax(np.where(above, strength, -1.0)))
    found = [best]
    away = above & (np.abs(np.arange(count) - best) >= SPS)
    if away.any():
        found.append(int(np.argmax(np.where(away, strength, -1.0))))

    # fine timing around the local peak next to each candidate
    candidates = []
    for j in found:
        centre = j
        if strength[j - 1] > strength[centre]:
            centre = j - 1
        if strength[j + 1] > strength[centre]:
            centre = j + 1
        before, peak, after = strength[centre - 1], strength[centre], strength[centre + 1]
        curve = before - 2 * peak + after
        fraction = 0.5 * (before - after) / curve if curve < 0 else 0.0
        fraction = float(np.clip(fraction, -0.5, 0.5))
        position = base + centre - 2
        timing = max(float(quantize_timing((position + fraction) / SPS)), 0.0)
        candidates.append(Candidate(slot, position, timing, float(np.angle(corr[j]) / (2 * np.pi)),
                                    float(strength[j]), float(strength[j] / total[j])))
    return candidates


# BURST DEMODULATOR AND DECODER

def demodulate(x, fmt, candidate):
    """Soft symbols of the payload in transmission order."""
    m = front_end(x, candidate.timing, candidate.offset, fmt.burst_length)[0]
    energy = np.mean(np.abs(m[:fmt.sync_length]) ** 2)
    d = m[1:] * np.conj(m[:-1])
    d = d[fmt.sync_length - 1:]
    return d / energy if energy > 0 else d


def decode(fmt, soft):
    coded = tcm.deinterleave(soft, fmt.rows, fmt.cols)
    bits, _ = tcm.viterbi_block(coded, fmt.rows, fmt.cols)
    return bits


# CANCELLER

def segment_gains(z, length, merge_tail=False):
    """Mean of z over segments of `length` symbols, the last one possibly short.

    With merge_tail a short remainder joins the last whole segment instead.
    Returns (gains, centres, counts), centres in symbols from z[0].
    """
    starts = np.arange(0, z.size, length)
    if merge_tail and starts.size > 1 and z.size - starts[-1] < length:
        starts = starts[:-1]
    counts = np.diff(np.append(starts, z.size))
    sums = np.add.reduceat(z, starts)
    return sums / counts, starts + (counts - 1) / 2.0, counts


def gain_track(z, length, first_symbol, count):
    """Segment gains interpolated linearly between centres, held beyond the end ones."""
    gains, centres, _ = segment_gains(z, length)
    k = np.arange(count)
    centres = centres + first_symbol
    return np.interp(k, centres, gains.real) + 1j * np.interp(k, centres, gains.imag)


def refine(x, fmt, timing, offset, a, settings):
    """Timing, offset and gain track of a decoded burst from its payload symbols.

    Each pass takes the means of the whole 8-symbol payload segments at the
    prompt, early and late instants. The early-late error is weighted by each
    segment's prompt mean. The offset step is the angle of the products of
    prompt means `lag` segments apart, with a lag of one segment in the first
    pass and afterwards the largest power of two up to half the segments. A
    timing step is limited to a quarter symbol.
    """
    payload = slice(fmt.sync_length, fmt.burst_length)
    count = fmt.burst_length
    segments = fmt.block_length // ESTIMATE_SEGMENT
    whole = segments * ESTIMATE_SEGMENT
    for iteration in range(settings.iterations):
        rows = front_end(x, timing, offset, count, (0, -EARLY_LATE, EARLY_LATE))
        prompt, early, late = [(row[payload] * np.conj(a[payload]))[:whole]
                               .reshape(segments, ESTIMATE_SEGMENT).mean(axis=1) for row in rows]

        # residual offset from the phase slope of the segment means
        lag = 1 if iteration == 0 else 1 << max(segments.bit_length() - 2, 0)
        step = np.angle(np.sum(prompt[lag:] * np.conj(prompt[:-lag]))) / (
            2 * np.pi * ESTIMATE_SEGMENT * lag)

        # early-late against the known symbols
        error = np.real(np.sum(np.conj(prompt) * (late - early)))
        power = np.sum(np.abs(prompt) ** 2)
        if power > 0:
            shift = np.clip(-error / (EARLY_LATE_GAIN * power), -0.25, 0.25)
            timing = float(quantize_timing(timing + shift))
        offset += step

    return Estimate(timing, offset, track_of(x, fmt, timing, offset, a, settings.segment,
                                            settings.sync_gain))


def refine_adjacent(x, fmt, timing, offset, a, settings):
    """As refine, but the second pass takes segments of 2^min(s, 5, log2(N) - 1)
    symbols and its offset step comes from adjacent segments."""
    payload = slice(fmt.sync_length, fmt.burst_length)
    count = fmt.burst_length
    size = fmt.block_length
    for exponent in (3, min(settings.segment, 5, int(np.floor(np.log2(size))) - 1)):
        length = 1 << exponent
        whole = (size // length) * length
        prompt, early, late = front_end(x, timing, offset, count, (0, -EARLY_LATE, EARLY_LATE))
        means = [(row[payload] * np.conj(a[payload]))[:whole].reshape(-1, length).mean(axis=1)
                 for row in (prompt, early, late)]
        error = np.real(np.sum(means[0] * np.conj(means[2] - means[1])))
        power = np.sum(np.abs(means[0]) ** 2)
        step = 0.0
        if power > 0:
            step = np.clip(-error / (EARLY_LATE_GAIN * power), -0.25, 0.25)
        slope = np.sum(means[0][1:] * np.conj(means[0][:-1]))
        timing = float(quantize_timing(timing + step))
        offset += np.angle(slope) / (2 * np.pi * length)
    return Estimate(timing, offset, track_of(x, fmt, timing, offset, a, settings.segment,
                                            settings.sync_gain))


def track_of(x, fmt, timing, offset, a, segment, sync_gain=False):
    """Gain track of every burst symbol at a known timing and offset.

    The track comes from payload segments and holds the first one's gain over
    the sync word. A remainder shorter than a segment joins the last whole
    segment, because a short segment's gain is too noisy. With sync_gain the
    sync word has segments of its own.
    """
    prompt = front_end(x, timing, offset, fmt.burst_length)[0]
    z = prompt * np.conj(a)
    length = 1 << segment
    gains, centres, _ = segment_gains(z[fmt.sync_length:], length, merge_tail=True)
    centres = centres + fmt.sync_length
    if sync_gain:
        sync_gains, sync_centres, _ = segment_gains(z[:fmt.sync_length], length)
        gains = np.concatenate([sync_gains, gains])
        centres = np.concatenate([sync_centres, centres])
    k = np.arange(fmt.burst_length)
    track = np.interp(k, centres, gains.real) + 1j * np.interp(k, centres, gains.imag)
    return track / MF_PEAK


def regenerate(fmt, estimate, a):
    """(first, wave) of a burst at 4 sps, pulse truncated to MF_SPAN, clipped to the frame."""
    timing = estimate.timing
    first = max(int(np.ceil(SPS * (timing - MF_SPAN))), 0)
    last = min(int(np.floor(SPS * (timing + a.size - 1 + MF_SPAN))), fmt.frame_samples - 1)
    if last < first:
        return first, np.zeros(0, dtype=complex)
    t = np.arange(first, last + 1) / SPS
    lag = t[:, None] - timing - np.arange(a.size)[None, :]
    wave = air.pulse_at(lag, MF_SPAN) @ (estimate.gains * a)
    return first, wave * np.exp(2j * np.pi * estimate.offset * (t - timing))


def touched_slots(fmt, first, last):
    """Slots that samples first..last (inclusive) reach, inside the frame."""
    first = max(first, 0)
    last = min(last, fmt.frame_samples - 1)
    if last < first:
        return range(0)
    size = SPS * fmt.slot_length
    return range(first // size, last // size + 1)


# RECEIVER

class Receiver:
    """Floating-point RA receiver of one frame.

    With settings.perfect, an accepted burst is cancelled by subtracting the
    noiseless replicas of the matching burst of `truth` (a StoredFrame), and
    with settings.true_replica only its own or only its twin replica.
    """

    def __init__(self, fmt, settings=None, truth=None):
        self.fmt = fmt
        self.settings = settings or Settings()
        self.truth = truth
        if (self.settings.perfect or self.settings.true_replica) and truth is None:
            raise ValueError("cancellation from the true channel needs the draw")

    def run(self, samples):
        fmt = self.fmt
        x = np.array(samples, dtype=complex)
        result = FrameResult()
        resolved = []
        dirty = np.ones(fmt.num_slots, dtype=bool)
        while dirty.any() and result.passes < self.settings.max_passes:
            result.passes += 1
            for slot in range(fmt.num_slots):
                if not dirty[slot]:
                    continue
                dirty[slot] = False
                result.visits += 1
                self._visit(x, slot, dirty, resolved, result)
        self.samples = x
        return result

    def _visit(self, x, slot, dirty, resolved, result):
        fmt = self.fmt
        candidates = detect(x, fmt, slot, self.settings.threshold)
        result.candidates += len(candidates)
        for candidate in candidates:
            soft = demodulate(x, fmt, candidate)
            bits = decode(fmt, soft)
            result.decodes += 1

            # acceptance
            if not air.crc_ok(bits):
                result.crc_failures += 1
                result.log.append((result.passes, candidate, "crc"))
                continue
            status, twin = air.check_header(air.parse_header(bits), fmt, slot)
            if status != air.HEADER_OK:
                result.header_failures += 1
                result.log.append((result.passes, candidate, "header"))
                continue
            if any(np.array_equal(bits, other) for other in resolved):
                result.duplicates += 1
                result.log.append((result.passes, candidate, "duplicate"))
                continue
            result.log.append((result.passes, candidate, "delivered"))
            resolved.append(bits)
            result.delivered.append(Delivered(bits, slot, twin, result.passes, candidate.timing,
                                              candidate.offset))

            if self.settings.perfect:
                self._cancel_true(x, bits, slot, dirty, result)
            else:
                self._cancel(x, bits, slot, twin, candidate, dirty, result)

    def _true_index(self, bits):
        for index, burst in enumerate(self.truth.draw.bursts):
            if np.array_equal(burst.payload, bits):
                return index
        return None

    def _cancel(self, x, bits, slot, twin, candidate, dirty, result):
        fmt = self.fmt
        settings = self.settings
        index = self._true_index(bits) if settings.true_replica else None
        _, a = air.burst_symbols(fmt, bits)
        method = refine_adjacent if settings.adjacent else refine
        estimate = method(x, fmt, candidate.timing, candidate.offset, a, settings)
        if index is not None and settings.true_replica == "own":
            self._subtract_true(x, index, slot, dirty, result)
        else:
            self._apply(x, slot, estimate, a, dirty, result)
        if twin is None:
            return
        if index is not None and settings.true_replica == "twin":
            self._subtract_true(x, index, twin, dirty, result)
            return
        timing = estimate.timing + (twin - slot) * fmt.slot_length
        segment = settings.segment if settings.twin_segment is None else settings.twin_segment
        gains = track_of(x, fmt, timing, estimate.offset, a, segment, settings.sync_gain)
        self._apply(x, twin, Estimate(timing, estimate.offset, gains), a, dirty, result)

    def _apply(self, x, slot, estimate, a, dirty, result):
        first, wave = regenerate(self.fmt, estimate, a)
        subtract(x, first, wave)
        for touched in touched_slots(self.fmt, first, first + wave.size - 1):
            dirty[touched] = True
        result.cancellations.append(Cancellation(slot, first, wave, estimate))

    def _subtract_true(self, x, index, slot, dirty, result):
        fmt = self.fmt
        burst = self.truth.draw.bursts[index]
        replica = burst.slots.index(slot)
        first, wave = self.truth.waves[index][replica]
        subtract(x, first, wave)
        start = burst.start(fmt, replica)
        for touched in touched_slots(fmt, int(np.ceil(SPS * (start - MF_SPAN))),
                                     int(np.floor(SPS * (start + burst.a.size - 1 + MF_SPAN)))):
            dirty[touched] = True
        result.cancellations.append(Cancellation(slot, first, wave))

    def _cancel_true(self, x, bits, slot, dirty, result):
        index = self._true_index(bits)
        if index is None:
            result.unmatched += 1
            return
        for replica_slot in self.truth.draw.bursts[index].slots:
            self._subtract_true(x, index, replica_slot, dirty, result)


def receive(fmt, samples, settings=None, truth=None):
    return Receiver(fmt, settings, truth).run(samples)
