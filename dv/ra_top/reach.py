import argparse
import os
import sys
import zlib

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

import host  # noqa: E402
from host import (ALIGN, Program, ScenarioError, bursts_in, carrier_reg, closing_reads, finish,  # noqa: E402
                  input_frame, layout, one_carrier_plan, standard_host)
from rdm_model.ra.fixed import seq, timeline  # noqa: E402

FLUSH_EVERY = 2       # input samples between the flushes of a train
TRAIN = 400           # input samples of a train, longer than a step at either build's spacing


def flush_train(rng, builds):
    """Flushes of carrier 0 every FLUSH_EVERY samples over the first step of a frame in SIC, so
    that some land while the detector reads, while the demodulator reads and while the canceller
    rewrites the bank. The first flush ends the frame after that step, and the others find the
    frame marked or gone."""
    gap = 4096
    plan, fmt, cfg = one_carrier_plan(rng, count=3, i_max=3)
    plan.frames[1] = (cfg, bursts_in(fmt, rng, [(0, 2), (1, 3)]))
    plan.required[1] = []
    marks = layout([plan], gap)
    end_1 = marks[2] + cfg.offset + input_frame(cfg)
    first = end_1 + timeline.MARGIN + 8
    last = first + TRAIN
    window = last - end_1
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        for at in range(first, last, FLUSH_EVERY):
            if p.command(at, 0, commit=False, flush=True, sic_window=window) is not None:
                raise ScenarioError("a flush of the train was refused")
        programs[build] = p
    case = finish("flush_train", [plan], marks, programs, rng, gap, groups="tied", closing=False)
    line = case.lines[0]
    if len(line.uncertain) != 1:
        raise ScenarioError("the train met %d frames in SIC" % len(line.uncertain))
    options = line.uncertain[0].options
    quiet = ALIGN * ((marks[3] + cfg.offset - 256) // ALIGN)
    for build, p in programs.items():
        values = []
        for a in range(len(options)):
            fake = timeline.Timeline(0, [f for f in line.frames if f.first_stamp < quiet],
                                     line.ends, dict(line.results))
            fake.uncertain = [timeline.Uncertain(line.uncertain[0].number, options)]
            values.append(timeline.last_frame(fake, [a])[0])
        p.read(quiet, carrier_reg(0, host.LAST_FRAME), values)
        closing_reads(p, case, len(case.samples), [[a] for a in range(len(options))])
    return case


def capped(rng, builds):
    """I_MAX = 1: every frame with a cancellation ends CAPPED, because the cancellation marks
    its own slot again."""
    gap = 2048
    plan, fmt, cfg = one_carrier_plan(rng, count=2, i_max=1)
    marks = layout([plan], gap)
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        programs[build] = p
    case = finish("capped", [plan], marks, programs, rng, gap)
    ends = [r.status for _, r in sorted(case.lines[0].results.items())]
    if ends != [seq.CAPPED, seq.CAPPED]:
        raise ScenarioError("frames left SIC as %s" % ends)
    return case


CASES = {"flush_train": flush_train, "capped": capped}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a host-driven top-level case that reaches "
                                                 "a cover point of the random-access demodulator.")
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--builds", default="large,small")
    args = parser.parse_args(argv)
    host.SEED = args.seed
    rng = np.random.default_rng([args.seed, zlib.crc32(args.case.encode())])
    try:
        case = CASES[args.case](rng, args.builds.split(","))
    except (ScenarioError, timeline.TimelineError) as error:
        print("ERROR: %s" % error)
        return 1
    host.write_case(args.out, case)
    for line in case.truth:
        print(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
