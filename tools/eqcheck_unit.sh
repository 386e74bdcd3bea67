#!/usr/bin/env bash
# Usage: [EQ_BOXES="MODULES"] eqcheck_unit.sh FOLDER TOP NETLIST STAGES "PARAMS" "LIBS" SOURCES...
# Settings of one unit, where it needs its own, are in eq/TOP.yaml beside this script.
# Proves NETLIST equal to the RTL of TOP. The checker refuses inputs in its own folder and paths
# through links, so the inputs are copied one folder below FOLDER and the run starts in its real path.
set -euo pipefail
folder=$1 top=$2 netlist=$3 stages=$4 params=$5 libs=$6
shift 6

rm -rf "$folder/in" "$folder/diff.vcd"
mkdir -p "$folder/in"
cp "$netlist" "$folder/in/net.v"
cp -r "$stages" "$folder/in/stages"

lib_args=()
lib_list=()
for lib in $libs; do
  lib_args+=(--lib "$lib")
  lib_list+=("'$lib'")
done
param_args=()
for param in $params; do
  param_args+=("-G$param")
done

box_args=()
for box in ${EQ_BOXES:-}; do
  box_args+=(--blackbox "$box")
done

gatesyn ref --top "$top" "${param_args[@]}" "${lib_args[@]}" "${box_args[@]}" -o "$folder/in/ref.v" \
  --findings "$folder/in/ref.findings" "$@"

# A parent laid out with its sub-modules as black boxes has their pins as ports. The reference
# gets the same ports from the same step as the netlist did.
if [ -n "${EQ_BOXES:-}" ]; then
  mv "$folder/in/ref.v" "$folder/in/boxed_ref.v"
  EVERT_TOP="$top" EVERT_CELLS="$EQ_BOXES" EVERT_IN="$folder/in/boxed_ref.v" \
    EVERT_BOXES="$folder/in/ref.v.boxes" EVERT_OUT="$folder/in/ref.v" EVERT_LIBS="$libs" \
    EVERT_CLOCK=clk yosys -q -c "$(dirname "$(readlink -f "$0")")/../syn/evert.tcl"
fi

# golden_x stays free, so an x in the reference gives the netlist no freedom. Both designs start
# from the reset, because synthesis may recode a state machine into codes that the RTL never holds
# before it.
cat > "$folder/base.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(IFS=,; echo "${lib_list[*]}")]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 2
hints: ['in/stages']
threads: ${EQ_THREADS:-2}
budget_wall_s: ${EQ_BUDGET_S:-1800}
report_json: 'report.json'
log_file: 'eqcheck.log'
trace_vcd: 'diff.vcd'
JOB

# Unit settings: a key in eq/TOP.yaml replaces the same key above. A failing run leaves the
# waves of the difference in diff.vcd.
extra="$(dirname "$(readlink -f "$0")")/eq/$top.yaml"
if [ -f "$extra" ]; then
  keys=$(sed -n 's/^\([a-z_0-9]*\):.*/\1/p' "$extra" | paste -sd'|')
  { grep -Ev "^($keys):" "$folder/base.yaml"; cat "$extra"; } > "$folder/job.yaml"
else
  cp "$folder/base.yaml" "$folder/job.yaml"
fi

# A netlist that differs from the synthesized one beside the stages is proved in two steps: the
# synthesized netlist against the RTL by the job above, then the netlist against the synthesized
# one, register by register. Layout keeps the registers and their names, while the direct search
# between the RTL and a routed netlist gave no answer within 1,800 s on some units.
synthesized="$(dirname "$stages")/$top.v"
rm -f "$folder/layout.yaml" "$folder/layout_diff.vcd"
if [ -f "$synthesized" ] && ! cmp -s "$synthesized" "$netlist"; then
  cp "$synthesized" "$folder/in/synth.v"
  sed -i "s#'in/net.v'#'in/synth.v'#" "$folder/job.yaml"
  cat > "$folder/layout.yaml" <<JOB
input_paths:
  - ['in/synth.v']
  - ['in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(IFS=,; echo "${lib_list[*]}")]
registers: paired
clock: ['clk']
threads: ${EQ_THREADS:-2}
budget_wall_s: ${EQ_BUDGET_S:-1800}
report_json: 'layout_report.json'
log_file: 'layout.log'
trace_vcd: 'layout_diff.vcd'
JOB
fi

cd -P "$folder"
eqcheck --config job.yaml
if [ -f layout.yaml ]; then
  eqcheck --config layout.yaml
fi
