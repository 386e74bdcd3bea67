import numpy as np

from .arith import rnd_array, rotate_steps, wrap_array
from .shadow import FIR_DECIM

PHASE_MASK = 0xFFFFFFFF
CIC_WIDTH = 30
CIC_MASK = (1 << CIC_WIDTH) - 1
CIC_ORDER = 4
CIC_DECIM = 8
CIC_SHIFT = 14
BANK_TAPS = 256
TAPS_PER_DECIM = 32
FIR_ACC_WIDTH = 42
FIR_SHIFT = 17
SAMPLE_WIDTH = 16


def mixer(iq, phase):
    """CORDIC mixer of input rails iq (n, 2) at NCO phases P, (n, 2) of 18 bits."""
    iq = np.asarray(iq, dtype=np.int64).reshape(-1, 2)
    theta = (np.asarray(phase, dtype=np.int64) & PHASE_MASK) >> 14
    quadrant = theta >> 16
    i, q = iq[:, 0], iq[:, 1]
    x0 = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [i, q, -i], -q)
    y0 = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [q, -i, -q], i)
    x, y, _ = rotate_steps(4 * x0, 4 * y0, -16 * (theta & 0xFFFF))
    return np.stack([rnd_array(x, 2), rnd_array(y, 2)], axis=1)


def fir_length(decim):
    """Taps of the FIR at a decimation, 32·D, taken from the start of the bank."""
    return TAPS_PER_DECIM * int(decim)


class Channelizer:
    """NCO, mixer, CIC and FIR of one channel under one active set.

    Stamps count from `restart`, the stamp of the channel's input sample k = 0.
    """

    def __init__(self, freq, phase, taps, decim, restart):
        self.freq = int(freq) & PHASE_MASK
        self.phase = int(phase) & PHASE_MASK
        self.decim = int(decim)
        self.length = fir_length(self.decim)
        taps = np.asarray(taps, dtype=np.int64)
        if taps.size < self.length or taps.size > BANK_TAPS:
            raise ValueError("FIR at decimation %d needs %d taps of a bank of %d, got %d"
                             % (self.decim, self.length, BANK_TAPS, taps.size))
        self.taps = taps[:self.length]
        self.restart = int(restart)
        self.count = 0
        self.cic_count = 0
        self.integrators = np.zeros((CIC_ORDER, 2), dtype=np.int64)
        self.delays = np.zeros((CIC_ORDER, 2), dtype=np.int64)
        self.line = np.zeros((self.length - 1, 2), dtype=np.int64)

    def process(self, iq):
        """Run the next input samples; returns (mix, cic, fir) as (stamp, I, Q) arrays."""
        iq = np.asarray(iq, dtype=np.int64).reshape(-1, 2)
        n = iq.shape[0]
        k = self.count + np.arange(n, dtype=np.int64)
        stamps = self.restart + k

        # NCO and mixer
        phase = (self.phase + np.arange(n, dtype=np.int64) * self.freq) & PHASE_MASK
        self.phase = (self.phase + n * self.freq) & PHASE_MASK
        mixed = mixer(iq, phase)

        # CIC integrators, wrapping
        stage = mixed
        for s in range(CIC_ORDER):
            stage = (self.integrators[s] + np.cumsum(stage, axis=0)) & CIC_MASK
            if n:
                self.integrators[s] = stage[-1]

        # CIC combs at the decimated rate
        taken = np.flatnonzero((k & (CIC_DECIM - 1)) == CIC_DECIM - 1)
        comb = stage[taken]
        for s in range(CIC_ORDER):
            if comb.shape[0] == 0:
                break
            previous = np.concatenate([self.delays[s][None, :], comb[:-1]], axis=0)
            self.delays[s] = comb[-1]
            comb = (comb - previous) & CIC_MASK
        cic = rnd_array(wrap_array(comb, CIC_WIDTH), CIC_SHIFT)
        if cic.size and np.abs(cic).max() >= 1 << (SAMPLE_WIDTH - 1):
            raise OverflowError("CIC output exceeds 16 bits")
        cic_stamps = stamps[taken]
        self.count += n

        # FIR, decimating by the rate
        m = cic.shape[0]
        j = self.cic_count + np.arange(m, dtype=np.int64)
        full = np.concatenate([self.line, cic], axis=0)
        self.line = full[-(self.length - 1):]
        self.cic_count += m
        out_at = np.flatnonzero(j % self.decim == self.decim - 1)
        if out_at.size:
            windows = np.lib.stride_tricks.sliding_window_view(full, self.length, axis=0)
            windows = windows[out_at]                       # (outputs, 2, N), oldest first
            acc = windows @ self.taps[::-1]
            if np.abs(acc).max() >= 1 << (FIR_ACC_WIDTH - 1):
                raise OverflowError("FIR sum exceeds %d bits" % FIR_ACC_WIDTH)
            fir = np.clip(rnd_array(acc, FIR_SHIFT), -(1 << 15), (1 << 15) - 1)
        else:
            fir = np.zeros((0, 2), dtype=np.int64)

        def table(stamp, values):
            return np.concatenate([np.asarray(stamp, dtype=np.int64)[:, None], values], axis=1)

        return table(stamps, mixed), table(cic_stamps, cic), table(cic_stamps[out_at], fir)


def run_channel(samples, injections, banks, chunk=1 << 16):
    """Items a channel sends to PWR, for given injections.

    samples: (N, 2) accepted input samples, line n has stamp n.
    injections: (sample, fields, flush) in sample order, fields with ENABLE,
    RATE, BANK and FREQ. banks: bank number to its taps (at most 256).
    Returns (items, mix, cic): items as ("DATA", stamp, I, Q) or
    ("APPLY", stamp, flush); mix and cic as (stamp, I, Q) arrays.
    """
    samples = np.asarray(samples, dtype=np.int64).reshape(-1, 2)
    total = samples.shape[0]
    items, mix_parts, cic_parts = [], [], []
    active = None
    start = 0
    bounds = [(int(s), f, fl) for s, f, fl in injections] + [(total - 1, None, None)]

    for sample, fields, flush in bounds:
        end = min(sample, total - 1)
        if active is not None and end >= start:
            for first in range(start, end + 1, chunk):
                last = min(first + chunk, end + 1)
                mix, cic, fir = active.process(samples[first:last])
                mix_parts.append(mix)
                cic_parts.append(cic)
                items.extend(("DATA", int(s), int(i), int(q)) for s, i, q in fir)
        if fields is None:
            break
        items.append(("APPLY", sample, int(bool(flush))))
        if fields["ENABLE"]:
            phase = active.phase if active is not None else 0
            active = Channelizer(fields["FREQ"], phase, banks[fields["BANK"]],
                                 FIR_DECIM[fields["RATE"]], sample + 1)
        else:
            active = None
        start = sample + 1

    empty = np.zeros((0, 3), dtype=np.int64)
    mix = np.concatenate(mix_parts) if mix_parts else empty
    cic = np.concatenate(cic_parts) if cic_parts else empty
    return items, mix, cic
