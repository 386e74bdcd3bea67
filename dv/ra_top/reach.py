import argparse
import os
import sys
import zlib

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

import cases  # noqa: E402
import host  # noqa: E402
from cases import Case, CarrierPlan, first_marks, fmt_of  # noqa: E402
from host import (ALIGN, Program, ScenarioError, banks_for, bursts_in, carrier_reg,  # noqa: E402
                  closing_reads, finish, input_frame, layout, one_carrier_plan, standard_host,
                  start_program)
from rdm_model.fixed.vectors import coefficient_banks  # noqa: E402
from rdm_model.ra import traffic  # noqa: E402
from rdm_model.ra.fixed import acc, admit, chain, seq, timeline  # noqa: E402
from rdm_model.ra.fixed.config import replace  # noqa: E402

DRAWS = 8             # draws of the two-candidate case before it gives up
FLUSH_EVERY = 2       # input samples between the flushes of a train
TRAIN = 400           # input samples of a train, longer than a step at either build's spacing


def flush_train(rng, builds):
    """Flushes of carrier 0 every FLUSH_EVERY samples over the first step of a frame in SIC, so
    that some land while the canceller rewrites the bank. The first flush ends the frame after
    that step, and the others find the frame marked or gone."""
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
    uncertain_reads(case, programs, ALIGN * ((marks[3] + cfg.offset - 256) // ALIGN))
    return case


def flush_queued(rng, builds):
    """Carrier 1 hands a frame over 16 input samples before carrier 0, and its first step runs
    the cancellation of a burst of 128 symbols. Carrier 0 is flushed while it waits for its
    first turn, so its frame leaves SIC as FLUSHED with no pass, between the steps of
    carrier 1."""
    if "large" not in builds:
        raise ScenarioError("flush_queued needs the large build")
    gap = 4096
    shape = dict(count=3, slots=2, slot_len=128, rows=13, cols=8, i_max=3)
    plan_0, fmt, cfg_0 = one_carrier_plan(rng, freq=-50000.0, lead=16, **shape)
    plan_1, _, cfg_1 = one_carrier_plan(rng, freq=50000.0, **shape)
    plan_0.frames = [(cfg_0, bursts_in(fmt, rng, [(0, 1)])) for _ in range(3)]
    plan_1.frames = [(cfg_1, bursts_in(fmt, rng, [(0, 1)])) for _ in range(3)]
    plan_1.carrier = 1
    plan_0.required[1] = []
    marks = layout([plan_0, plan_1], gap)
    end_0 = marks[2] + cfg_0.offset + input_frame(cfg_0)
    at = end_0 + timeline.MARGIN + 8
    p = Program("large")
    standard_host(p, [plan_0, plan_1], marks, gap)
    p.command(at, 0, commit=False, flush=True, sic_window=4 * ALIGN)
    programs = {"large": p}
    case = finish("flush_queued", [plan_0, plan_1], marks, programs, rng, gap, groups="tied",
                  closing=False)
    uncertain_reads(case, programs, ALIGN * ((marks[3] + cfg_0.offset - 256) // ALIGN))
    return case


def uncertain_reads(case, programs, quiet):
    """LAST_FRAME of carrier 0 at a quiet point after its one flushed frame, and the closing reads,
    with one alternative per step that the frame may have ended after."""
    line = case.lines[0]
    if len(line.uncertain) != 1:
        raise ScenarioError("the flushes met %d frames in SIC" % len(line.uncertain))
    options = line.uncertain[0].options
    for p in programs.values():
        values = []
        for a in range(len(options)):
            fake = timeline.Timeline(0, [f for f in line.frames if f.first_stamp < quiet],
                                     line.ends, dict(line.results))
            fake.uncertain = [timeline.Uncertain(line.uncertain[0].number, options)]
            values.append(timeline.last_frame(fake, [a])[0])
        p.read(quiet, carrier_reg(0, host.LAST_FRAME), values)
        closing_reads(p, case, len(case.samples), [[a] for a in range(len(options))])


def flush_pending(rng, builds):
    """A commit during a frame's collection waits in PENDING, and a FLUSH 256 input samples later
    takes it over: the frame is CUT and the set applies at once."""
    gap = 2048
    plan, fmt, cfg = one_carrier_plan(rng, count=3)
    other = replace(cfg, det_thr=196, i_max=3, seg=6)
    plan.frames[1] = (other, plan.frames[1][1])
    plan.frames[2] = (other, plan.frames[2][1])
    plan.required[0] = []
    marks = layout([plan], gap)
    inside = ALIGN * ((marks[1] + cfg.offset + input_frame(cfg) // 2) // ALIGN)
    programs = {}
    for build in builds:
        p = Program(build)
        start_program(p, banks_for([cfg]))
        p.set_carrier(0, 0, cfg)
        # the commit stays out of the host model, because the flush below takes it over
        p.shadow(inside, 0, other)
        p.write(inside, host.COMMAND, host.COMMIT, 0)
        p.read(inside, carrier_reg(0, host.STATE),
               admit.state_word(p.control, 0, collecting=True) & ~3 | admit.PENDING, 0)
        p.command(inside + 256, 0, commit=False, flush=True)
        programs[build] = p
    case = finish("flush_pending", [plan], marks, programs, rng, gap)
    statuses = [f.status for f in case.lines[0].frames]
    if statuses != [seq.RETUNE, seq.CUT, seq.DONE, seq.DONE]:
        raise ScenarioError("frame statuses %s" % statuses)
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


def two_decoded(rng):
    """Two bursts in slot 1 at delta -G and +G, 16 symbols apart, the later one 6 dB stronger.
    The weaker burst's sync word lies before the stronger burst, so the detector gives both as
    candidates of one visit. The stronger is decoded first, and its cancellation clears the
    weaker burst's payload for the second candidate. The draw is repeated until the model
    decodes both in that visit, and the case fails at generation if no draw does."""
    fmt = fmt_of(slot_len=64, guard=8, rows=4, cols=5, replicas=1, sync_len=16)
    for _ in range(DRAWS):
        early = traffic.make_burst(fmt, rng, (1,), delta=-fmt.guard)
        late = traffic.make_burst(fmt, rng, (1,), delta=fmt.guard, power_db=6.0)
        plan = CarrierPlan(0, fmt, 35000.0, -30.0, [None, [late, early]], settings=dict(i_max=2))
        case = Case("two_decoded", [plan], first_marks([plan]), ebn0_db=20.0,
                    notes="two bursts in one slot 16 symbols apart, both decoded in one visit")
        state = rng.bit_generator.state
        samples = cases.synthesize(case, rng)
        cfgs = {0: cases.carrier_set(plan, 0)}
        taps = {0: coefficient_banks()[cfgs[0].rate]}
        frame = chain.run(samples, case.marks, cfgs, taps)[0].results.get(1)
        if frame is not None and both_in_one_visit(frame):
            rng.bit_generator.state = state
            return case
    raise ScenarioError("no draw decodes both bursts in one visit")


def both_in_one_visit(frame):
    judged = iter(frame.judged)
    for _, slot, candidates in frame.visits:
        outcomes = [next(judged).outcome for _ in candidates]
        if outcomes == [acc.OK, acc.OK]:
            return True
    return False


CASES = {"flush_train": flush_train, "flush_queued": flush_queued, "flush_pending": flush_pending,
         "capped": capped}
# Cases of one stimulus for both builds, written as those of cases.py
STORED = {"two_decoded": two_decoded}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a host-driven top-level case that reaches "
                                                 "a cover point of the random-access demodulator.")
    parser.add_argument("--case", required=True, choices=sorted(CASES) + sorted(STORED))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--builds", default="large,small")
    args = parser.parse_args(argv)
    host.SEED = args.seed
    rng = np.random.default_rng([args.seed, zlib.crc32(args.case.encode())])
    try:
        if args.case in STORED:
            errors, _ = cases.write_case(args.out, STORED[args.case](rng), rng)
            return 1 if errors else 0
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
