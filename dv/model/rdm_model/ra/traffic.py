from dataclasses import dataclass, field

import numpy as np

from .. import channel, tx
from . import air

GAIN_MARGIN = 4 * 2 * tx.PULSE_SPAN      # stored samples of fading gain beyond each frame end
MAX_OFFSET = 0.125                       # cycles per symbol


@dataclass
class TerminalBurst:
    """One terminal's burst in a frame, with every replica it sends.

    offset is the carrier offset in cycles per symbol, phases the carrier phase
    of each replica at its first symbol's peak. gain, when the terminal fades,
    is its complex gain at the stored rate over the whole frame, GAIN_MARGIN
    samples either side included, so that both replicas see one process.
    """
    payload: np.ndarray
    m: np.ndarray
    a: np.ndarray
    slots: tuple
    delta: float
    offset: float
    power_db: float = 0.0
    phases: tuple = ()
    gain: np.ndarray = field(default=None, repr=False)

    def start(self, fmt, replica):
        return fmt.burst_start(self.slots[replica], self.delta)

    def gain_at(self, t):
        """Fading gain at t symbols from the frame start (1 without fading)."""
        t = np.asarray(t, dtype=float)
        if self.gain is None:
            return np.ones(t.shape, dtype=complex)
        index = air.STORED_SPS * t + GAIN_MARGIN
        grid = np.arange(self.gain.size)
        return np.interp(index, grid, self.gain.real) + 1j * np.interp(index, grid, self.gain.imag)


@dataclass
class FrameDraw:
    fmt: air.FrameFormat
    bursts: list
    fading: bool = False


def terminal_gain(fmt, rng):
    conditions = channel.Fading(fmt.symbol_rate)
    count = fmt.frame_samples + 2 * GAIN_MARGIN
    rate = air.STORED_SPS * fmt.symbol_rate
    gain, _ = channel.fading_parts(count, conditions, rng, sample_rate=rate)
    return gain


def make_burst(fmt, rng, slots, delta=None, offset=None, power_db=0.0, phases=None, fading=False,
               payload=None):
    """A terminal's burst in the given slots, drawing every parameter left as None."""
    slots = tuple(sorted(int(s) for s in slots))
    if payload is None:
        payload = air.random_payload(fmt, rng, slots)
    m, a = air.burst_symbols(fmt, payload)
    if delta is None:
        delta = rng.uniform(-fmt.guard, fmt.guard)
    if offset is None:
        offset = rng.uniform(-MAX_OFFSET, MAX_OFFSET)
    if phases is None:
        phases = tuple(rng.uniform(-np.pi, np.pi, len(slots)))
    gain = terminal_gain(fmt, rng) if fading else None
    return TerminalBurst(np.asarray(payload, dtype=np.uint8), m, a, slots, float(delta),
                         float(offset), float(power_db), tuple(phases), gain)


def draw_frame(fmt, rng, load, fading=False, power_range_db=(0.0, 0.0)):
    """Poisson traffic of `load` bursts a slot on average, fmt.replicas replicas each.

    The replica slots of a burst are drawn uniformly without replacement, and
    each burst's power uniformly in dB over power_range_db.
    """
    count = rng.poisson(load * fmt.num_slots)
    bursts = []
    for _ in range(count):
        slots = rng.choice(fmt.num_slots, fmt.replicas, replace=False)
        power = rng.uniform(*power_range_db) if power_range_db[1] > power_range_db[0] \
            else power_range_db[0]
        bursts.append(make_burst(fmt, rng, slots, power_db=power, fading=fading))
    return FrameDraw(fmt, bursts, fading)


# STORED DOMAIN

@dataclass
class StoredFrame:
    """The frame as the bank holds it, before the storage shift.

    Noise is white at 4 sps with unit power, so N0 = 1 and a burst's Es/N0 is
    its amplitude squared. waves[i][r] is (first sample, noiseless waveform)
    of replica r of burst i, clipped to the frame.
    """
    draw: FrameDraw
    samples: np.ndarray = field(repr=False)
    clean: np.ndarray = field(repr=False)
    amplitudes: list
    waves: list = field(repr=False)


def replica_wave(fmt, burst, replica, amplitude):
    """(first, wave) of one replica at 4 sps, pulse to PULSE_SPAN, clipped to the frame."""
    t0 = burst.start(fmt, replica)
    sps = air.STORED_SPS
    first = max(int(np.ceil(sps * (t0 - tx.PULSE_SPAN))), 0)
    last = min(int(np.floor(sps * (t0 + burst.a.size - 1 + tx.PULSE_SPAN))), fmt.frame_samples - 1)
    if last < first:
        return first, np.zeros(0, dtype=complex)
    t = np.arange(first, last + 1) / sps
    lag = t[:, None] - t0 - np.arange(burst.a.size)[None, :]
    wave = air.pulse_at(lag) @ burst.a
    rotation = np.exp(1j * (2 * np.pi * burst.offset * (t - t0) + burst.phases[replica]))
    return first, amplitude * burst.gain_at(t) * rotation * wave


def es_n0_of(esn0_db, ebn0_db):
    if (esn0_db is None) == (ebn0_db is None):
        raise ValueError("give exactly one of Es/N0 and Eb/N0")
    return esn0_db if esn0_db is not None else ebn0_db + 10 * np.log10(2)


def synthesize_stored(draw, rng, esn0_db=None, ebn0_db=None, reference="mean", noise=True):
    """Stored-domain frame of a draw.

    The given Es/N0 (or Eb/N0 = Es/N0 - 3.01 dB) is that of a burst at 0 dB
    of power draw ("mean") or of the weakest burst in the frame ("weakest").
    Under fading it is the mean over the fading.
    """
    fmt = draw.fmt
    level_db = es_n0_of(esn0_db, ebn0_db)
    if reference == "weakest" and draw.bursts:
        level_db -= min(b.power_db for b in draw.bursts)
    elif reference != "mean" and reference != "weakest":
        raise ValueError("reference is mean or weakest")

    clean = np.zeros(fmt.frame_samples, dtype=complex)
    amplitudes, waves = [], []
    for burst in draw.bursts:
        amplitude = 10.0 ** ((level_db + burst.power_db) / 20.0)
        amplitudes.append(amplitude)
        replicas = []
        for replica in range(len(burst.slots)):
            first, wave = replica_wave(fmt, burst, replica, amplitude)
            clean[first:first + wave.size] += wave
            replicas.append((first, wave))
        waves.append(replicas)

    samples = clean.copy()
    if noise:
        samples += np.sqrt(0.5) * (rng.standard_normal(clean.size)
                                   + 1j * rng.standard_normal(clean.size))
    return StoredFrame(draw, samples, clean, amplitudes, waves)


# INPUT STREAM

@dataclass
class CarrierStream:
    """A carrier in the input stream. frames[j] goes with marks[j] (None for no frame), and
    starts on the air `lead` input samples after its mark."""
    fmt: air.FrameFormat
    freq_word: int
    level_dbfs: float
    frames: list
    lead: int = 0


def synthesize_input(carriers, marks, num_samples, rng, ebn0_db=None, reference=0,
                     noise_power=None, clean=None):
    """614.4 kS/s stream of the carriers, AWGN, 16-bit I and Q.

    Levels, noise and rounding follow channel.synthesize: a burst at 0 dB of
    power draw has the carrier's level, and Eb/N0 sets the noise from carrier
    `reference`. Returns (samples, analog). The noiseless sum is appended to
    `clean` if given.
    """
    total = np.zeros(num_samples, dtype=complex)
    for carrier in carriers:
        fmt = carrier.fmt
        sps = fmt.input_sps
        fc = tx.frequency_from_word(carrier.freq_word)
        scale = tx.FULL_SCALE * 10.0 ** (carrier.level_dbfs / 20.0) * np.sqrt(sps)
        for mark, draw in zip(marks, carrier.frames):
            if draw is None:
                continue
            frame_start = mark + carrier.lead
            for burst in draw.bursts:
                for replica in range(len(burst.slots)):
                    t0 = burst.start(fmt, replica)
                    peak = frame_start + t0 * sps
                    whole = int(np.floor(peak))
                    delay = peak - whole
                    wave = tx.shape(burst.a, sps, delay)
                    first = whole - tx.PULSE_SPAN * sps
                    since_peak = (np.arange(wave.size) - tx.PULSE_SPAN * sps - delay) / sps
                    wave = wave * burst.gain_at(t0 + since_peak) * np.exp(
                        1j * (2 * np.pi * burst.offset * since_peak + burst.phases[replica]))
                    wave = wave * scale * 10.0 ** (burst.power_db / 20.0)
                    index = np.arange(first, first + wave.size)
                    keep = (index >= 0) & (index < num_samples)
                    mixer = np.exp(2j * np.pi * fc * index[keep] / tx.INPUT_RATE)
                    total[index[keep]] += wave[keep] * mixer
    if clean is not None:
        clean.append(total.copy())

    if noise_power is None and ebn0_db is not None:
        ref = carriers[reference]
        noise_power = channel.noise_variance(ref.level_dbfs, ref.fmt.symbol_rate, ebn0_db)
    if noise_power:
        sigma = np.sqrt(noise_power / 2.0)
        total = total + sigma * (rng.standard_normal(num_samples)
                                 + 1j * rng.standard_normal(num_samples))
    return channel.quantize(total), total


def frame_marks(first, period, count):
    """Input sample indices of `count` frame marks."""
    return [int(first + j * period) for j in range(count)]
