#!/usr/bin/env bash
# Usage: run.sh ID WORK_DIR RESULT
# Puts mutant ID into a copy of the tree, runs its catching test in Verilator and writes
# "mutants/ID PASS killed ...", "mutants/ID FAIL survived ..." or "mutants/ID GONE ...". The test is
# a unit bench or a top-level case of the random-access demodulator (ra_top_CASE_BUILD). A build
# error or a wall-clock time-out is no kill; a failure that the test reports, its cycle watchdog
# included, is.
set -u
id=$1
work=$(mkdir -p "$2" && cd "$2" && pwd)
result=$3
root=$(cd "$(dirname "$0")/../.." && pwd)

mkdir -p "$(dirname "$result")"
start=$(date +%s)
cpu=""
report() {
  echo "mutants/$id $1 ($(( $(date +%s) - start )) s${cpu:+, $cpu s CPU})" > "$result"
}

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { report "FAIL no row $id in the table"; exit 0; }
# Fields are read one by one because the new text may be empty, and read would merge the tabs.
field() { printf '%s\n' "$row" | awk -F'\t' -v n="$1" '{ print $n }'; }
file=$(field 2)
test=$(field 6)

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

# UNIT BENCH
# Each runner sets outcome (killed, survived or none, for a result that is no kill) and detail.
run_bench() {
  local test=$1
  local results="$work/build/results/test/$test"
  if [ ! -f "$work/tree/dv/tb/$test/files.f" ]; then
    outcome=none detail="no bench dv/tb/$test to run"
    return
  fi
  make -C "$work/tree" -s -k BUILD="$work/build" TESTS="$test" SIMS=verilator test \
    > "$work/run_$test.log" 2>&1

  if ! grep -qx ok "$work/build/test/$test/verilator.stamp" 2>/dev/null; then
    outcome=none detail="build error, which is no kill"
  elif grep -h " FAIL " "$results/"*.result | grep -qv "time-out"; then
    outcome=killed detail=$(grep -h " FAIL " "$results/"*.result | grep -v time-out | head -1)
  elif grep -qh " FAIL " "$results/"*.result; then
    outcome=none detail="time-out in $test, which is no kill"
  else
    outcome=survived detail=""
  fi
}

# RA TOP-LEVEL CASE
# The build is compiled at -O1, which takes about 70 % of the compile time of -O2 and runs the
# cases as fast. Coverage stays off.
RA_QUICK=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 VM_USER_CFLAGS=-O1 VERILATOR_COVERAGE= COVERAGE=)
run_ra_top() {
  local test=$1
  local name=${test#ra_top_}
  local build=${name##*_}
  name=${name%_*}
  local out="$work/build/results/test/$test"
  make -C "$work/tree" -s -k BUILD="$work/build" TESTS=none "${RA_QUICK[@]}" "$out.result" \
    > "$work/run_$test.log" 2>&1

  if ! grep -qx ok "$work/build/ra_top/$build/build.stamp" 2>/dev/null; then
    outcome=none detail="build error, which is no kill"
  elif ! grep -qx ok "$work/build/ra_top/cases/$name.stamp" 2>/dev/null; then
    outcome=none detail="case $name was not generated, which is no kill"
  elif [ ! -f "$out.result" ]; then
    outcome=none detail="no result from $test"
  elif grep -q " PASS " "$out.result"; then
    outcome=survived detail=""
  elif grep -q "time-out" "$out.result"; then
    outcome=none detail="time-out in $test, which is no kill"
  else
    outcome=killed
    detail=$(grep -m1 -E "ERROR|FAILED|Assertion|%Error" "$out.log" || head -1 "$out.result")
  fi
}

run_test() {
  case $1 in
    ra_top_*) run_ra_top "$1" ;;
    *) run_bench "$1" ;;
  esac
}

# RUN THE CATCHING TEST
# A row whose own test misses it may have tests added for it in dv/mutants/ID/tests, one a line,
# which then run in turn.
catch() {
  run_test "$test"
  if [ "$outcome" = killed ]; then
    verdict="PASS killed at line $where by $test: $detail"
    return
  elif [ "$outcome" = none ]; then
    verdict="FAIL $detail"
    return
  fi
  if [ -f "$root/dv/mutants/$id/tests" ]; then
    for added in $(sed 's/#.*//' "$root/dv/mutants/$id/tests"); do
      run_test "$added"
      if [ "$outcome" = killed ]; then
        verdict="PASS killed at line $where by $added, added for this row: $detail"
        return
      fi
    done
  fi

  # A survivor with a proof of its own: the proof runs every time, and the row stays a
  # survivor, listed with the proof's assumption in the known issues.
  if [ -f "$root/dv/mutants/$id/$id.sby" ]; then
    proofs=""
    for task in $(sed -n '/^\[tasks\]/,/^\[/{/^[a-z_]/p}' "$root/dv/mutants/$id/$id.sby"); do
      if (cd "$root" && timeout 600 sby -f -d "$work/proof_$task" "dv/mutants/$id/$id.sby" "$task") \
          > "$work/proof_$task.log" 2>&1; then
        proofs="$proofs $task proved"
      else
        proofs="$proofs $task NOT proved"
      fi
    done
    verdict="FAIL survived $test (line $where); $id.sby:$proofs"
  else
    verdict="FAIL survived $test (line $where)"
  fi
}

verdict="FAIL no verdict"
TIMEFORMAT="%U %S"
{ time catch 2> "$work/run.err"; } 2> "$work/cpu.txt"
cpu=$(awk 'END { printf "%d", $1 + $2 }' "$work/cpu.txt")
report "$verdict"
