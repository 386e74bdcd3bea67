#!/usr/bin/env python3
"""Find a mutant's line in a tree and optionally write the mutated file.

locate.py ID ROOT            prints the line number that the row names in ROOT
locate.py ID ROOT OUT        also writes the mutated file to OUT
Exit status 3 means the row's line is gone: the file is missing or no line holds the old text.
"""
import sys
from pathlib import Path

TABLE = Path(__file__).resolve().parent / "mutants.tsv"
GONE = 3


def row(mutant):
    for text in TABLE.read_text().splitlines():
        fields = text.split("\t")
        if fields[0] == mutant and len(fields) >= 7:
            return fields
    raise SystemExit(f"no row {mutant} in the table")


def words(text):
    return " ".join(text.split())


def find_line(lines, number, old):
    """Index of the row's line: the drawn line if it still holds the old text, else the nearest
    line that does, since lines move when code above them changes. Runs of spaces count as one,
    because the formatter realigns a line without changing its code."""
    index = number - 1
    old = words(old)
    if index < len(lines) and words(lines[index]) == old:
        return index
    matches = [position for position, text in enumerate(lines) if words(text) == old]
    if not matches:
        return None
    return min(matches, key=lambda position: abs(position - index))


def main():
    mutant, root = sys.argv[1], Path(sys.argv[2])
    _, file, number, old, new = row(mutant)[:5]
    path = root / file
    if not path.exists():
        print(f"{file} is gone")
        return GONE
    lines = path.read_text().split("\n")
    index = find_line(lines, int(number), old)
    if index is None:
        print(f"line {number} of {file} is gone")
        return GONE
    print(index + 1)
    if len(sys.argv) > 3:
        text = lines[index]
        lines[index] = text[:len(text) - len(text.lstrip())] + new
        Path(sys.argv[3]).write_text("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
