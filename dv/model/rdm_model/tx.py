from dataclasses import dataclass, field

import numpy as np

from . import tcm

INPUT_RATE = 614400
SYMBOL_RATES = (2400, 4800, 9600)
FULL_SCALE = 32768.0
PULSE_SPAN = 8   # symbols each side of the peak


def samples_per_symbol(symbol_rate):
    if symbol_rate not in SYMBOL_RATES:
        raise ValueError("unsupported symbol rate %r" % symbol_rate)
    return INPUT_RATE // symbol_rate


def frequency_from_word(word):
    word = int(word) & 0xFFFFFFFF
    if word >= 1 << 31:
        word -= 1 << 32
    return word * INPUT_RATE / 2.0 ** 32


def word_from_frequency(hertz):
    word = int(round(hertz * 2.0 ** 32 / INPUT_RATE))
    if not -(1 << 31) <= word < (1 << 31):
        raise ValueError("frequency out of range")
    return word & 0xFFFFFFFF


# BURST FORMAT

@dataclass
class BurstFormat:
    symbol_rate: int
    rows: int
    cols: int
    num_blocks: int
    sync: tuple            # 2-bit values q, sent as m = 2q
    postamble: tuple
    prefix_length: int = 32

    def __post_init__(self):
        samples_per_symbol(self.symbol_rate)
        if not (1 <= self.rows <= 16 and 1 <= self.cols <= 16
                and 16 <= self.rows * self.cols <= 256):
            raise ValueError("illegal block shape %dx%d" % (self.rows, self.cols))
        if not 8 <= len(self.sync) <= 32 or not 8 <= len(self.postamble) <= 32:
            raise ValueError("sync word and postamble take 8 to 32 symbols")
        if self.num_blocks < 1 or self.prefix_length < 0:
            raise ValueError("bad burst length")

    @property
    def block_length(self):
        return self.rows * self.cols

    @property
    def bits_per_block(self):
        return tcm.payload_bits_per_block(self.rows, self.cols)

    @property
    def payload_bits(self):
        return self.num_blocks * self.bits_per_block

    @property
    def sync_start(self):
        return self.prefix_length

    @property
    def payload_start(self):
        return self.prefix_length + len(self.sync)

    @property
    def postamble_start(self):
        return self.payload_start + self.num_blocks * self.block_length

    @property
    def length(self):
        return self.postamble_start + len(self.postamble)


def random_word(rng, length):
    return tuple(int(q) for q in rng.integers(0, 4, length))


@dataclass
class Burst:
    format: BurstFormat
    bits: np.ndarray                 # payload bits, all blocks
    differential: np.ndarray         # m_k of every burst symbol
    symbols: np.ndarray = field(repr=False)   # a_k, unit amplitude

    @property
    def length(self):
        return self.differential.size


def build_burst(fmt, bits):
    bits = np.asarray(bits, dtype=np.uint8)
    if bits.size > fmt.payload_bits:
        raise ValueError("too many payload bits for %d blocks" % fmt.num_blocks)
    padded = np.zeros(fmt.payload_bits, dtype=np.uint8)
    padded[:bits.size] = bits

    # differential symbols, burst order
    pieces = [np.full(fmt.prefix_length, 4, dtype=np.int64),
              2 * np.asarray(fmt.sync, dtype=np.int64)]
    for block in range(fmt.num_blocks):
        block_bits = padded[block * fmt.bits_per_block:(block + 1) * fmt.bits_per_block]
        coded = tcm.encode_block(block_bits, fmt.rows, fmt.cols)
        pieces.append(tcm.interleave(coded, fmt.rows, fmt.cols))
    pieces.append(2 * np.asarray(fmt.postamble, dtype=np.int64))
    differential = np.concatenate(pieces)

    # one differential sequence from phase zero
    phase_index = np.mod(np.cumsum(differential), 8)
    symbols = tcm.POINTS[phase_index]
    return Burst(fmt, padded, differential, symbols)


def random_burst(fmt, rng, num_bits=None):
    count = fmt.payload_bits if num_bits is None else num_bits
    return build_burst(fmt, rng.integers(0, 2, count, dtype=np.uint8))


# PULSE SHAPING

def rrc(t, beta=1.0):
    """Root-raised-cosine pulse at time t in symbols, peak 1 + beta*(4/pi - 1)."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    near_zero = np.abs(t) < 1e-9
    near_edge = np.abs(np.abs(t) - 1.0 / (4 * beta)) < 1e-9
    general = ~(near_zero | near_edge)
    tg = t[general]
    out[general] = ((np.sin(np.pi * tg * (1 - beta)) + 4 * beta * tg * np.cos(np.pi * tg * (1 + beta)))
                    / (np.pi * tg * (1 - (4 * beta * tg) ** 2)))
    out[near_zero] = 1 - beta + 4 * beta / np.pi
    out[near_edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                          + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    return out


def pulse(sps, delay=0.0, span=PULSE_SPAN):
    """Unit-energy RRC taps, peak at tap span*sps + delay (delay in samples, 0 <= delay < 1)."""
    n = np.arange(2 * span * sps + 2)
    taps = rrc((n - span * sps - delay) / sps)
    return taps / np.sqrt(np.sum(rrc((np.arange(2 * span * sps + 1) - span * sps) / sps) ** 2))


def shape(symbols, sps, delay=0.0, span=PULSE_SPAN):
    """Baseband waveform. Symbol k peaks at sample span*sps + k*sps + delay."""
    from scipy.signal import upfirdn
    return upfirdn(pulse(sps, delay, span), np.asarray(symbols, dtype=complex), up=sps)
