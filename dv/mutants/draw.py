#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to mutants.tsv.

draw.py [--units U,..]              adds rows until the units hold 30, half of them control logic
draw.py [--units U,..] COUNT [KIND] adds COUNT rows, half of each kind, or all of KIND (control or
                                    datapath)
draw.py --prune                     takes out the rows whose line is gone from the RTL

Without --units the draw is over the demodulator's units. RA_UNITS are the random-access
demodulator's, whose rows name a unit bench or a top-level case as ra_top_CASE_BUILD.
"""
import re
import subprocess
import sys
from pathlib import Path

from locate import find_line

ROOT = Path(__file__).resolve().parents[2]
TOTAL = 30
TABLE = ROOT / "dv/mutants/mutants.tsv"
SEED = ROOT / "dv/mutants/shuf.seed"
UNITS = ["chan", "pwr", "tim", "ddet", "frm", "dec", "ctrl", "out"]
RA_UNITS = ["ra_fcol", "ra_fbuf", "ra_seq", "ra_det", "ra_dem", "ra_acc", "ra_can", "ra_ctrl"]
BENCHES = {"ctrl": "ctrl_out", "out": "ctrl_out"}
RA_CASES_MK = ROOT / "dv/ra_top/ra_top.mk"

# RA top-level case for a line: the first rule that matches the line, else the unit's own. The
# large build runs every case, so it is the one taken.
RA_CASE_RULES = [
    (r"twin|replica|dirty|touch|marked|span|visit", "twin_frees"),
    (r"i_max|iter|cancel|\bcan_|regen|residual|quota", "strong_weak"),
    (r"offset|lead|retune|mark|inject|frame_number", "long_offset"),
    (r"guard|num_slots|slot_len|edge", "edges_short"),
    (r"rows|cols|dil_|interleav|block", "largest_block"),
    (r"thr\b|threshold|energy|noise", "noise"),
    (r"\bcar\b|_car\b|\bcar_|carrier|bank|rate|turn|rr_", "all_carriers"),
]
RA_UNIT_CASES = {"ra_fcol": "all_carriers", "ra_fbuf": "strong_weak", "ra_seq": "twin_frees",
                 "ra_dem": "all_carriers", "ra_acc": "twin_frees", "ra_ctrl": "all_carriers"}
RA_BUILD = "large"
CONTROL_WORDS = re.compile(r"valid|ready|state|_en\b|\ben\b|req|gnt|ack|cnt|count|full|empty|flush|"
                           r"apply|park|busy|done|last|start|rst|sel|grant|pending")


def enum_members():
    groups = []
    for path in [ROOT / "rtl/common/rdm_pkg.sv", ROOT / "rtl/common/rdm_ra_pkg.sv",
                 *sorted(ROOT.glob("rtl/*/*.sv"))]:
        for body in re.findall(r"typedef\s+enum[^{]*\{([^}]*)\}", path.read_text(), re.S):
            names = re.findall(r"\b([A-Z][A-Z0-9_]*)\s*(?:=|,|$)", body.strip())
            if len(names) > 1:
                groups.append((path.relative_to(ROOT), names))
    return groups


def condition_span(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return match.end(), index
    return None


def invert_condition(text, _context, _path):
    span = condition_span(text)
    if span:
        start, end = span
        return text[:start] + "!(" + text[start:end] + ")" + text[end:]
    return None


def swap_add_sub(text, _context, _path):
    if " + " in text:
        return text.replace(" + ", " - ", 1)
    if " - " in text:
        return text.replace(" - ", " + ", 1)
    return None


def off_by_one(text, _context, _path):
    match = re.search(r"(\d+)'d(\d+)|(?<![\w'.])(\d+)(?![\w'.:])(?![^\[]*\])", text)
    if not match:
        return None
    if match.group(1):
        return text[:match.start()] + f"{match.group(1)}'d{int(match.group(2)) + 1}" + text[match.end():]
    return text[:match.start()] + str(int(match.group(3)) + 1) + text[match.end():]


def change_comparison(text, _context, _path):
    for old, new in ((" == ", " != "), (" != ", " == "), (" < ", " <= "), (" >= ", " > "), (" > ", " >= ")):
        if old in text:
            return text.replace(old, new, 1)
    return None


def drop_reset_assignment(text, context, _path):
    if re.match(r"[\w.\[\]]+\s*<=\s*('0|'1|\d+'[bdh][0-9a-fA-F_]+|[A-Z][A-Z0-9_]*|\d+)\s*;", text) \
            and re.search(r"rst|reset", context):
        return ""
    return None


def swap_enum_value(text, _context, path):
    # A member of the enum's own declaration is passed over, because a duplicate does not build.
    if re.fullmatch(r"[A-Z][A-Z0-9_]*\s*(=[^,]*)?,?", text):
        return None
    # Names such as ST_IDLE recur in several units, so the line's own file and folder come first.
    ranked = sorted(ENUMS, key=lambda group: (group[0] != path, group[0].parent != path.parent))
    for _, group in ranked:
        for index, name in enumerate(group):
            match = re.search(rf"\b{name}\b", text)
            if match:
                other = group[(index + 1) % len(group)]
                return text[:match.start()] + other + text[match.end():]
    return None


def swap_logic(text, _context, _path):
    if " && " in text:
        return text.replace(" && ", " || ", 1)
    if " || " in text:
        return text.replace(" || ", " && ", 1)
    return None


def flip_bit(text, _context, _path):
    for old, new in (("1'b1", "1'b0"), ("1'b0", "1'b1")):
        if old in text:
            return text.replace(old, new, 1)
    return None


OPERATORS = [invert_condition, swap_add_sub, off_by_one, change_comparison, drop_reset_assignment,
             swap_enum_value, swap_logic, flip_bit]
CONTROL_OPERATORS = {invert_condition, drop_reset_assignment, swap_enum_value}
ENUMS = enum_members()


def candidate_lines(units):
    lines = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.stem.endswith(("_chk", "_bind")):
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.strip()
                if code and not code.startswith("//") and not re.match(r"(module|endmodule|import|input|output|"
                                                                        r"parameter|localparam|logic|typedef)\b", code):
                    lines.append(f"{path.relative_to(ROOT)}:{number}")
    return lines


def ra_cases():
    text = RA_CASES_MK.read_text().replace("\\\n", " ") if RA_CASES_MK.exists() else ""
    match = re.search(rf"^RA_CASES_{RA_BUILD}\s*:=(.*)$", text, re.M)
    return match.group(1).split() if match else []


def catching_test(name, text):
    unit = name.split("/")[1]
    bench = BENCHES.get(unit, unit)
    if (ROOT / "dv/tb" / bench / "files.f").exists():
        return bench
    if unit not in RA_UNITS:
        return "top"
    cases = ra_cases()
    picks = [case for pattern, case in RA_CASE_RULES if re.search(pattern, text)] + [RA_UNIT_CASES[unit]]
    for case in picks:
        if case in cases:
            return f"ra_top_{case}_{RA_BUILD}"
    return "top"


def read_table():
    lines = TABLE.read_text().splitlines()
    rows = [line.split("\t") for line in lines if line and not line.startswith("#")]
    return lines, rows[0], rows[1:]


def line_gone(row):
    path = ROOT / row[1]
    return not path.exists() or find_line(path.read_text().split("\n"), int(row[2]), row[3]) is None


def prune():
    lines, _, rows = read_table()
    gone = {row[0] for row in rows if line_gone(row)}
    kept = [line for line in lines if line.split("\t")[0] not in gone]
    TABLE.write_text("\n".join(kept) + "\n")
    print(f"took out {len(gone)} rows whose line is gone: {' '.join(sorted(gone)) or 'none'}")


def main():
    args = sys.argv[1:]
    if args == ["--prune"]:
        prune()
        return
    units = UNITS
    if "--units" in args:
        at = args.index("--units")
        units = args[at + 1].split(",")
        del args[at:at + 2]
        unknown = [unit for unit in units if not (ROOT / "rtl" / unit).is_dir()]
        if unknown:
            raise SystemExit(f"no unit folder rtl/{unknown[0]}")
    _, _, rows = read_table()
    kinds = [row[6] for row in rows if row[1].split("/")[1] in units]
    if args:
        count = int(args[0])
        per_kind = {"control": count // 2, "datapath": count - count // 2}
        if len(args) > 1:
            per_kind = {"control": 0, "datapath": 0, args[1]: count}
    else:
        per_kind = {kind: max(0, TOTAL // 2 - kinds.count(kind)) for kind in ("control", "datapath")}
        count = sum(per_kind.values())
    # A line is drawn once: neither its place nor its text is drawn again.
    taken = {(row[1], row[2]) for row in rows} | {(row[1], row[3]) for row in rows}
    next_id = 1 + max([int(row[0][1:]) for row in rows] or [0])

    drawn = subprocess.run(["shuf", f"--random-source={SEED}"], input="\n".join(candidate_lines(units)) + "\n",
                           capture_output=True, text=True, check=True).stdout.split()
    added = []
    for entry in drawn:
        if len(added) == count:
            break
        name, number = entry.rsplit(":", 1)
        source = (ROOT / name).read_text().splitlines()
        text = source[int(number) - 1].strip()
        if (name, number) in taken or (name, text) in taken:
            continue
        context = " ".join(source[max(0, int(number) - 8):int(number) - 1])
        for step in range(len(OPERATORS)):
            operator = OPERATORS[(len(added) + step) % len(OPERATORS)]
            new = operator(text, context, Path(name))
            if new is not None and new != text:
                kind = "control" if operator in CONTROL_OPERATORS or CONTROL_WORDS.search(text) else "datapath"
                # Half of the table is control logic, so a line of a kind already full is passed over.
                if per_kind[kind] == 0:
                    break
                per_kind[kind] -= 1
                taken.add((name, text))
                added.append([f"m{next_id + len(added):02d}", name, number, text, new, catching_test(name, text),
                              kind, operator.__name__])
                break

    with TABLE.open("a") as table:
        for row in added:
            table.write("\t".join(row) + "\n")
    print(f"added {len(added)} rows to {TABLE.relative_to(ROOT)}: {' '.join(row[0] for row in added) or 'none'}")


if __name__ == "__main__":
    main()
