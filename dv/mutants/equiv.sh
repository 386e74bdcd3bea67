#!/usr/bin/env bash
# Usage: equiv.sh ID TOP WORK_DIR
# Proves mutant ID equivalent to the RTL at module TOP (the module of the mutated file) with eqy.
set -u
id=$1
top=$2
work=$(mkdir -p "$3" && cd "$3" && pwd)
root=$(cd "$(dirname "$0")/../.." && pwd)

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { echo "no row $id"; exit 1; }
file=$(printf '%s\n' "$row" | awk -F'\t' '{ print $2 }')
packages="$root/rtl/common/rdm_pkg.sv $(ls "$root/$(dirname "$file")"/*_pkg.sv 2>/dev/null | tr '\n' ' ')"

# GOLD AND MUTATED COPIES
cp "$root/$file" "$work/gold.sv"
MUTANT_ROW="$row" python3 - "$root/$file" "$work/gate.sv" <<'PY' || { echo "stale row $id"; exit 1; }
import os, sys
fields = os.environ["MUTANT_ROW"].split("\t")
number, old, new = int(fields[2]) - 1, fields[3], fields[4]
lines = open(sys.argv[1]).read().split("\n")
matches = [index for index, line in enumerate(lines) if line.strip() == old]
if not matches:
    raise SystemExit(1)
index = min(matches, key=lambda match: abs(match - number))
lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + new
open(sys.argv[2], "w").write("\n".join(lines))
PY

cat > "$work/$id.eqy" <<CFG
[gold]
read_slang $packages $work/gold.sv --top $top
prep -top $top

[gate]
read_slang $packages $work/gate.sv --top $top
prep -top $top

[strategy sby]
use sby
depth 4
engine smtbmc yices
CFG

cd "$work" && eqy -f "$id.eqy" > eqy.log 2>&1
status=$?
tail -1 eqy.log
exit $status
