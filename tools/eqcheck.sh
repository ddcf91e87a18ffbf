#!/usr/bin/env bash
# Equivalence of a netlist with the RTL
set -euo pipefail

if [ $# -lt 4 ] || [ $# -gt 5 ]; then
  echo "usage: $0 TOP FILELIST NETLIST WORKDIR [SYNTHESIS_STAGES]" >&2
  exit 2
fi
top=$1
filelist=$2
netlist=$3
work=$4
stages=${5:-}

for tool in gatesyn eqcheck; do
  command -v "$tool" > /dev/null || { echo "error: $tool is not on PATH" >&2; exit 1; }
done
[ -f "$netlist" ] || { echo "error: netlist $netlist is missing" >&2; exit 1; }
[ -n "${MZ_SLOW_CELL_LIBS:-}" ] || { echo "error: MZ_SLOW_CELL_LIBS is empty" >&2; exit 1; }

# The checker refuses linked paths and inputs in its own folder, so it runs in
# the real folder with its inputs one level below.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")

libs=()
lib_args=()
for lib in $MZ_SLOW_CELL_LIBS ${MZ_MACRO_LIBS:-}; do
  libs+=("$(realpath "$lib")")
  lib_args+=(--lib "$(realpath "$lib")")
done

echo "eqcheck: reference of $top from $filelist"
gatesyn ref --top "$top" "${lib_args[@]}" --findings "$work/in/ref.findings" \
  -o "$work/in/ref.v" -f "$filelist" 2>&1 | tee "$work/ref.log"
# Show the findings that bear on the proof, not the names in use
if grep -Ev '^(wire|memory|module|file|box) ' "$work/in/ref.findings" > "$work/findings.txt"; then
  echo "eqcheck: findings of the reference:"
  cat "$work/findings.txt"
fi
cp "$netlist" "$work/in/net.v"
[ -f "$work/in/ref.v.boxes" ] || : > "$work/in/ref.v.boxes"

hints=""
if [ -n "$stages" ] && [ -d "$stages" ]; then
  cp -r "$stages" "$work/in/stages"
  hints="hints: ['in/stages']"
fi

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  printf "'%s', " "${libs[@]}" | sed 's/, $//'
  echo "]"
  echo "mode: replace"
  if [ "${MZ_EQUIV_X_DONT_CARE:-0}" = 1 ]; then
    echo "golden_x: dont_care"
  else
    echo "golden_x: free"
  fi
  if [ -n "${MZ_EQUIV_RESET:-}" ]; then
    echo "reset: {${MZ_EQUIV_RESET}: 1}"
    echo "reset_cycles: ${MZ_EQUIV_RESET_CYCLES:-2}"
  fi
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
  echo "budget_wall_s: ${MZ_EQCHECK_WALL_S:-3600}"
  [ -z "$hints" ] || echo "$hints"
} > "$work/job.yaml"

echo "eqcheck: $netlist against the RTL"
set +e
(cd "$work" && eqcheck --config job.yaml)
status=$?
set -e
case $status in
  0) echo "eqcheck: equivalent" ;;
  1) echo "eqcheck: FAILED, not equivalent (see $work/report.json)" ;;
  2) echo "eqcheck: FAILED, no answer within the budget" ;;
  *) echo "eqcheck: FAILED, the checker could not run (exit $status)" ;;
esac
exit $status
