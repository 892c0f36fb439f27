#!/bin/sh
# Usage: mutant_equiv.sh TOP ORIGINAL_LIST MUTATED_LIST FOLDER
# Proves the mutated unit equal to the original: gatesyn writes the original as
# the reference and synthesizes the mutated copy, and eqcheck compares the two.
# Exits as eqcheck does: 0 equivalent, 1 not equivalent, anything else no answer.
set -u

top=$1
original_list=$2
mutated_list=$3
folder=$4

if [ -z "${SYNTH_CELL_LIBS:-}" ]; then
  echo "mutant_equiv.sh: SYNTH_CELL_LIBS is not set" >&2
  exit 5
fi

# eqcheck refuses inputs in its working folder and paths through links
mkdir -p "$folder/golden" "$folder/mutated" "$folder/out"
folder=$(cd "$folder" && pwd -P)
cd "$folder" || exit 5

libraries=""
# Macros go last, because the first library sets the time unit
for library in $SYNTH_CELL_LIBS ${SYNTH_MACRO_LIBS:-}; do
  libraries="$libraries --lib $library"
done

# REFERENCE AND NETLIST
# shellcheck disable=SC2046
gatesyn ref --top "$top" -o golden/ref.v --findings golden/findings.txt \
  $(cat "$original_list") > golden/ref.log 2>&1 || {
  tail -20 golden/ref.log
  exit 5
}
# shellcheck disable=SC2086,SC2046
gatesyn --top "$top" $libraries --threads 2 --same-polarity --stages mutated/stages \
  -o mutated/net.v $(cat "$mutated_list") > mutated/synth.log 2>&1 || {
  tail -20 mutated/synth.log
  exit 5
}

# JOB
{
  echo "input_paths:"
  echo "  - ['golden/ref.v', 'golden/ref.v.boxes']"
  echo "  - ['mutated/net.v', 'golden/ref.v.boxes']"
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
  echo "reset: {rst_n: 0}"
  echo "reset_cycles: 2"
  echo "hints: ['mutated/stages']"
  echo "report_json: out/report.json"
  echo "log_file: out/eqcheck.log"
  echo "budget_wall_s: ${EQUIV_BUDGET:-900}"
} > job.yaml

eqcheck --config job.yaml > out/eqcheck.out 2>&1
status=$?
grep "Verdict" out/eqcheck.out || tail -5 out/eqcheck.out
exit $status
