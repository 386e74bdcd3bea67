#!/usr/bin/env bash
# Usage: run.sh ID WORK_DIR RESULT
# Puts mutant ID into a copy of the tree, runs its catching bench in Verilator and writes
# "mutants/ID PASS killed ...", "mutants/ID FAIL survived ..." or "mutants/ID GONE ...". A build
# error or a wall-clock time-out is no kill; a failure that the bench reports, its cycle watchdog
# included, is.
set -u
id=$1
work=$(mkdir -p "$2" && cd "$2" && pwd)
result=$3
root=$(cd "$(dirname "$0")/../.." && pwd)

mkdir -p "$(dirname "$result")"
start=$(date +%s)
report() {
  echo "mutants/$id $1 ($(( $(date +%s) - start )) s)" > "$result"
}

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { report "FAIL no row $id in the table"; exit 0; }
# Fields are read one by one because the new text may be empty, and read would merge the tabs.
field() { printf '%s\n' "$row" | awk -F'\t' -v n="$1" '{ print $n }'; }
file=$(field 2)
bench=$(field 6)

# COPY AND APPLY
# A row whose line is gone is reported as such: it is neither a kill nor a survivor, and it
# leaves the table.
rm -rf "$work"
mkdir -p "$work/tree"
tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work/tree" -xf -
where=$(python3 "$root/dv/mutants/locate.py" "$id" "$work/tree" "$work/tree/$file")
case $? in
  0) ;;
  3) report "GONE $where, so the row leaves the table"; exit 0 ;;
  *) report "FAIL cannot apply the row: $where"; exit 0 ;;
esac

# RUN THE CATCHING BENCH
if [ ! -f "$work/tree/dv/tb/$bench/files.f" ]; then
  report "FAIL no bench dv/tb/$bench to run"
  exit 0
fi
make -C "$work/tree" -s -k BUILD="$work/build" TESTS="$bench" SIMS=verilator test > "$work/run.log" 2>&1

if ! grep -qx ok "$work/build/test/$bench/verilator.stamp" 2>/dev/null; then
  report "FAIL build error, which is no kill"
elif grep -h " FAIL " "$work/build/results/test/$bench/"*.result | grep -qv "time-out"; then
  report "PASS killed at line $where by $bench: $(grep -h " FAIL " "$work/build/results/test/$bench/"*.result | grep -v time-out | head -1)"
elif grep -qh " FAIL " "$work/build/results/test/$bench/"*.result; then
  report "FAIL time-out in $bench, which is no kill"
elif [ -f "$root/dv/mutants/$id/$id.sby" ]; then
  # A survivor with a proof of its own: the proof runs every time, and the row stays a
  # survivor, listed with the proof's assumption in the known issues.
  proofs=""
  for task in $(sed -n '/^\[tasks\]/,/^\[/{/^[a-z_]/p}' "$root/dv/mutants/$id/$id.sby"); do
    if (cd "$root" && timeout 600 sby -f -d "$work/proof_$task" "dv/mutants/$id/$id.sby" "$task") \
        > "$work/proof_$task.log" 2>&1; then
      proofs="$proofs $task proved"
    else
      proofs="$proofs $task NOT proved"
    fi
  done
  report "FAIL survived $bench (line $where); $id.sby:$proofs"
else
  report "FAIL survived $bench (line $where)"
fi
