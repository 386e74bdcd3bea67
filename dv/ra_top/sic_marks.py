import argparse
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cases  # noqa: E402
from cases import Case, CarrierPlan, first_marks, fmt_of  # noqa: E402
from rdm_model.ra import traffic  # noqa: E402


def twin_below(rng):
    # D and E collide at equal power in slots 0 and 1 and are never resolved. B, 3 dB below them,
    # is decoded in slot 3, so its cancellation marks its twin slot 1. Slot 0 is visited again
    # only if the cancellation also marks the slot below the twin.
    fmt = fmt_of()
    d = traffic.make_burst(fmt, rng, (0, 1), delta=-1.0, power_db=3.0)
    e = traffic.make_burst(fmt, rng, (0, 1), delta=1.5, power_db=3.0)
    b = traffic.make_burst(fmt, rng, (1, 3), delta=1.0)
    plan = CarrierPlan(0, fmt, 15000.0, -27.0, [None, [d, e, b]], settings=dict(i_max=3),
                       required=[None, [2]])
    return Case("twin_below", [plan], first_marks([plan]), ebn0_db=20.0,
                notes="B decoded in its upper slot; its twin's lower neighbour holds a pair "
                      "that is never resolved")


CASES = {"twin_below": twin_below}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a top-level case on SIC slot marking.")
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    rng = np.random.default_rng([args.seed, zlib.crc32(args.case.encode())])
    case = CASES[args.case](rng)
    errors, results = cases.write_case(args.out, case, rng)
    for carrier, result in sorted(results.items()):
        print("carrier %d: %d frames, %d packets" % (carrier, len(result.results),
                                                   len(result.packets)))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
