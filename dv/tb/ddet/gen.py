#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from rdm_model.fixed.ddet import Detector  # noqa: E402
from rdm_model.fixed.tim import Symbol  # noqa: E402

CHANNELS = (0, 3, 8, 21, 46, 47)
ISI_MAX = (1 << 17) - 1
ISI_MIN = -(1 << 17)
NEIGHBOURS = 8
COMMAND = "python3 dv/tb/ddet/gen.py"


# 100% ROOT-RAISED-COSINE PULSE

def rrc(u):
    """Pulse at u symbols from its centre, 1 at the ISI-free points u = +-1/4."""
    u = np.asarray(u, dtype=float)
    denominator = 1.0 - 16.0 * u * u
    near = np.abs(denominator) < 1e-9
    value = 4.0 * np.cos(2 * np.pi * u) / (np.pi * np.where(near, 1.0, denominator))
    return np.where(near, 1.0, value)


def isi_points(rng, count, amplitude, doppler, offset, constant):
    """x- and x+ of each symbol of an 8-DPSK RRC burst with a Doppler offset (cycles per symbol)."""
    if constant:
        steps = np.full(count + 2 * NEIGHBOURS, int(rng.integers(0, 8)))
    else:
        steps = rng.integers(0, 8, count + 2 * NEIGHBOURS)
    phase = np.cumsum(steps) * np.pi / 4 + rng.uniform(0, 2 * np.pi)
    symbols = np.exp(1j * phase)
    start = rng.uniform(0, 2 * np.pi)
    points = []
    for sign in (-1, 1):
        x = np.zeros(count, dtype=complex)
        for k in range(count):
            t = k + NEIGHBOURS + sign * 0.25 + offset
            taps = np.arange(k, k + 2 * NEIGHBOURS + 1)
            x[k] = np.sum(symbols[taps] * rrc(t - taps))
        time = np.arange(count) + sign * 0.25 + offset
        points.append(amplitude * x * np.exp(1j * (2 * np.pi * doppler * time + start)))
    return points


def quantize(x):
    i = np.clip(np.round(x.real), ISI_MIN, ISI_MAX).astype(np.int64)
    q = np.clip(np.round(x.imag), ISI_MIN, ISI_MAX).astype(np.int64)
    return list(zip(i.tolist(), q.tolist()))


# SEGMENTS

def flags(rng, count, kind):
    """present and loop mode of each symbol."""
    present = np.ones(count, dtype=int)
    present[:int(rng.integers(0, 12))] = 0
    for _ in range(int(rng.integers(0, 4))):
        start = int(rng.integers(0, count))
        present[start:start + int(rng.integers(1, 15))] = 0
    if kind == "zero":
        present[:] = rng.integers(0, 2, count)
    track = np.zeros(count, dtype=int)
    track[int(rng.integers(10, count)):] = 1
    for _ in range(int(rng.integers(0, 3))):
        start = int(rng.integers(0, count))
        track[start:start + int(rng.integers(1, 20))] ^= 1
    return present, track


def segment(rng, kind, count):
    doppler = rng.uniform(-0.125, 0.125)
    offset = 0.0 if rng.random() < 0.6 else rng.uniform(-1 / 16, 1 / 16)
    amplitude = 2.0 ** rng.uniform(3, 16.5)
    snr = rng.uniform(3, 35)
    constant = kind == "constant"
    if kind == "wide":
        doppler = rng.uniform(-0.95, 0.95)
    elif kind == "rails":
        amplitude = 2.0 ** 18
    elif kind == "small":
        amplitude = 2.0 ** rng.uniform(0, 3)

    minus, plus = isi_points(rng, count, amplitude, doppler, offset, constant)
    sigma = amplitude * 10 ** (-snr / 20) / math.sqrt(2)
    if kind == "zero":
        minus = np.zeros(count, dtype=complex)
        plus = np.zeros(count, dtype=complex)
    elif kind != "clean":
        minus = minus + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        plus = plus + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))

    # Exponents near the one timing recovery would give, with the ends of the range in places.
    base = int(math.floor(math.log2(min(amplitude, ISI_MAX) ** 2))) - 1
    level = np.clip(base + rng.choice([-2, -1, 0, 0, 0, 0, 1, 1, 2, 3], count), 0, 31)
    for _ in range(int(rng.integers(1, 4))):
        start = int(rng.integers(0, count))
        pinned = int(rng.choice([0, 31])) if rng.random() < 0.5 else int(rng.integers(0, 32))
        level[start:start + int(rng.integers(1, 10))] = pinned
    present, track = flags(rng, count, kind)
    return quantize(minus), quantize(plus), present, level, track


# STREAM

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--segments", type=int, default=3)
    parser.add_argument("--out", default=os.path.join(ROOT, "dv", "tests", "cases", "ddet_mixed"))
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    kinds = ["clean", "wide", "constant", "rails", "small", "zero",
             "doppler", "wide", "constant", "clean", "doppler", "rails"]

    # per-channel items with expected outputs from the model
    queues = {}
    order = 0
    for ch in CHANNELS:
        items = []
        for index in range(args.segments):
            kind = "doppler"
            if index:
                kind = kinds[order % len(kinds)]
                order += 1
            count = int(rng.integers(80, 200))
            minus, plus, present, level, track = segment(rng, kind, count)
            items.append(["A", ch, int(rng.random() < 0.3)])
            detector = Detector()
            for j in range(count):
                symbol = Symbol(j, 0, minus[j], plus[j], int(present[j]), int(level[j]), int(track[j]), 0)
                soft = detector.step(symbol)
                items.append(["D", ch, minus[j][0], minus[j][1], plus[j][0], plus[j][1], int(present[j]),
                              int(level[j]), int(track[j]), soft.i, soft.q, soft.present])
        queues[ch] = items

    # interleave with back-to-back runs of one channel
    lines = []
    stamp = 65200
    position = {ch: 0 for ch in CHANNELS}
    while any(position[ch] < len(queues[ch]) for ch in CHANNELS):
        open_channels = [ch for ch in CHANNELS if position[ch] < len(queues[ch])]
        ch = open_channels[int(rng.integers(0, len(open_channels)))]
        run = 1 if rng.random() < 0.7 else int(rng.integers(2, 6))
        for _ in range(run):
            if position[ch] >= len(queues[ch]):
                break
            item = queues[ch][position[ch]]
            position[ch] += 1
            stamp = (stamp + int(rng.integers(1, 40))) & 0xFFFF
            lines.append(item[:3] + [stamp] + item[3:] if item[0] == "A" else item[:2] + [stamp] + item[2:])

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "items.txt"), "w") as out:
        out.write("# Generated by %s --seed %d from the bit-exact model. Do not edit.\n"
                  % (COMMAND, args.seed))
        out.write("# A ch flush stamp\n")
        out.write("# D ch stamp xm_i xm_q xp_i xp_q present level track soft_i soft_q soft_present\n")
        for line in lines:
            out.write(" ".join(str(v) for v in line) + "\n")
    print("%d items for channels %s" % (len(lines), ", ".join(str(ch) for ch in CHANNELS)))


if __name__ == "__main__":
    main()
