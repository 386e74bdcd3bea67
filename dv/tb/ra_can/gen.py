#!/usr/bin/env python3
"""Writes the canceller bench's cases from the bit-exact model."""
import argparse
import os
import sys

import numpy as np

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from rdm_model.ra import air, traffic  # noqa: E402
from rdm_model.ra.fixed import config, det, vectors  # noqa: E402

OUT = os.path.join(ROOT, "dv", "tests", "cases", "ra_can")
SHORT_SYNC = air.STANDARD_SYNC[:16]


def small_format(replicas):
    return air.FrameFormat(symbol_rate=9600, num_slots=4, slot_length=64, guard=4, rows=8, cols=5,
                           replicas=replicas, sync=SHORT_SYNC)


def candidate(bank, cfg, fmt, burst, slot):
    found = det.detect(bank, cfg, slot)
    if found:
        return found[0]
    replica = burst.slots.index(slot)
    return config.Candidate(0, int(round(burst.offset * 65536)),
                            int(round(64 * burst.start(fmt, replica))))


def burst_case(rng, fmt, slots, own, cfg_overrides=None, esn0_db=30.0, scale=40.0, clutter=False,
               **draw):
    burst = traffic.make_burst(fmt, rng, slots, **draw)
    bank, _ = vectors.frame_with_bursts(rng, fmt, [burst], esn0_db, scale)
    if clutter:
        # Full-scale random samples on top, so that many subtractions leave the 12-bit range.
        bank = np.clip(bank + rng.integers(-2048, 2048, bank.shape), -2048, 2047)
    cfg = config.from_format(fmt, **(cfg_overrides or {}))
    twin = [s for s in burst.slots if s != own]
    return bank, cfg, own, (twin[0] if twin else None), candidate(bank, cfg, fmt, burst, own), \
        burst.payload


def cases(rng):
    one = small_format(1)
    two = small_format(2)
    yield "first_slot", burst_case(rng, one, (0,), 0, delta=-one.guard)
    yield "last_slot", burst_case(rng, one, (3,), 3, delta=one.guard)
    yield "twin_after", burst_case(rng, two, (1, 3), 1)
    yield "twin_before", burst_case(rng, two, (0, 2), 2)
    yield "twin_adjacent", burst_case(rng, two, (1, 2), 1, delta=two.guard)
    yield "saturation", burst_case(rng, one, (1,), 1, esn0_db=30.0, scale=40.0, clutter=True)

    wide = air.FrameFormat(symbol_rate=9600, num_slots=2, slot_length=128, guard=4, rows=8,
                           cols=10, replicas=2, sync=air.STANDARD_SYNC)
    for seg in range(3, 8):
        yield "seg%d" % seg, burst_case(rng, wide, (0, 1), 0, {"seg": seg}, esn0_db=25.0)

    largest = air.FrameFormat(symbol_rate=9600, num_slots=2, slot_length=128, guard=0, rows=14,
                              cols=8, replicas=1, sync=SHORT_SYNC)
    yield "largest_rc", burst_case(rng, largest, (1,), 1, {"seg": 3}, delta=0.0)

    # The longest command: a burst of L_S symbols with its twin.
    longest = air.FrameFormat(symbol_rate=9600, num_slots=2, slot_length=128, guard=0, rows=14,
                              cols=8, replicas=2, sync=SHORT_SYNC)
    yield "largest_twin", burst_case(rng, longest, (0, 1), 0, {"seg": 3}, delta=0.0)

    # R·C = 42 leaves two symbols past the fifth 8-symbol segment, which join it.
    tail = air.FrameFormat(symbol_rate=9600, num_slots=2, slot_length=128, guard=4, rows=6,
                           cols=7, replicas=2, sync=air.STANDARD_SYNC)
    yield "seg_tail", burst_case(rng, tail, (0, 1), 1, {"seg": 3}, esn0_db=25.0)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=OUT)
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    names = []
    for name, case in cases(rng):
        vectors.write_can_case(os.path.join(args.out, name), *case)
        names.append(name)
    with open(os.path.join(args.out, "cases.txt"), "w") as out:
        out.write("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
