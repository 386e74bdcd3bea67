#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from rdm_model.ra import air  # noqa: E402

SPS = air.STORED_SPS
FULL = 2047
STEPS = 64                 # timing unit, 1/64 symbol
FREQ_ONE = 1 << 16         # offset unit, 2^-16 cycle a symbol
LEVEL = 600.0              # pulse peak amplitude in stored counts
OUT_DIR = os.path.join("dv", "tests", "cases", "ra_det")
COMMAND = "python3 dv/tb/ra_det/gen.py"


# FRAME SYNTHESIS

def burst_wave(num_samples, start, offset, phase, sync, rng, block=40):
    """One burst at `start` symbols from the frame start, peak amplitude 1 before LEVEL."""
    m = np.concatenate([2 * np.asarray(sync), rng.integers(0, 8, block)])
    a = np.exp(1j * np.pi / 4 * np.cumsum(m))
    t = np.arange(num_samples) / SPS
    wave = np.zeros(num_samples, dtype=complex)
    for k, symbol in enumerate(a):
        centre = start + k
        lo = max(0, int(np.floor(SPS * (centre - 8))))
        hi = min(num_samples, int(np.ceil(SPS * (centre + 8))) + 1)
        if hi > lo:
            wave[lo:hi] += symbol * air.pulse_at(t[lo:hi] - centre)
    return wave * np.exp(1j * (2 * np.pi * offset * (t - start) + phase))


def quantize(x):
    i = np.clip(np.round(x.real), -FULL - 1, FULL).astype(np.int64)
    q = np.clip(np.round(x.imag), -FULL - 1, FULL).astype(np.int64)
    return i, q


class Case:
    def __init__(self, name, num_slots, slot_len, guard, sync_len, threshold, seed,
                 pos_tol=4, freq_tol=66):
        self.name = name
        self.pos_tol = pos_tol      # 1/64 symbol
        self.freq_tol = freq_tol    # 2^-16 cycle a symbol
        self.num_slots = num_slots
        self.slot_len = slot_len
        self.guard = guard
        self.sync = tuple(air.STANDARD_SYNC[:sync_len])
        self.threshold = threshold
        self.rng = np.random.default_rng(seed)
        self.size = SPS * num_slots * slot_len
        self.wave = np.zeros(self.size, dtype=complex)
        self.bursts = []          # (slot, start in symbols, offset)

    def add_burst(self, slot, delta, offset, power_db=0.0):
        start = slot * self.slot_len + self.guard + delta
        amplitude = LEVEL * 10 ** (power_db / 20)
        phase = self.rng.uniform(-np.pi, np.pi)
        block = min(40, self.slot_len - len(self.sync) - 2 * self.guard)
        self.wave += amplitude * burst_wave(self.size, start, offset, phase, self.sync, self.rng,
                                            block)
        self.bursts.append((slot, start, offset))

    def add_noise(self, esn0_db):
        """Noise against a burst at 0 dB, white at 4 sps."""
        sigma = LEVEL / np.sqrt(SPS) * 10 ** (-esn0_db / 20) * np.sqrt(np.sum(air.pulse_at(
            np.arange(-32, 33) / SPS) ** 2))
        self.wave += sigma * np.sqrt(0.5) * (self.rng.standard_normal(self.size)
                                             + 1j * self.rng.standard_normal(self.size))

    def samples(self):
        return quantize(self.wave)


# EXPECTED VALUES

def load_model():
    """The bit-exact detector model, or None where it is not in the tree."""
    try:
        from rdm_model.ra.fixed import config, det
    except ImportError:
        return None
    return config, det


def expected(model, case, i, q, slot):
    """[(pos, freq, metric)] strongest first."""
    config, det = model
    cfg = config.CarrierSet(enable=1, num_slots=case.num_slots, slot_len=case.slot_len,
                            guard=case.guard, sync_len=len(case.sync),
                            det_thr=case.threshold, sync=config.sync_word(case.sync))
    bank = np.stack([i, q], axis=1).astype(np.int64)
    return [(int(c.pos), int(c.freq), int(c.metric)) for c in det.detect(bank, cfg, slot)]


# CASES

def cases():
    out = []
    for name, num_slots, slot_len in (("full", 16, 128), ("short", 2, 66)):
        for flip in (0, 1):
            case = Case("%s_%s" % (name, "ab"[flip]), num_slots, slot_len, 8, 32, 160,
                        11 + 2 * flip + (num_slots > 2))
            last = num_slots - 1
            first_delta, last_delta = (-8.0, 8.0) if not flip else (8.0, -8.0)
            case.add_burst(0, first_delta, 0.11)
            case.add_burst(last, last_delta, -0.12)
            case.add_noise(30.0)
            out.append((case, [0, last]))

    case = Case("two", 4, 96, 4, 32, 110, 21, freq_tol=4096)
    case.add_burst(1, -2.3, 0.05)
    case.add_burst(1, 1.6, -0.07, power_db=-3.0)
    case.add_noise(30.0)
    out.append((case, [1]))

    case = Case("largest", 3, 66, 8, 32, 110, 51, freq_tol=4096)
    case.add_burst(1, -8.0, 0.09)
    case.add_burst(1, 8.0, -0.1, power_db=-2.0)
    case.add_noise(30.0)
    out.append((case, [1]))

    case = Case("noise", 8, 64, 8, 32, 192, 31)
    case.add_noise(0.0)
    out.append((case, list(range(8))))

    case = Case("small", 3, 48, 0, 16, 160, 41)
    case.add_burst(0, 0.0, 0.02)
    case.add_burst(2, 0.0, -0.125)
    case.add_noise(30.0)
    out.append((case, [0, 1, 2]))
    return out


def write(case, visits, model, out_dir):
    i, q = case.samples()
    path = os.path.join(out_dir, case.name + ".txt")
    with open(path, "w") as handle:
        handle.write("# %s\n" % COMMAND)
        handle.write("frame %d %d %d\n" % (case.num_slots, case.slot_len, case.size))
        for a, b in zip(i, q):
            handle.write("%d %d\n" % (a, b))
        sync_word = sum(int(v) << (2 * k) for k, v in enumerate(case.sync))
        for slot in visits:
            handle.write("visit %d %d %d %d %016x\n" % (slot, case.guard, len(case.sync),
                                                       case.threshold, sync_word))
            truth = [(int(round(start * STEPS)), int(round(offset * FREQ_ONE)))
                     for s, start, offset in case.bursts if s == slot]
            handle.write("truth %d %d %d\n" % (len(truth), case.pos_tol, case.freq_tol))
            for pos, freq in truth:
                handle.write("%d %d\n" % (pos, freq))
            if model is None:
                handle.write("expect -1\n")
            else:
                found = expected(model, case, i, q, slot)
                handle.write("expect %d\n" % len(found))
                for pos, freq, metric in found:
                    handle.write("%d %d %d\n" % (pos, freq, metric))
        handle.write("end\n")
    return path


def main():
    parser = argparse.ArgumentParser(
        description="Detector cases: frames, visits, true bursts and the model's candidates")
    parser.add_argument("--out", default=OUT_DIR)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    model = load_model()
    if model is None:
        print("bit-exact detector model not found, writing no expected candidates")
    names = []
    for case, visits in cases():
        write(case, visits, model, args.out)
        names.append(case.name)
    with open(os.path.join(args.out, "cases.txt"), "w") as handle:
        handle.write("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
