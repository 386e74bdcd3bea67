#!/usr/bin/env python3
"""Merge Verilator coverage per build, write the report, and write one result line per figure and
per cover point for the summary, which fails on a failure not listed as a known issue."""
import argparse
import fnmatch
import re
import subprocess
import sys
import tempfile
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
UNITS = ["common", "chan", "pwr", "tim", "ddet", "frm", "dec", "ctrl", "out", "top"]
RA_UNITS = ["common", "ra_fcol", "ra_fbuf", "ra_seq", "ra_det", "ra_dem", "ra_acc", "ra_can", "ra_ctrl",
            "ra_top"]
COVER_FILES = "rtl/*/rdm_*_cov.sv"
RA_COVER_FILES = "dv/coverage/rdm_ra_*_cov.sv"
# The random-access sections count the block's own RTL, and the demodulator's sections the rest.
# The units that the block reuses are measured in the demodulator's sections.
RA_RTL = ("rtl/ra_*", "rtl/common/rdm_ra_*")
BRANCH_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def function_span(file, name):
    """First and last line of function NAME in FILE, or None."""
    first = None
    for number, text in enumerate(Path(file).read_text().splitlines(), 1):
        if first is None and re.search(rf"\bfunction\b.*\b{name}\s*\(", text):
            first = number
        elif first is not None and re.search(r"\bendfunction\b", text):
            return first, number
    return None


def read_exclusions(path):
    """Lines of 'PATTERN[:FIRST[-LAST] | @FUNCTION] reason'. PATTERN is a file or a glob, and
    without a line range or function it excludes whole files."""
    rules = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        target, _, reason = text.partition(" ")
        match = re.fullmatch(r"([\w./*-]+?)(?::(\d+)(?:-(\d+))?|@(\w+))?", target)
        if not match or not reason.strip():
            raise SystemExit(f"coverage: {path}:{number} is not 'FILE[:LINE[-LINE]|@FUNCTION] reason'")
        files = [str(name) for name in Path().glob(match.group(1))]
        if not files:
            raise SystemExit(f"coverage: {path}:{number} matches no file: {match.group(1)}")
        if match.group(4):
            span = function_span(files[0], match.group(4)) if len(files) == 1 else None
            if span is None:
                raise SystemExit(f"coverage: {path}:{number} names no function {match.group(4)} in one file")
            rules.append((files[0], *span))
            continue
        first = int(match.group(2)) if match.group(2) else 0
        last = int(match.group(3) or match.group(2) or 10**9)
        rules.append((match.group(1), first, last))
    return rules


def excluded(rules, file, line):
    return any(fnmatch.fnmatchcase(file, name) and first <= line <= last for name, first, last in rules)


def span_lines(span, start):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {start}


def read_points(path):
    """Yield (fields, count) of every point of a coverage file."""
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise SystemExit(f"coverage: {path}:{number} cannot be parsed")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        yield fields, int(match.group(2))


def readable(files, problems):
    """The files that hold at least one point and parse throughout; the others are problems."""
    good = []
    for name in files:
        try:
            points = sum(1 for _ in read_points(name))
        except (SystemExit, ValueError) as error:
            problems.append(f"cannot read counts {name}: {error}")
            continue
        if points:
            good.append(name)
        else:
            problems.append(f"no points in counts {name}")
    return good


def merge(files, work, name):
    merged = Path(work) / f"{name}.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)], check=True,
                   stdout=subprocess.DEVNULL)
    return merged


def in_ra(file):
    return any(fnmatch.fnmatchcase(file, pattern) for pattern in RA_RTL)


def tally(merged, rules, ra):
    """Per unit: line and branch points, folded over instances, with their hits. ra selects the
    random-access block's RTL and cover points, or else the demodulator's."""
    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in read_points(merged):
        file, kind, comment = fields["f"], fields.get("t"), fields.get("o", "")
        start = int(fields.get("l", 0))
        if kind != "user" and excluded(rules, file, 0):  # whole files only
            continue
        if kind == "user":
            if fnmatch.fnmatchcase(file, RA_COVER_FILES if ra else COVER_FILES):
                covers[(file, start, comment)] += count
            continue
        if file.startswith("/"):
            continue  # the simulator's own library
        if not file.startswith("rtl/"):
            raise SystemExit(f"coverage: {file} is neither RTL nor excluded")
        if in_ra(file) != ra:
            continue
        for line in span_lines(fields.get("S", ""), start):
            if not excluded(rules, file, line):
                lines[(file, line)] += count
        if (kind == "branch" or comment in BRANCH_COMMENTS) and not excluded(rules, file, start):
            branches[(file, start, fields.get("n", ""), comment)] += count
    return lines, branches, covers


def unit_of(file):
    return file.split("/")[1]


def figures(points):
    total = defaultdict(int)
    hit = defaultdict(int)
    for key, count in points.items():
        unit = unit_of(key[0])
        total[unit] += 1
        hit[unit] += count > 0
    return total, hit


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--builds", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--ra-units", nargs="*", default=[])
    parser.add_argument("--top", nargs="+", action="append", default=[],
                        help="a build and the count files of its top-level runs")
    parser.add_argument("--ra-top", nargs="+", action="append", default=[],
                        help="a build of the random-access block and the count files of its runs")
    args = parser.parse_args()

    problems = []
    absent = []  # runs that wrote no counts, named so that a known failing run can be listed
    results = []
    rules = read_exclusions(args.exclusions)
    bench_files = {}
    for ra, names in ((False, args.units), (True, args.ra_units)):
        files = [Path(name) for name in names]
        for missing in [name for name in files if not name.exists()]:
            absent.append((f"{missing.parent.name}/{missing.stem}",
                           f"missing unit bench counts {missing}"))
        bench_files[ra] = readable([name for name in files if name.exists()], problems)

    report = ["Line and branch coverage of the RTL (make coverage)", ""]
    report.append(f"Target: {TARGET:.0f}% of lines and {TARGET:.0f}% of branches in each build.")
    report.append(f"Unit benches: {len(bench_files[False])} runs, merged into every build of the "
                  f"demodulator, and {len(bench_files[True])} runs, merged into every build of the "
                  f"random-access demodulator (ra_*), whose figures count its own RTL only.")
    all_covers = {}
    sections = [(False, item) for item in args.top] + [(True, item) for item in args.ra_top]
    with tempfile.TemporaryDirectory() as work:
        for ra, (build, *names) in sections:
            unit_files = bench_files[ra]
            top_files = [Path(name) for name in names]
            for missing in [name for name in top_files if not name.exists()]:
                absent.append((f"{build}/{missing.stem}", f"missing top-level counts {missing}"))
            top_files = readable([name for name in top_files if name.exists()], problems)
            if not top_files and not unit_files:
                problems.append(f"{build}: no counts at all")
                continue
            merged = merge(unit_files + top_files, work, build)
            lines, branches, covers = tally(merged, rules, ra)
            line_total, line_hit = figures(lines)
            branch_total, branch_hit = figures(branches)
            for key, count in covers.items():
                all_covers.setdefault(key, {})[build] = count

            report += ["", f"Build {build}", "-" * (6 + len(build)), "",
                       f"Top-level runs: {len(top_files)}", "",
                       f"{'unit':8} {'lines':>14} {'line %':>7} {'branches':>14} {'branch %':>8}"]
            order = RA_UNITS if ra else UNITS
            for unit in order + sorted(set(line_total) - set(order)):
                if unit in line_total or unit in branch_total:
                    report.append(f"{unit:8} {line_hit[unit]:>6} / {line_total[unit]:<5} "
                                  f"{percent(line_hit[unit], line_total[unit]):>7.1f} "
                                  f"{branch_hit[unit]:>6} / {branch_total[unit]:<5} "
                                  f"{percent(branch_hit[unit], branch_total[unit]):>8.1f}")
            lines_all = percent(sum(line_hit.values()), sum(line_total.values()))
            branches_all = percent(sum(branch_hit.values()), sum(branch_total.values()))
            report.append(f"{'total':8} {sum(line_hit.values()):>6} / {sum(line_total.values()):<5} "
                          f"{lines_all:>7.1f} {sum(branch_hit.values()):>6} / {sum(branch_total.values()):<5} "
                          f"{branches_all:>8.1f}")
            for name, figure in (("lines", lines_all), ("branches", branches_all)):
                verdict = "PASS" if figure >= TARGET else f"FAIL under {TARGET:.0f}%:"
                results.append(f"coverage/{build}/{name} {verdict} {figure:.1f}%")

            holes = sorted({key[:2] for key, count in branches.items() if count == 0})
            report += ["", "Branches not taken:"]
            report += [f"  {file}:{line}" for file, line in holes] or ["  none"]

    builds = [build for build, *_ in args.top + args.ra_top]
    for build in args.builds.split():
        if build not in builds:
            problems.append(f"{build}: no section for this build")
    report += ["", "Cover points", "------------", ""]
    report.append(f"{'point':56} " + " ".join(f"{build:>8}" for build in builds))
    if not all_covers:
        problems.append("no cover points in the counts")
    for (file, line, name), counts in sorted(all_covers.items()):
        label = f"{Path(file).stem}.{name or line}"
        report.append(f"{label:56} " + " ".join(f"{counts.get(build, '-'):>8}" for build in builds))
        verdict = "PASS" if any(counts.values()) else f"FAIL never hit ({file}:{line})"
        results.append(f"coverage/cover/{label} {verdict}")

    results += [f"coverage/counts FAIL {problem}" for problem in problems]
    results += [f"coverage/counts/{name} FAIL {problem}" for name, problem in absent]
    report += ["", "Results", "-------", ""] + results
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(report) + "\n")
    Path(args.results).parent.mkdir(parents=True, exist_ok=True)
    Path(args.results).write_text("\n".join(results) + "\n")
    print(f"coverage report in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
