#!/usr/bin/env bash
# Synthesis of one build
set -euo pipefail

if [ $# -ne 4 ]; then
  echo "usage: $0 TOP FILELIST SDC OUTDIR" >&2
  exit 2
fi
top=$1
filelist=$2
sdc=$3
outdir=$4

command -v gatesyn >/dev/null || { echo "error: gatesyn is not on PATH" >&2; exit 1; }
[ -f "$filelist" ] || { echo "error: file list $filelist is missing" >&2; exit 1; }
[ -f "$sdc" ] || { echo "error: constraints $sdc are missing" >&2; exit 1; }
[ -n "${MZ_SLOW_CELL_LIBS:-}" ] || { echo "error: MZ_SLOW_CELL_LIBS is empty" >&2; exit 1; }

rm -rf "$outdir"
mkdir -p "$outdir"

# Standard cells go first, because the first library sets the time unit
lib_args=()
for lib in $MZ_SLOW_CELL_LIBS ${MZ_MACRO_LIBS:-}; do
  [ -f "$lib" ] || { echo "error: library $lib is missing" >&2; exit 1; }
  lib_args+=(--lib "$lib")
done
dont_use_args=()
for pattern in ${MZ_DONT_USE:-}; do
  dont_use_args+=(--dont-use "$pattern")
done

# Keep every macro for the equivalence check of a layout, which pairs macros
# by name. Without it a macro whose outputs fold to constants is dropped, and
# the reference still has it.
rule_args=()
if [ "${MZ_KEEP_MACROS:-0}" = 1 ]; then
  rule_args+=(--keep-macros)
fi

echo "synthesis: $top from $filelist into $outdir"
MZ_SDC_STAGE=synth gatesyn --top "$top" \
  "${lib_args[@]}" \
  "${dont_use_args[@]}" \
  "${rule_args[@]}" \
  --sdc "$sdc" \
  --reset rst \
  --same-polarity \
  --threads "${NPROC:-1}" \
  --stages "$outdir/stages" \
  --stat "$outdir/area.txt" \
  -o "$outdir/$top.v" \
  -f "$filelist" 2>&1 | tee "$outdir/synth.log"

# Time the written netlist under the full constraints
cat > "$outdir/report.tcl" <<TCL
foreach lib {${MZ_SLOW_CELL_LIBS} ${MZ_MACRO_LIBS:-}} { read_liberty \$lib }
read_verilog $outdir/$top.v
link_design -as_written $top
read_sdc $sdc
report_checks -path_count 5 -digits 1
report_checks -group_path_count 200000 -slack_max 0 -format end -digits 1 > $outdir/endpoints.txt
report_checks -group_path_count 300 -slack_max 0 -digits 1 > $outdir/paths.txt
puts "worst_slack_ps [worst_slack -max]"
puts "total_negative_slack_ps [total_negative_slack -max]"
report_design_area
TCL
gatesyn "$outdir/report.tcl" 2>&1 | tee "$outdir/timing.txt"

# Summary of area and slack
estimate=$(grep -h -E '^Note: \[FLOW-04[02]\]' "$outdir/synth.log" | head -n 1 || true)
slack=$(awk '/^worst_slack_ps/ {print $2}' "$outdir/timing.txt")
total=$(awk '/^total_negative_slack_ps/ {print $2}' "$outdir/timing.txt")
area=$(grep -h -i 'design area\|chip area' "$outdir/timing.txt" "$outdir/area.txt" | head -n 1 || true)
if [ -z "$slack" ] || [ -z "$estimate" ]; then
  echo "error: synthesis reports lack the slack or the estimate" >&2
  exit 1
fi
{
  echo "top: $top"
  echo "file list: $filelist"
  echo "area: $area"
  echo "worst setup slack at the slow corner, ideal clock (ps): $slack"
  echo "total negative slack (ps): $total"
  echo "estimate of the layout: $estimate"
} | tee "$outdir/summary.txt"
