#!/bin/sh
# Usage: routed_equiv.sh TOP FILE_LIST NETLIST STAGES FOLDER [RESET] [PARAMETER=VALUE ..]
# Proves a routed netlist equal to the RTL of its unit: gatesyn writes the RTL
# as the reference and eqcheck compares the routed netlist against it, with
# the stages of the unit's synthesis as hints.
# Exits as eqcheck does: 0 equivalent, 1 not equivalent, anything else no answer.
set -u

top=$1
file_list=$2
netlist=$3
stages=$4
folder=$5
reset=${6:-}
shift 5
[ $# -gt 0 ] && shift

if [ -z "${SYNTH_CELL_LIBS:-}" ] || [ -z "${SYNTH_MACRO_LIBS:-}" ] || [ -z "${SYNTH_ROOT:-}" ]; then
  echo "routed_equiv.sh: SYNTH_CELL_LIBS, SYNTH_MACRO_LIBS and SYNTH_ROOT must be set" >&2
  exit 5
fi
for input in "$file_list" "$netlist" "$stages"; do
  [ -e "$input" ] || { echo "routed_equiv.sh: $input is missing" >&2; exit 5; }
done

parameters=""
for assignment in "$@"; do
  parameters="$parameters -G $assignment"
done

# eqcheck refuses inputs in its working folder and paths through links
rm -rf "$folder"
mkdir -p "$folder/golden" "$folder/routed" "$folder/out"
folder=$(cd "$folder" && pwd -P)
cp "$netlist" "$folder/routed/net.v"
cp -r "$stages" "$folder/routed/stages"
cd "$folder" || exit 5

# REFERENCE
sources="$SYNTH_ROOT/syn/ram_macros.sv"
for file in $(grep -v '^[[:space:]]*\(#\|//\|$\)' "$file_list"); do
  sources="$sources $SYNTH_ROOT/$file"
done
# shellcheck disable=SC2086
gatesyn ref --top "$top" $parameters -o golden/ref.v --findings golden/findings.txt \
  $sources > golden/ref.log 2>&1 || {
  tail -20 golden/ref.log
  exit 5
}

# JOB
{
  echo "input_paths:"
  echo "  - ['golden/ref.v', 'golden/ref.v.boxes']"
  echo "  - ['routed/net.v', 'golden/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  separator=""
  for library in $SYNTH_CELL_LIBS; do
    printf "%s'%s'" "$separator" "$library"
    separator=", "
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  if [ -n "$reset" ]; then
    echo "reset: {$reset: 0}"
    echo "reset_cycles: 2"
  fi
  echo "hints: ['routed/stages']"
  echo "report_json: out/report.json"
  echo "log_file: out/eqcheck.log"
  echo "budget_wall_s: ${EQUIV_BUDGET:-1200}"
} > job.yaml

eqcheck --config job.yaml > out/eqcheck.out 2>&1
status=$?
grep "Verdict" out/eqcheck.out || tail -5 out/eqcheck.out
exit $status
