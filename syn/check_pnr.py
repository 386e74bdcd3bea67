#!/usr/bin/env python3
"""Check the synthesis and layout reports of each unit against the sign-off targets."""
import math
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")


def figures(reports):
    values = {}
    signoff = reports / "signoff.rpt"
    if signoff.exists():
        for line in signoff.read_text().splitlines():
            fields = line.split()
            if len(fields) != 2:
                return None, f"unparsed line in {signoff}: {line!r}"
            values[fields[0]] = fields[1]
    drc = reports / "5_route_drc.rpt"
    if drc.exists():
        values["drc_violations"] = str(len(re.findall(r"^\s*violation type", drc.read_text(), re.M)))
    return values, ""


def worst_setup(report):
    if not report.exists():
        return None, f"missing {report}"
    # The setup figure is written first, and a hold figure would carry the same words.
    for line in report.read_text().splitlines():
        if line.startswith("worst slack"):
            fields = line.split()
            unparsed = f"unparsed line in {report}: {line!r}"
            try:
                slack = float(fields[2])
            except (IndexError, ValueError):
                return None, unparsed
            # An infinite slack means that no path was timed.
            if not math.isfinite(slack):
                return None, unparsed
            return slack, f"worst_slack={fields[2]}"
    return None, f"no worst slack in {report}"


def check_synthesis(build, bounds):
    passed = failed = 0
    for item in bounds:
        unit, _, bound = item.partition("=")
        slack, text = worst_setup(build / unit / "synth" / "slack.rpt")
        verdict = slack is not None and slack >= float(bound)
        print(f"pnr/{unit}/synth_setup {'PASS' if verdict else 'FAIL'} {text} bound={bound}")
        passed += verdict
        failed += not verdict
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not bounds else 0


def main():
    if sys.argv[1] == "--synth":
        return check_synthesis(Path(sys.argv[2]), sys.argv[3:])
    build, units = Path(sys.argv[1]), sys.argv[2:]
    checks = [("routed_nets", ("unrouted_nets", "wiring_faults"), lambda v: v == 0),
              ("drc", ("drc_violations",), lambda v: v == 0)]
    for corner in CORNERS:
        checks.append((f"setup_{corner}", (f"setup_slack_{corner}",), lambda v: v >= 0))
        checks.append((f"hold_{corner}", (f"hold_slack_{corner}",), lambda v: v >= 0))

    passed = failed = 0
    for unit in units:
        reports = build / unit / "flow" / "reports" / "ihp-sg13g2" / f"rdm_{unit}" / "base"
        values, error = figures(reports)
        for check, keys, rule in checks:
            if values is None:
                verdict, text = False, error
            elif any(key not in values for key in keys):
                missing = [key for key in keys if key not in values]
                verdict, text = False, f"missing {' '.join(missing)}"
            else:
                try:
                    numbers = [float(values[key]) for key in keys]
                except ValueError:
                    verdict, text = False, "unparsed " + " ".join(values[key] for key in keys)
                else:
                    verdict = all(rule(number) for number in numbers)
                    text = " ".join(f"{key}={values[key]}" for key in keys)
            print(f"pnr/{unit}/{check} {'PASS' if verdict else 'FAIL'} {text}")
            passed += verdict
            failed += not verdict
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not units else 0


if __name__ == "__main__":
    sys.exit(main())
