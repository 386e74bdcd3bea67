#!/usr/bin/env bash
# Usage: run.sh ID WORK_DIR RESULT
# Puts mutant ID into a copy of the tree, runs its catching bench in Verilator and writes
# "mutants/ID PASS killed ..." or "mutants/ID FAIL survived ...". A build error or a time-out is no kill.
set -u
id=$1
work=$(mkdir -p "$2" && cd "$2" && pwd)
result=$3
root=$(cd "$(dirname "$0")/../.." && pwd)

mkdir -p "$(dirname "$result")"
report() {
  echo "mutants/$id $1" > "$result"
}

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { report "FAIL no row $id in the table"; exit 0; }
# Fields are read one by one because the new text may be empty, and read would merge the tabs.
field() { printf '%s\n' "$row" | awk -F'\t' -v n="$1" '{ print $n }'; }
file=$(field 2)
line=$(field 3)
old=$(field 4)
new=$(field 5)
bench=$(field 6)

# COPY AND APPLY
rm -rf "$work"
mkdir -p "$work/tree"
tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work/tree" -xf -
MUTANT_FILE="$work/tree/$file" MUTANT_LINE="$line" MUTANT_OLD="$old" MUTANT_NEW="$new" python3 - <<'PY' || { report "FAIL stale row: line $line of $file no longer holds the old text"; exit 0; }
import os
path = os.environ["MUTANT_FILE"]
number = int(os.environ["MUTANT_LINE"]) - 1
lines = open(path).read().split("\n")
# A line that moved since the draw is found again by its text, the nearest copy first.
if number >= len(lines) or lines[number].strip() != os.environ["MUTANT_OLD"]:
    matches = [index for index, line in enumerate(lines) if line.strip() == os.environ["MUTANT_OLD"]]
    if not matches:
        raise SystemExit(1)
    number = min(matches, key=lambda index: abs(index - number))
text = lines[number]
lines[number] = text[:len(text) - len(text.lstrip())] + os.environ["MUTANT_NEW"]
open(path, "w").write("\n".join(lines))
PY

# RUN THE CATCHING BENCH
if [ ! -f "$work/tree/dv/tb/$bench/files.f" ]; then
  report "FAIL no bench dv/tb/$bench to run"
  exit 0
fi
make -C "$work/tree" -s -k BUILD="$work/build" TESTS="$bench" SIMS=verilator test > "$work/run.log" 2>&1

if ! grep -qx ok "$work/build/test/$bench/verilator.stamp" 2>/dev/null; then
  report "FAIL build error, which is no kill"
elif grep -h " FAIL " "$work/build/results/test/$bench/"*.result | grep -qv "time-out"; then
  report "PASS killed by $bench: $(grep -h " FAIL " "$work/build/results/test/$bench/"*.result | grep -v time-out | head -1)"
elif grep -qh " FAIL " "$work/build/results/test/$bench/"*.result; then
  report "FAIL time-out in $bench, which is no kill"
else
  report "FAIL survived $bench"
fi
