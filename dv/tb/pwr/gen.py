#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from rdm_model.fixed.pwr import Radiometer  # noqa: E402

CHANNELS = (0, 1, 5, 17, 46, 47)
FULL_SCALE = 32767
MASK32 = 0xFFFFFFFF
COMMAND = "python3 dv/tb/pwr/gen.py"


# SEGMENT SIGNALS

def to_samples(x):
    i = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
    return list(zip(i.tolist(), q.tolist()))


def noise(rng, count, sigma):
    return sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def burst_signal(rng, count):
    floor = 10.0 ** rng.uniform(0.5, 2.5)
    peak = floor * 10.0 ** rng.uniform(1.0, 2.2)
    peak = min(peak, 20000.0)
    envelope = np.full(count, floor)
    start = rng.integers(10, count // 4)
    stop = rng.integers(count // 2, count - 10)
    envelope[start:stop] = peak

    # deep fade inside the burst
    fade_start = rng.integers(start + 5, max(start + 6, (start + stop) // 2))
    fade_length = rng.integers(8, 40)
    envelope[fade_start:fade_start + fade_length] = peak * 10.0 ** (-30 / 20)

    phase = rng.integers(0, 8, count) * np.pi / 4
    x = envelope * np.exp(1j * phase) + noise(rng, count, floor / 2)
    return to_samples(x)


def ramp_signal(rng, count):
    # Rise from silence to the rails, then decay through every exponent on zero input.
    rise = count // 2
    amplitude = np.concatenate([np.zeros(8), np.geomspace(1.0, 46000.0, rise - 8)])
    phase = rng.uniform(0, 2 * np.pi, rise)
    x = amplitude * np.exp(1j * phase)
    samples = to_samples(x)
    samples += [(0, 0)] * (count - rise)
    return samples


def rails_signal(rng, count):
    corners = [(-32768, -32768), (32767, 32767), (-32768, 32767), (32767, -32768), (-32768, 0)]
    samples = [corners[k] for k in rng.integers(0, len(corners), count // 2)]
    samples += [(-32768, -32768)] * (count // 4)
    samples += [(0, 0)] * (count - len(samples))
    return samples


def small_signal(rng, count):
    # Single tiny samples between zeros keep p at 0 and at its first steps.
    samples = []
    for _ in range(count):
        if rng.random() < 0.3:
            samples.append((int(rng.integers(-5, 6)), int(rng.integers(-5, 6))))
        else:
            samples.append((0, 0))
    return samples


# THRESHOLDS

def power_trace(samples):
    radiometer = Radiometer(MASK32, 0)
    trace = []
    for i, q in samples:
        radiometer.step(i, q)
        trace.append(radiometer.p)
    return trace


def thresholds(rng, kind, trace):
    values = sorted(set(trace))
    if kind == "never":
        return MASK32, 0
    if kind == "zero":
        return 0, 0
    if kind == "equal":
        level = int(rng.choice(values))
        return level, level
    # Detect on a power the trace reaches exactly, so p == DET_THR is exercised.
    high = int(rng.choice(values[len(values) // 2:]))
    low = int(rng.choice([v for v in values if v <= high]))
    if rng.random() < 0.3:
        low = max(high - int(rng.integers(0, 3)), 0)
    return high, low


def channel_segments(rng, count):
    kinds = ["burst", "burst", "ramp", "rails", "small", "burst"]
    segments = []
    for index in range(count):
        kind = kinds[int(rng.integers(0, len(kinds)))] if index else "burst"
        length = int(rng.integers(60, 220))
        if kind == "burst":
            samples = burst_signal(rng, length)
            mode = str(rng.choice(["normal", "normal", "normal", "equal"]))
        elif kind == "ramp":
            samples = ramp_signal(rng, max(length, 160))
            mode = str(rng.choice(["normal", "never", "zero"]))
        elif kind == "rails":
            samples = rails_signal(rng, length)
            mode = str(rng.choice(["normal", "equal"]))
        else:
            samples = small_signal(rng, length)
            mode = str(rng.choice(["zero", "normal"]))
        det_thr, fade_thr = thresholds(rng, mode, power_trace(samples))
        segments.append((det_thr, fade_thr, samples))
    return segments


# STREAM

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--segments", type=int, default=4)
    parser.add_argument("--out", default=os.path.join(ROOT, "dv", "tests", "cases", "pwr_mixed"))
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # per-channel items with expected outputs from the model
    queues = {}
    for ch in CHANNELS:
        items = []
        for det_thr, fade_thr, samples in channel_segments(rng, args.segments):
            items.append(["A", ch, int(rng.random() < 0.3), det_thr, fade_thr])
            radiometer = Radiometer(det_thr, fade_thr)
            for i, q in samples:
                present, level = radiometer.step(i, q)
                items.append(["D", ch, i, q, present, level])
        queues[ch] = items

    # interleave with back-to-back runs of one channel
    lines = []
    stamp = 65300
    position = {ch: 0 for ch in CHANNELS}
    while any(position[ch] < len(queues[ch]) for ch in CHANNELS):
        open_channels = [ch for ch in CHANNELS if position[ch] < len(queues[ch])]
        ch = open_channels[int(rng.integers(0, len(open_channels)))]
        run = 1 if rng.random() < 0.7 else int(rng.integers(2, 9))
        for _ in range(run):
            if position[ch] >= len(queues[ch]):
                break
            item = queues[ch][position[ch]]
            position[ch] += 1
            stamp = (stamp + int(rng.integers(0, 3))) & 0xFFFF
            lines.append(item[:2] + ([item[2], stamp] + item[3:] if item[0] == "A" else [stamp] + item[2:]))

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "items.txt"), "w") as out:
        out.write("# Generated by %s --seed %d from the bit-exact model. Do not edit.\n"
                  % (COMMAND, args.seed))
        out.write("# A ch flush stamp det_thr fade_thr\n")
        out.write("# D ch stamp i q present level\n")
        for line in lines:
            out.write(" ".join(str(v) for v in line) + "\n")
    print("%d items for channels %s" % (len(lines), ", ".join(str(ch) for ch in CHANNELS)))


if __name__ == "__main__":
    main()
