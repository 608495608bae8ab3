#!/usr/bin/env bash
# Equivalence of one netlist with its RTL, with eqcheck:
#   tools/equiv.sh TOP FILE-LIST NETLIST STAGES-DIR OUT-DIR LIBERTY...
# Writes the reference with gatesyn ref, the job file and the verdict to OUT-DIR.
# eqcheck refuses inputs in its working folder and paths through symbolic
# links, so the inputs are copied one folder below a real OUT-DIR. Exit 0 only
# on a proved equivalence; every other exit of eqcheck (2 is no answer) fails.
set -euo pipefail

top=$1
list=$2
netlist=$3
stages=$4
out=$5
shift 5
libs=("$@")

rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")

# Sources of the list, nested lists included, without the macro models
sources=()
read_list() {
  local word skip=0
  for word in $(sed -e 's#//.*##' "$1"); do
    if ((skip)); then
      read_list "$word"
      skip=0
    elif [[ $word == -f ]]; then
      skip=1
    elif [[ $word != rtl/macro/* ]]; then
      sources+=("$word")
    fi
  done
}
read_list "$list"

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
gatesyn ref --top "$top" "${lib_args[@]}" -o "$out/in/ref.v" --findings "$out/findings.txt" \
  "${sources[@]}" >"$out/ref.log" 2>&1

cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/st"

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  sep=""
  for lib in "${libs[@]}"; do
    printf "%s'%s'" "$sep" "$lib"
    sep=", "
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/st']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: ${EQUIV_WALL_S:-1200}"
} >"$out/job.yaml"

cd "$out"
status=0
eqcheck --config job.yaml >eqcheck.log 2>&1 || status=$?
verdict=$(grep -o 'Verdict: [A-Z ]*' eqcheck.log | tail -1 || true)
echo "equivalence $top exit $status ${verdict:-no verdict}" | tee verdict.txt
exit "$status"
