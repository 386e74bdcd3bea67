#!/usr/bin/env python3
"""Check the layout reports of each unit against the sign-off targets."""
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


def main():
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
