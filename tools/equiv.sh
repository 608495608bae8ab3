#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL, with eqcheck, in two jobs:
#   tools/equiv.sh TOP FILE-LIST SYNTH-NETLIST ROUTED-NETLIST STAGES-DIR OUT-DIR LIBERTY...
# The RTL is proved against the synthesized netlist with registers free and the synthesis
# stages as hints, and the synthesized netlist against the routed one register by register. A
# single job from the RTL to the routed timing branch at P = 160 found no answer in 20 minutes.
# eqcheck refuses inputs in its working folder and paths through symbolic links, so the inputs
# are copied one folder below a real folder. EQUIV_RSS_GB, where set, bounds the memory of the
# first job, and EQUIV_PLAIN_CLEARS=1 checks the clears of the first job by their form. Exit 0
# only if both jobs prove equivalence.
set -euo pipefail

top=$1
list=$2
synth_netlist=$3
routed_netlist=$4
stages=$5
out=$6
shift 6
libs=("$@")

rm -rf "$out"
mkdir -p "$out/synthesis/in" "$out/layout/in"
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
lib_list=""
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
  lib_list+="${lib_list:+, }'$lib'"
done
gatesyn ref --top "$top" "${lib_args[@]}" -o "$out/synthesis/in/ref.v" \
  --findings "$out/synthesis/findings.txt" "${sources[@]}" >"$out/synthesis/ref.log" 2>&1

cp "$synth_netlist" "$out/synthesis/in/net.v"
cp -r "$stages" "$out/synthesis/in/st"
cp "$synth_netlist" "$out/layout/in/synth.v"
cp "$routed_netlist" "$out/layout/in/net.v"
cp "$out/synthesis/in/ref.v.boxes" "$out/layout/in/boxes"

cat >"$out/synthesis/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/st']
report_json: 'report.json'
budget_wall_s: ${EQUIV_WALL_S:-1200}
EOF
if [[ -n ${EQUIV_RSS_GB:-} ]]; then
  echo "budget_rss_gb: $EQUIV_RSS_GB" >>"$out/synthesis/job.yaml"
fi

# Clears checked by their form. Against the word-level reference no register is paired in mode
# replace, so the control rule finds no partner for a register that drives a clear (the reset
# synchronizer) and the job ends with no answer. The candidate's clears must then come from rst_n
# or the synchronizer's last stage through buffers, inverters and gates with ties, and their
# recovery and removal are left to the layout's timing.
clears="by pulses"
if [[ ${EQUIV_PLAIN_CLEARS:-0} == 1 ]]; then
  printf '%s\n' "control_rule: off" "controls: plain" >>"$out/synthesis/job.yaml"
  clears="by form"
fi

cat >"$out/layout/job.yaml" <<EOF
input_paths:
  - ['in/synth.v', 'in/boxes']
  - ['in/net.v', 'in/boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: strict
clock: ['clk']
report_json: 'report.json'
budget_wall_s: ${EQUIV_WALL_S:-1200}
EOF

# Both jobs run, so a failed first job still leaves the second one's answer
result=0
: >"$out/verdict.txt"
for part in synthesis layout; do
  status=0
  (cd "$out/$part" && /usr/bin/time -o time.txt -f '%e %M' eqcheck --config job.yaml >eqcheck.log 2>&1) ||
    status=$?
  verdict=$(grep -o 'Verdict: [A-Z-]*' "$out/$part/eqcheck.log" | tail -1 || true)
  effort=$(awk 'END { if (NF == 2) printf "%.0f s %.1f GB", $1, $2 / 1024 / 1024 }' "$out/$part/time.txt" 2>/dev/null || true)
  scope=""
  [[ $part == synthesis ]] && scope=", clears $clears"
  echo "equivalence $top $part exit $status ${verdict:-no verdict}$scope${effort:+, $effort}" |
    tee -a "$out/verdict.txt"
  ((status == 0)) || result=1
done
exit "$result"
