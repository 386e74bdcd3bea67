import argparse
import dataclasses
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cases  # noqa: E402
from cases import Case, CarrierPlan, first_marks, fmt_of  # noqa: E402
from rdm_model.ra import traffic  # noqa: E402

IRQ_COMMIT_REFUSED = 1 << 1


def pool_refusal(rng):
    fmt = fmt_of(replicas=1)
    burst = traffic.make_burst(fmt, rng, (2,))
    plan = CarrierPlan(0, fmt, -10000.0, -24.0, [None, [burst]], settings=dict(i_max=2))
    return Case("pool_refusal", [plan], first_marks([plan]), ebn0_db=20.0,
                notes="a commit whose quota exceeds the pool by one page is refused before "
                      "the carrier's own set is committed")


def locked_bank(rng):
    fmt = fmt_of(replicas=1)
    burst = traffic.make_burst(fmt, rng, (1,))
    plan = CarrierPlan(0, fmt, 25000.0, -24.0, [None, [burst]], settings=dict(i_max=2))
    return Case("locked_bank", [plan], first_marks([plan]), ebn0_db=20.0,
                notes="a coefficient write to the bank of the set just committed is refused")


def program_with_refusal(program):
    # The refused commit goes ahead of the first shadow write, with the carrier's own set but
    # a quota one page above the pool, so that the pool sum is the only rule it breaks.
    def program_for(case, cfgs, results, length, build, banks, numbers):
        lines = program(case, cfgs, results, length, build, banks, numbers)
        pages = cases.BUILDS[build]["pool"] // 16
        carrier, cfg = min(cfgs.items())
        base = cases.CAR_BASE + cases.CAR_STRIDE * carrier
        refused = dataclasses.replace(cfg, quota=pages + 1)
        words = refused.shadow_words()
        extra = [(0, "W", base + 4 * index, word) for index, word in enumerate(words)]
        extra.append((0, "W", cases.COMMAND, carrier | cases.COMMIT, 1))
        first = next(n for n, line in enumerate(lines) if line[1] == "W" and line[2] == base)
        lines[first:first] = extra
        return [line[:3] + (line[3] | IRQ_COMMIT_REFUSED,) if line[1] == "R" and
                line[2] == cases.IRQ_STATUS else line for line in lines]
    return program_for


def program_with_locked_write(program):
    # The write follows the commit, so the bank is locked by the pending set or by the active
    # one. The tap read back must still hold the value written before the commit.
    def program_for(case, cfgs, results, length, build, banks, numbers):
        lines = program(case, cfgs, results, length, build, banks, numbers)
        cfg = min(cfgs.items())[1]
        tap = cases.COEF_BASE + cases.COEF_STRIDE * cfg.bank
        written = next(line[3] for line in lines if line[1] == "W" and line[2] == tap)
        commit = next(n for n, line in enumerate(lines)
                      if line[1] == "W" and line[2] == cases.COMMAND)
        lines[commit + 1:commit + 1] = [(0, "W", tap, written ^ 1, 1), (0, "R", tap, written)]
        return lines
    return program_for


CASES = {"pool_refusal": (pool_refusal, program_with_refusal),
         "locked_bank": (locked_bank, program_with_locked_write)}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a top-level case on commit admission.")
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    rng = np.random.default_rng([args.seed, zlib.crc32(args.case.encode())])
    build_case, wrap = CASES[args.case]
    case = build_case(rng)
    cases.apb_program = wrap(cases.apb_program)
    errors, results = cases.write_case(args.out, case, rng)
    for carrier, result in sorted(results.items()):
        print("carrier %d: %d frames, %d packets" % (carrier, len(result.results),
                                                   len(result.packets)))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
