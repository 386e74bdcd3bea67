#!/usr/bin/env bash
# Usage: equiv.sh ID TOP WORK_DIR [FILE...]
# Proves mutant ID equivalent to the RTL at module TOP (the module of the mutated file) with eqy.
# FILEs, relative to the project root, are modules that TOP instantiates, read unchanged on both sides.
set -u
id=$1
top=$2
work=$(mkdir -p "$3" && cd "$3" && pwd)
root=$(cd "$(dirname "$0")/../.." && pwd)
shift 3
extra=""
for name in "$@"; do extra="$extra $root/$name"; done

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { echo "no row $id"; exit 1; }
file=$(printf '%s\n' "$row" | awk -F'\t' '{ print $2 }')
packages="$root/rtl/common/rdm_pkg.sv $(ls "$root/$(dirname "$file")"/*_pkg.sv 2>/dev/null | tr '\n' ' ')"

# GOLD AND MUTATED COPIES
cp "$root/$file" "$work/gold.sv"
cp "$root/$file" "$work/gate.sv"
python3 "$root/dv/mutants/locate.py" "$id" "$root" "$work/gate.sv" > /dev/null || { echo "line of $id is gone"; exit 1; }

cat > "$work/$id.eqy" <<CFG
[gold]
read_slang $packages$extra $work/gold.sv --top $top
prep -top $top
memory_map

[gate]
read_slang $packages$extra $work/gate.sv --top $top
prep -top $top
memory_map

[strategy sby]
use sby
depth 4
engine smtbmc yices
CFG

cd "$work" && eqy -f "$id.eqy" > eqy.log 2>&1
status=$?
tail -1 eqy.log
exit $status
