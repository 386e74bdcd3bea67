import argparse
import os
import sys
import time
from dataclasses import replace

for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np

from . import air, float_rx, traffic

MAX_JOBS = 3
FADING_SEGMENT = 3


def standard_format(replicas=2):
    return air.FrameFormat(replicas=replicas)


def settings_from(args, **changes):
    settings = float_rx.Settings(threshold=args.threshold, max_passes=args.passes,
                                 segment=args.segment, iterations=args.iterations,
                                 sync_gain=args.sync_gain, true_replica=args.true_replica,
                                 twin_segment=args.twin_segment, adjacent=args.adjacent)
    return replace(settings, **changes)


def frame_rng(seed, index):
    return np.random.default_rng([seed, index])


def run_frames(work, args, count):
    jobs = max(1, min(args.jobs, MAX_JOBS))
    tasks = [(args, index) for index in range(count)]
    if jobs == 1:
        return [work(task) for task in tasks]
    from multiprocessing import Pool
    with Pool(jobs) as pool:
        return pool.map(work, tasks, chunksize=max(1, count // (4 * jobs)))


def delivered_bursts(result, draw):
    """(indices of the draw's bursts delivered, deliveries matching no burst)."""
    found, stray = set(), 0
    for item in result.delivered:
        for index, burst in enumerate(draw.bursts):
            if np.array_equal(burst.payload, item.payload):
                found.add(index)
                break
        else:
            stray += 1
    return found, stray


def db(value):
    return 10 * np.log10(value) if value > 0 else float("-inf")


# CANCELLATION RESIDUAL

def residual_frame(task):
    """One burst alone in a frame. The receiver runs on the noisy frame, and its
    regenerated waves are subtracted from the noiseless copy of the same frame.
    The residual power is summed over the burst's span (first symbol - 4 to last
    symbol + 4) and divided by the noiseless burst's power over the same span."""
    args, index = task
    fmt = standard_format(replicas=1)
    rng = frame_rng(args.seed, index)
    slot = int(rng.integers(fmt.num_slots))
    burst = traffic.make_burst(fmt, rng, [slot], fading=args.channel == "fading")
    frame = traffic.synthesize_stored(traffic.FrameDraw(fmt, [burst], burst.gain is not None),
                                      rng, esn0_db=args.esn0)
    result = float_rx.receive(fmt, frame.samples, settings_from(args))
    found, _ = delivered_bursts(result, frame.draw)
    if not found:
        return None
    left = frame.clean.copy()
    for cancellation in result.cancellations:
        float_rx.subtract(left, cancellation.first, cancellation.wave)
    start = burst.start(fmt, 0)
    lo = max(int(np.ceil(air.STORED_SPS * (start - float_rx.MF_SPAN))), 0)
    hi = min(int(np.floor(air.STORED_SPS * (start + burst.a.size - 1 + float_rx.MF_SPAN))) + 1,
             fmt.frame_samples)
    estimate = result.cancellations[0].estimate
    power = np.sum(np.abs(frame.clean[lo:hi]) ** 2)
    split = min(max(int(round(air.STORED_SPS * (start + fmt.sync_length - 0.5))), lo), hi)
    return (np.sum(np.abs(left[lo:hi]) ** 2) / power, estimate.timing - start,
            estimate.offset - burst.offset, np.sum(np.abs(left[lo:split]) ** 2) / power)


def residual(args):
    outcomes = run_frames(residual_frame, args, args.bursts)
    kept = [o for o in outcomes if o is not None]
    ratios = np.array([o[0] for o in kept])
    timing = np.array([o[1] for o in kept])
    offset = np.array([o[2] for o in kept])
    sync_part = np.array([o[3] for o in kept])
    print("bursts %d, decoded and cancelled %d" % (len(outcomes), len(kept)))
    print("residual mean %.1f dB, 99th percentile %.1f dB, worst %.1f dB"
          % (db(np.mean(ratios)), db(np.percentile(ratios, 99)), db(np.max(ratios))))
    print("of the mean, up to the sync word's end %.1f dB, from there %.1f dB"
          % (db(np.mean(sync_part)), db(np.mean(ratios - sync_part))))
    print("timing error rms %.4f symbol, 99th percentile of |error| %.4f"
          % (np.sqrt(np.mean(timing ** 2)), np.percentile(np.abs(timing), 99)))
    print("offset error rms %.2e cycles/symbol" % np.sqrt(np.mean(offset ** 2)))
    return ratios


# TWO BURSTS IN ONE SLOT

def collision_frame(task):
    """Every slot holds a strong and a weak burst of one replica each."""
    args, index = task
    fmt = standard_format(replicas=1)
    rng = frame_rng(args.seed, index)
    bursts = []
    for slot in range(fmt.num_slots):
        strong = traffic.make_burst(fmt, rng, [slot], power_db=args.gap)
        if args.close:
            delta = np.clip(strong.delta + rng.uniform(-0.25, 0.25), -fmt.guard, fmt.guard)
            offset = np.clip(strong.offset + rng.uniform(-0.03, 0.03), -traffic.MAX_OFFSET,
                             traffic.MAX_OFFSET)
            weak = traffic.make_burst(fmt, rng, [slot], delta=delta, offset=offset)
        else:
            weak = traffic.make_burst(fmt, rng, [slot])
        bursts += [strong, weak]
    frame = traffic.synthesize_stored(traffic.FrameDraw(fmt, bursts), rng, ebn0_db=args.ebn0)
    result = float_rx.receive(fmt, frame.samples, settings_from(args))
    found, stray = delivered_bursts(result, frame.draw)
    slots = [(2 * s in found, 2 * s + 1 in found) for s in range(fmt.num_slots)]
    return slots, stray


def collision(args):
    outcomes = run_frames(collision_frame, args, args.frames)
    slots = [s for o in outcomes for s in o[0]]
    both = sum(1 for strong, weak in slots if strong and weak)
    print("slots %d, both delivered %d (%.2f%%), strong only %d, weak only %d, stray deliveries %d"
          % (len(slots), both, 100.0 * both / len(slots),
             sum(1 for s, w in slots if s and not w), sum(1 for s, w in slots if w and not s),
             sum(o[1] for o in outcomes)))
    return both, len(slots)


# THROUGHPUT

def throughput_frame(task):
    args, index = task
    fmt = standard_format(replicas=2)
    rng = frame_rng(args.seed, index)
    draw = traffic.draw_frame(fmt, rng, args.load, fading=args.channel == "fading")
    frame = traffic.synthesize_stored(draw, rng, ebn0_db=args.ebn0)
    counts = []
    for perfect in (False, True):
        settings = settings_from(args)
        if perfect:
            settings = replace(settings, perfect=True, true_replica="")
        result = float_rx.receive(fmt, frame.samples, settings, frame)
        found, stray = delivered_bursts(result, draw)
        counts.append((len(found), stray))
    return len(draw.bursts), counts


def throughput(args):
    outcomes = run_frames(throughput_frame, args, args.frames)
    slots = args.frames * standard_format().num_slots
    sent = sum(o[0] for o in outcomes)
    real = sum(o[1][0][0] for o in outcomes)
    ideal = sum(o[1][1][0] for o in outcomes)
    print("load %.2f, %s, frames %d, bursts sent %d" % (args.load, args.channel, args.frames, sent))
    print("throughput %.4f (SIC), %.4f (perfect cancellation), ratio %.1f%%, stray %d and %d"
          % (real / slots, ideal / slots, 100.0 * real / ideal if ideal else float("nan"),
             sum(o[1][0][1] for o in outcomes), sum(o[1][1][1] for o in outcomes)))
    return real, ideal


# NOISE ALONE

def noise_frame(task):
    args, index = task
    fmt = standard_format(replicas=2)
    rng = frame_rng(args.seed, index)
    frame = traffic.synthesize_stored(traffic.FrameDraw(fmt, []), rng, esn0_db=0.0)
    result = float_rx.receive(fmt, frame.samples, settings_from(args))
    return result.candidates, len(result.delivered), result.crc_failures, result.header_failures


def noise(args):
    outcomes = np.array(run_frames(noise_frame, args, args.frames))
    slots = args.frames * standard_format().num_slots
    candidates, deliveries = outcomes[:, 0].sum(), outcomes[:, 1].sum()
    print("slots %d, candidates %d (%.2e a slot), deliveries %d, CRC failures %d, "
          "header failures %d" % (slots, candidates, candidates / slots, deliveries,
                                  outcomes[:, 2].sum(), outcomes[:, 3].sum()))
    return candidates, deliveries, slots


# COMMAND LINE

def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m rdm_model.ra.measure")
    parser.add_argument("name", choices=("residual", "collision", "throughput", "noise"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1, help="processes, at most 3")
    parser.add_argument("--channel", choices=("awgn", "fading"), default="awgn")
    parser.add_argument("--esn0", type=float, default=30.0, help="residual: Es/N0 in dB")
    parser.add_argument("--ebn0", type=float, default=14.0,
                        help="Eb/N0 of the weaker or mean burst")
    parser.add_argument("--bursts", type=int, default=300, help="residual: bursts")
    parser.add_argument("--frames", type=int, default=20)
    parser.add_argument("--gap", type=float, default=15.0, help="collision: strong over weak, dB")
    parser.add_argument("--close", action="store_true",
                        help="collision: weak within 0.25 symbol and 0.03 Rs of the strong")
    parser.add_argument("--load", type=float, default=0.5, help="throughput: bursts a slot")
    parser.add_argument("--threshold", type=float, default=float_rx.DEFAULT_THRESHOLD)
    parser.add_argument("--passes", type=int, default=float_rx.DEFAULT_PASSES)
    parser.add_argument("--segment", type=int, default=None,
                        help="s, default 7 on AWGN and 3 under fading")
    parser.add_argument("--iterations", type=int, default=float_rx.DEFAULT_ITERATIONS)
    parser.add_argument("--sync-gain", action="store_true",
                        help="give the sync word gain segments of its own")
    parser.add_argument("--true-replica", choices=("own", "twin"), default="",
                        help="cancel that replica from the true channel, for diagnosis")
    parser.add_argument("--twin-segment", type=int, default=None, help="s of the twin's gain track")
    parser.add_argument("--adjacent", action="store_true",
                        help="re-estimate from adjacent segment means in two passes")
    args = parser.parse_args(argv)
    if args.segment is None:
        args.segment = FADING_SEGMENT if args.channel == "fading" else float_rx.DEFAULT_SEGMENT

    began = time.time()
    globals()[args.name](args)
    print("%.0f s" % (time.time() - began))


if __name__ == "__main__":
    sys.exit(main())
