from dataclasses import dataclass, field

import numpy as np

from . import tx

# FADING TEST CONDITION DEFAULTS
RICIAN_K_DB = 10.0
DOPPLER_AT_2400 = 104.0          # Hz, scaled with the symbol rate
SHADOW_SIGMA_DB = 2.0            # direct component, log-normal
SHADOW_CORRELATION_SYMBOLS = 240.0
NUM_SINUSOIDS = 32               # per rail in the Clarke generator


def doppler_spread(symbol_rate):
    return DOPPLER_AT_2400 * symbol_rate / 2400.0


@dataclass
class Fading:
    symbol_rate: int
    k_db: float = RICIAN_K_DB
    doppler_hz: float = None
    shadow_sigma_db: float = SHADOW_SIGMA_DB
    shadow_correlation_symbols: float = SHADOW_CORRELATION_SYMBOLS

    def __post_init__(self):
        if self.doppler_hz is None:
            self.doppler_hz = doppler_spread(self.symbol_rate)


@dataclass
class DeepFade:
    start_symbol: int      # burst symbol index where the fade begins
    length: int = 100      # symbols
    depth_db: float = 30.0


@dataclass
class BurstPlacement:
    burst: tx.Burst
    start: float                   # input sample of the first symbol's pulse peak
    carrier_offset_hz: float = 0.0
    phase: float = 0.0             # carrier phase at the first symbol, radians
    fading: Fading = None
    deep_fades: list = field(default_factory=list)
    shadow_db: np.ndarray = field(default=None, repr=False)   # per burst symbol, set when placed
    gain: np.ndarray = field(default=None, repr=False)        # fading gain drawn at synthesis


@dataclass
class Channel:
    freq_word: int
    level_dbfs: float              # mean power per sample against a full-scale complex tone
    bursts: list = field(default_factory=list)


# SCATTERED COMPONENT

def clarke_process(num_samples, sample_rate, doppler_hz, rng, num_sinusoids=NUM_SINUSOIDS):
    """Unit-power complex Gaussian-like process with the Clarke spectrum.

    Sum of sinusoids with random arrival angles and phases per rail.
    """
    t = np.arange(num_samples) / sample_rate
    n = np.arange(1, num_sinusoids + 1)
    theta = rng.uniform(-np.pi, np.pi)
    alpha = (2 * np.pi * n - np.pi + theta) / (4 * num_sinusoids)
    phi_i = rng.uniform(-np.pi, np.pi, num_sinusoids)
    phi_q = rng.uniform(-np.pi, np.pi, num_sinusoids)
    w = 2 * np.pi * doppler_hz
    arg_i = np.outer(t, w * np.cos(alpha)) + phi_i
    arg_q = np.outer(t, w * np.sin(alpha)) + phi_q
    scale = np.sqrt(1.0 / num_sinusoids)
    return scale * (np.cos(arg_i).sum(axis=1) + 1j * np.cos(arg_q).sum(axis=1))


# SHADOWING

def shadow_amplitude(num_samples, sample_rate, symbol_rate, sigma_db, correlation_symbols, rng):
    """Log-normal amplitude with unit mean power and exponential correlation.

    The level in dB is a first-order Gauss-Markov sequence, evaluated at the
    symbol rate and held across each symbol.
    """
    sps = sample_rate / symbol_rate
    num_symbols = int(np.ceil(num_samples / sps)) + 1
    rho = np.exp(-1.0 / correlation_symbols)
    white = rng.standard_normal(num_symbols)
    level = np.empty(num_symbols)
    level[0] = white[0]
    for k in range(1, num_symbols):
        level[k] = rho * level[k - 1] + np.sqrt(1 - rho ** 2) * white[k]
    mean_db = -sigma_db ** 2 * np.log(10) / 20.0
    level_db = mean_db + sigma_db * level
    index = np.minimum((np.arange(num_samples) / sps).astype(int), num_symbols - 1)
    return 10.0 ** (level_db[index] / 20.0)


def fading_gain(num_samples, fading, rng, sample_rate=tx.INPUT_RATE):
    """Complex channel gain with unit mean power."""
    return fading_parts(num_samples, fading, rng, sample_rate)[0]


def fading_parts(num_samples, fading, rng, sample_rate=tx.INPUT_RATE):
    """(gain, shadow): the complex gain and the shadowing amplitude it contains."""
    k = 10.0 ** (fading.k_db / 10.0)
    direct_phase = rng.uniform(-np.pi, np.pi)
    shadow = shadow_amplitude(num_samples, sample_rate, fading.symbol_rate,
                              fading.shadow_sigma_db, fading.shadow_correlation_symbols, rng)
    scattered = clarke_process(num_samples, sample_rate, fading.doppler_hz, rng)
    gain = (np.sqrt(k / (k + 1)) * shadow * np.exp(1j * direct_phase)
            + np.sqrt(1 / (k + 1)) * scattered)
    return gain, shadow


# STREAM SYNTHESIS

def noise_variance(level_dbfs, symbol_rate, ebn0_db):
    """Complex noise power per input sample so that the channel sees Eb/N0."""
    power = tx.FULL_SCALE ** 2 * 10.0 ** (level_dbfs / 10.0)
    es_n0 = 2.0 * 10.0 ** (ebn0_db / 10.0)
    return power * tx.samples_per_symbol(symbol_rate) / es_n0


def place_burst(placement, rng):
    """Waveform of one burst at baseband and its first sample index."""
    fmt = placement.burst.format
    sps = tx.samples_per_symbol(fmt.symbol_rate)
    whole = int(np.floor(placement.start))
    delay = placement.start - whole
    wave = tx.shape(placement.burst.symbols, sps, delay)
    first = whole - tx.PULSE_SPAN * sps

    # fading, deep fades, carrier offset
    if placement.fading is not None:
        gain, shadow = fading_parts(wave.size, placement.fading, rng)
        placement.gain = gain
        wave = wave * gain
        peaks = tx.PULSE_SPAN * sps + np.arange(placement.burst.length) * sps
        placement.shadow_db = 20.0 * np.log10(shadow[peaks])
    for fade in placement.deep_fades:
        begin = tx.PULSE_SPAN * sps + fade.start_symbol * sps
        end = begin + fade.length * sps
        wave[max(begin, 0):max(end, 0)] *= 10.0 ** (-fade.depth_db / 20.0)
    n = np.arange(wave.size) - tx.PULSE_SPAN * sps - delay
    wave = wave * np.exp(1j * (2 * np.pi * placement.carrier_offset_hz * n / tx.INPUT_RATE
                               + placement.phase))
    return wave, first


def synthesize(num_samples, channels, rng, ebn0_db=None, reference=0, noise_power=None,
               clean=None):
    """Sum of channels plus AWGN, quantized to 16-bit I and Q.

    Noise is white at the input rate. Its power is `noise_power` (LSB^2 per
    complex sample) if given, otherwise set from Eb/N0 for channel `reference`.
    Returns (samples, analog) where samples is complex with integer rails.
    The noise-free sum is appended to the list `clean` if one is given.
    """
    total = np.zeros(num_samples, dtype=complex)
    for channel in channels:
        amplitude = tx.FULL_SCALE * 10.0 ** (channel.level_dbfs / 20.0)
        fc = tx.frequency_from_word(channel.freq_word)
        for placement in channel.bursts:
            sps = tx.samples_per_symbol(placement.burst.format.symbol_rate)
            wave, first = place_burst(placement, rng)
            wave = wave * amplitude * np.sqrt(sps)
            index = np.arange(first, first + wave.size)
            keep = (index >= 0) & (index < num_samples)
            mixer = np.exp(2j * np.pi * fc * index[keep] / tx.INPUT_RATE)
            total[index[keep]] += wave[keep] * mixer
    if clean is not None:
        clean.append(total.copy())

    if noise_power is None and ebn0_db is not None:
        ref = channels[reference]
        rate = ref.bursts[0].burst.format.symbol_rate if ref.bursts else 2400
        noise_power = noise_variance(ref.level_dbfs, rate, ebn0_db)
    if noise_power:
        sigma = np.sqrt(noise_power / 2.0)
        total = total + sigma * (rng.standard_normal(num_samples)
                                 + 1j * rng.standard_normal(num_samples))
    return quantize(total), total


def quantize(x):
    rails = [np.clip(np.round(part), -32768, 32767) for part in (x.real, x.imag)]
    return rails[0] + 1j * rails[1]


def to_int16(samples):
    """(n, 2) int16 array of I and Q."""
    return np.stack([samples.real, samples.imag], axis=1).astype(np.int16)
