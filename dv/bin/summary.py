#!/usr/bin/env python3
"""Sum result files into one line and fail on any failure not listed as a known issue."""
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

KNOWN_ISSUES = Path(__file__).resolve().parents[1] / "known_issues.txt"


def known_issues():
    issues = []
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                issues.append((key, reason.strip()))
    return issues


def junit_entries(path, prefix):
    entries = []
    for case in ET.parse(path).getroot().iter("testcase"):
        name = f"{prefix}/{case.get('classname')}.{case.get('name')}"
        failure = case.find("failure")
        error = case.find("error")
        if failure is not None or error is not None:
            entries.append((name, "FAIL", (failure if failure is not None else error).get("message", "")))
        elif case.find("skipped") is not None:
            entries.append((name, "SKIP", case.find("skipped").get("message", "")))
        else:
            entries.append((name, "PASS", ""))
    return entries


def read_results(paths):
    entries = []
    for path in map(Path, paths):
        if not path.exists():
            entries.append((str(path), "FAIL", "no result written"))
            continue
        lines = [line.split(" ", 2) for line in path.read_text().splitlines() if line.strip()]
        junit = path.with_suffix(".junit.xml")
        if junit.exists():
            cases = junit_entries(junit, lines[0][0] if lines else path.stem)
            entries.extend(cases)
            if lines and lines[0][1] != "PASS" and all(status != "FAIL" for _, status, _ in cases):
                entries.append((lines[0][0], "FAIL", " ".join(lines[0][2:])))
            continue
        for fields in lines:
            entries.append((fields[0], fields[1], " ".join(fields[2:])))
    return entries


def main():
    title, paths = sys.argv[1], sys.argv[2:]
    issues = known_issues()
    passed = failed = unexpected = 0
    print(f"== {title}")
    entries = read_results(paths)
    for name, status, note in entries:
        reason = next((why for key, why in issues if name.startswith(key)), None)
        if status == "PASS":
            passed += 1
            if reason is not None:
                print(f"  {name}: passes but is listed as a known issue ({reason})")
        elif status == "SKIP":
            print(f"  {name}: skipped ({note})")
        else:
            failed += 1
            if reason is None:
                unexpected += 1
                print(f"  {name}: {'FAILED' if status == 'FAIL' else status} {note}")
            else:
                print(f"  {name}: failed, known issue ({reason})")
    # Known issues run and fail as listed; they are reported above and counted apart, so
    # that the closing line counts the failures that fail the build.
    # Each result line ends with the wall-clock time of its run, "(N s)".
    times = sorted(((int(match.group(1)), name) for name, _, note in entries
                    if (match := re.search(r"\((\d+) s\)$", note))), reverse=True)
    if times:
        longest = ", ".join(f"{name} {seconds} s" for seconds, name in times[:5])
        print(f"run time {sum(seconds for seconds, _ in times)} s over {len(times)} results; longest: {longest}")
    known = failed - unexpected
    if known:
        print(f"{known} known issues failed as listed in dv/known_issues.txt")
    print(f"{passed} passed, {unexpected} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
