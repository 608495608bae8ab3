#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL, with eqcheck, in two parts:
#   tools/equiv.sh TOP FILE-LIST SYNTH-NETLIST ROUTED-NETLIST STAGES-DIR OUT-DIR LIBERTY...
# The RTL is proved against the synthesized netlist with registers free and the synthesis
# stages as hints, and the synthesized netlist against the routed one register by register. A
# single job from the RTL to the routed timing branch at P = 160 found no answer in 20 minutes.
# eqcheck refuses inputs in its working folder and paths through symbolic links, so the inputs
# are copied one folder below a real folder. EQUIV_WALL_S is the wall budget of each part,
# EQUIV_RSS_GB, where set, bounds the memory of each job of the first part, EQUIV_THREADS sets
# the threads of every job, and EQUIV_PLAIN_CLEARS=1 checks the clears of the first part by
# their form.
#
# EQUIV_UNITS names modules that synthesis kept with the ports of the text. The first part then
# proves the top's glue with those modules as black boxes, and each module alone against its
# RTL at the parameters with which the top places it. Each module is synthesized once more on
# its own, with EQUIV_SDC and EQUIV_DONT_USE, for the stages that guide its job. The jobs of the
# first part share its wall budget, and none takes more than EQUIV_UNIT_WALL_S. Exit 0 only if
# every job proves equivalence.
set -euo pipefail

top=$1
list=$2
synth_netlist=$3
routed_netlist=$4
stages=$5
out=$6
shift 6
libs=("$@")

wall=${EQUIV_WALL_S:-1200}
unit_wall=${EQUIV_UNIT_WALL_S:-900}
read -r -a units <<<"${EQUIV_UNITS:-}"

rm -rf "$out"
mkdir -p "$out/synthesis" "$out/layout/in"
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

# Job file of DIR, whose inputs lie in DIR/in: golden top, candidate top, mode, wall budget and
# further key lines
write_job() {
  local dir=$1 golden_top=$2 candidate_top=$3 mode=$4 budget=$5 line
  shift 5
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/boxes']"
    echo "  - ['in/net.v', 'in/boxes']"
    echo "verilog_design1_top: '$golden_top'"
    echo "verilog_design2_top: '$candidate_top'"
    echo "liberty_files: [$lib_list]"
    echo "mode: $mode"
    echo "clock: ['clk']"
    echo "report_json: 'report.json'"
    echo "budget_wall_s: $budget"
    if [[ -n ${EQUIV_THREADS:-} ]]; then
      echo "threads: $EQUIV_THREADS"
    fi
    for line in "$@"; do
      echo "$line"
    done
  } >"$dir/job.yaml"
}

# Runs the job of DIR and prints its exit, verdict, the words NOTE if given, time and peak memory
run_job() {
  local dir=$1 note=${2:-} status=0 verdict effort
  (cd "$dir" && /usr/bin/time -o time.txt -f '%e %M' eqcheck --config job.yaml >eqcheck.log 2>&1) ||
    status=$?
  verdict=$(grep -o 'Verdict: [A-Z-]*' "$dir/eqcheck.log" | tail -1 || true)
  effort=$(awk 'END { if (NF == 2) printf "%.0f s %.1f GB", $1, $2 / 1024 / 1024 }' "$dir/time.txt" 2>/dev/null || true)
  echo "exit $status ${verdict:-no verdict}${note:+, $note}${effort:+, $effort}"
}

result=0
: >"$out/verdict.txt"
verdict() {
  echo "equivalence $top $1" | tee -a "$out/verdict.txt"
}

# Keys of every job of the first part. Against the word-level reference no register is paired
# in mode replace, so the control rule finds no partner for a register that drives a clear (the
# reset synchronizer) and the job ends with no answer. Under EQUIV_PLAIN_CLEARS=1 the
# candidate's clears must instead come from rst_n or the synchronizer's last stage through
# buffers, inverters and gates with ties, and their recovery and removal are left to the
# layout's timing.
first_keys=("golden_x: free" "coarse_cells: true")
if [[ -n ${EQUIV_RSS_GB:-} ]]; then
  first_keys+=("budget_rss_gb: $EQUIV_RSS_GB")
fi
netlist_keys=()
clears="by pulses"
if [[ ${EQUIV_PLAIN_CLEARS:-0} == 1 ]]; then
  first_keys+=("control_rule: off" "controls: plain")
  netlist_keys+=("controls: plain")
  clears="by form"
fi

# Whole reference, for the first part as one job and for the boxes of the second
mkdir -p "$out/reference"
gatesyn ref --top "$top" "${lib_args[@]}" -o "$out/reference/ref.v" \
  --findings "$out/reference/findings.txt" "${sources[@]}" >"$out/reference/ref.log" 2>&1

# First part as one job
prove_whole() {
  local dir=$out/synthesis line
  mkdir -p "$dir/in"
  cp "$out/reference/ref.v" "$dir/in/ref.v"
  cp "$out/reference/ref.v.boxes" "$dir/in/boxes"
  cp "$synth_netlist" "$dir/in/net.v"
  cp -r "$stages" "$dir/in/st"
  write_job "$dir" "$top" "$top" replace "$wall" "${first_keys[@]}" "hints: ['in/st']"
  line=$(run_job "$dir" "clears $clears")
  verdict "synthesis $line"
  [[ $line == "exit 0 "* ]] || result=1
}

# Module definitions of a netlist: those named, or with -v all others
netlist_modules() {
  awk -v invert="$1" -v names="$2" '
    BEGIN { n = split(names, list, " "); for (i = 1; i <= n; i++) wanted[list[i]] = 1 }
    /^module / { name = $2; sub(/\(.*/, "", name); keep = ((name in wanted) != (invert == "-v")) }
    keep { print }
    /^endmodule/ { keep = 0 }' "$3"
}

# The glue job compares the clock and reset pins of the boxes by value alone. Each must
# therefore sit on an input of the top or on a net that also clocks, clears or presets a
# flip-flop of the glue, whose form that job checks under controls: plain.
check_box_pins() {
  python3 - "$1" "$top" "${units[*]}" "${libs[@]}" <<'EOF'
import gzip
import re
import sys

netlist, top, units, libs = sys.argv[1], sys.argv[2], set(sys.argv[3].split()), sys.argv[4:]

# Clock and clear pins of the library's flip-flops and latches
clock_pins, control_pins = {}, {}
for lib in libs:
    opener = gzip.open if lib.endswith(".gz") else open
    with opener(lib, "rt") as handle:
        parts = re.split(r"\n\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", handle.read())
    for cell, body in zip(parts[1::2], parts[2::2]):
        for group in re.finditer(r"\b(?:ff|latch)\s*\([^)]*\)\s*\{([^}]*)\}", body):
            fields = dict(re.findall(r"(\w+)\s*:\s*\"([^\"]*)\"", group.group(1)))
            clock_pins.setdefault(cell, set()).update(
                re.findall(r"\w+", fields.get("clocked_on", "") + " " + fields.get("enable", "")))
            control_pins.setdefault(cell, set()).update(
                re.findall(r"\w+", fields.get("clear", "") + " " + fields.get("preset", "")))

with open(netlist) as handle:
    text = handle.read()
body = re.search(r"^module " + re.escape(top) + r"\(.*?^endmodule", text, re.S | re.M).group(0)
inputs = set(re.findall(r"^\s*input\s+(?:\[[^]]*\]\s*)?(\S+);", body, re.M))
flop_nets = {"clock": set(), "reset": set()}
box_pins = []
for instance in re.finditer(r"^\s*([\w$]+)\s+(\\\S+\s|[\w$]+)\s*\((.*?)\);", body, re.S | re.M):
    cell, name, pins = instance.group(1), instance.group(2).strip(), instance.group(3)
    nets = {pin: net.strip() for pin, net in re.findall(r"\.(\w+)\(([^()]*)\)", pins)}
    if cell in units:
        box_pins += [(name, "clk", "clock", nets.get("clk")), (name, "rst_n", "reset", nets.get("rst_n"))]
    else:
        flop_nets["clock"] |= {nets[pin] for pin in clock_pins.get(cell, ()) if pin in nets}
        flop_nets["reset"] |= {nets[pin] for pin in control_pins.get(cell, ()) if pin in nets}

problems = []
for name, pin, kind, net in box_pins:
    if net is None:
        problems.append(f"{name} has no pin {pin}")
    elif net not in inputs and net not in flop_nets[kind]:
        problems.append(f"{name} {pin} is on {net}, which is no input and no {kind} net of a flip-flop")
boxes = len(box_pins) // 2
placed = sum(len(re.findall(r"^\s*" + re.escape(unit) + r"\s", body, re.M)) for unit in units)
if placed != boxes:
    problems.append(f"{placed} instances of the units, of which {boxes} were read")
if not boxes:
    problems.append("the glue places none of the units")
for problem in problems:
    print(problem)
print(f"clock and reset pins of {boxes} boxes, {len(problems)} faults")
sys.exit(1 if problems else 0)
EOF
}

# Wrappers of UNIT with the ports of its module in MODULE-FILE: the reference places it with
# the parameters that the comments of BOXES give, the candidate places it as it is
write_wrappers() {
  python3 - "$@" <<'EOF'
import re
import sys

unit, module, boxes, wrapper_ref, wrapper_net = sys.argv[1:]
text = open(module).read()
header = re.search(r"^module " + re.escape(unit) + r"\((.*?)\);", text, re.S | re.M)
if not header:
    sys.exit(f"{unit}: no module of that name in the netlist")
ports = [port.strip() for port in header.group(1).split(",")]
declarations = {}
for match in re.finditer(r"^\s*(?:input|output|inout)\s+(?:\[[^]]*\]\s*)?(\S+);", text, re.M):
    declarations.setdefault(match.group(1), match.group(0).strip())
sets = set(re.findall(r"^// " + re.escape(unit) + r"__\w+: " + re.escape(unit) + r" (#\(.*\))$",
                      open(boxes).read(), re.M))
if len(sets) != 1:
    sys.exit(f"{unit}: the top places it with {len(sets)} sets of parameters, not one")
connections = ",\n".join(f"      .{port}({port})" for port in ports)
for name, parameters in ((wrapper_ref, " " + sets.pop()), (wrapper_net, "")):
    with open(name, "w") as handle:
        handle.write(f"module {unit}__alone({', '.join(ports)});\n")
        for port in ports:
            handle.write(f"  {declarations[port]}\n")
        handle.write(f"  {unit}{parameters} u_unit (\n{connections}\n  );\nendmodule\n")
EOF
}

# Wall budget of the next job of the first part, from its start in seconds
next_budget() {
  local left=$((wall - ($(date +%s) - $1)))
  echo $((left < unit_wall ? left : unit_wall))
}

# First part as the glue with the units as black boxes, and each unit alone
prove_by_units() {
  local start glue=$out/synthesis/glue unit dir job status line budget peak failed=0 blackboxes=()
  start=$(date +%s)
  for unit in "${units[@]}"; do
    blackboxes+=(--blackbox "$unit")
  done

  # Glue: the reference with the units as boxes, and the netlist without their modules. The
  # boxes named by parameters carry each unit's parameters in their comments.
  mkdir -p "$glue/in"
  gatesyn ref --top "$top" "${lib_args[@]}" "${blackboxes[@]}" -o "$glue/in/ref.v" \
    --findings "$glue/findings.txt" "${sources[@]}" >"$glue/ref.log" 2>&1
  mv "$glue/in/ref.v.boxes" "$glue/in/boxes"
  gatesyn ref --top "$top" "${lib_args[@]}" "${blackboxes[@]}" --boxes-by-parameters \
    -o "$glue/by_parameters.v" "${sources[@]}" >"$glue/by_parameters.log" 2>&1
  netlist_modules -v "${units[*]}" "$synth_netlist" >"$glue/in/net.v"

  status=0
  check_box_pins "$glue/in/net.v" >"$glue/box_pins.txt" 2>&1 || status=1
  verdict "synthesis/box_pins exit $status $(tail -1 "$glue/box_pins.txt")"
  ((status == 0)) || failed=1

  write_job "$glue" "$top" "$top" replace "$(next_budget "$start")" "${first_keys[@]}"
  line=$(run_job "$glue")
  verdict "synthesis/glue $line"
  [[ $line == "exit 0 "* ]] || failed=1

  for unit in "${units[@]}"; do
    dir=$out/synthesis/$unit
    mkdir -p "$dir/rtl/in" "$dir/netlist/in"
    netlist_modules "" "$unit" "$synth_netlist" >"$dir/module.v"
    status=0
    write_wrappers "$unit" "$dir/module.v" "$glue/by_parameters.v.boxes" "$dir/wrapper_ref.sv" \
      "$dir/wrapper_net.v" >"$dir/wrappers.log" 2>&1 || status=1

    # The unit's own synthesis, with the stages that guide the job against the RTL. Its module
    # keeps the registers of the top's, under the same names, so a second job pairs the two
    # register by register.
    if ((status == 0)); then
      printf '%s\n' "-f $list" "$dir/wrapper_ref.sv" >"$dir/alone.f"
      gatesyn tools/synth.tcl top="${unit}__alone" files="$dir/alone.f" sdc="$EQUIV_SDC" \
        out="$dir/alone" threads="${EQUIV_THREADS:-1}" libs="${libs[*]}" \
        dont_use="${EQUIV_DONT_USE:-}" keep="$unit" stages="$dir/rtl/in/st" >"$dir/alone.log" 2>&1 ||
        status=1
    fi
    if ((status == 0)); then
      gatesyn ref --top "${unit}__alone" "${lib_args[@]}" -o "$dir/rtl/in/ref.v" \
        --findings "$dir/rtl/findings.txt" "${sources[@]}" "$dir/wrapper_ref.sv" >"$dir/rtl/ref.log" 2>&1 ||
        status=1
    fi
    if ((status != 0)); then
      verdict "synthesis/$unit/rtl exit 5 no job, the reference or the unit's own synthesis failed"
      failed=1
      continue
    fi
    mv "$dir/rtl/in/ref.v.boxes" "$dir/rtl/in/boxes"
    cp "$dir/alone/${unit}__alone.v" "$dir/rtl/in/net.v"
    cp "$dir/rtl/in/boxes" "$dir/netlist/in/boxes"
    cp "$dir/alone/${unit}__alone.v" "$dir/netlist/in/ref.v"
    cat "$dir/wrapper_net.v" "$dir/module.v" >"$dir/netlist/in/net.v"

    # The RTL against the unit's own netlist, and that against the top's module. The part's
    # wall budget is shared, and no job may take more than its cap.
    for job in rtl netlist; do
      budget=$(next_budget "$start")
      if ((budget < 1)); then
        verdict "synthesis/$unit/$job exit 2 no job, the wall budget of the part has run out"
        failed=1
        continue
      fi
      if [[ $job == rtl ]]; then
        write_job "$dir/rtl" "${unit}__alone" "${unit}__alone" replace "$budget" "${first_keys[@]}" \
          "hints: ['in/st']"
      else
        write_job "$dir/netlist" "${unit}__alone" "${unit}__alone" strict "$budget" "${netlist_keys[@]}"
      fi
      line=$(run_job "$dir/$job")
      verdict "synthesis/$unit/$job $line"
      [[ $line == "exit 0 "* ]] || failed=1
    done
  done

  # The whole part in one line: its wall time and the peak of its jobs
  peak=$(cat "$out"/synthesis/*/time.txt "$out"/synthesis/*/*/time.txt 2>/dev/null |
    awk 'NF == 2 && $2 > peak { peak = $2 } END { printf "%.1f", peak / 1024 / 1024 }')
  line="exit $failed"
  if ((failed)); then
    line+=" not proved"
    result=1
  else
    line+=" proved"
  fi
  verdict "synthesis $line in ${#units[@]} units and the glue, clears $clears, $(($(date +%s) - start)) s $peak GB"
}

if ((${#units[@]})); then
  prove_by_units
else
  prove_whole
fi

# Second part, register by register. It runs whatever the first part gave.
cp "$out/reference/ref.v.boxes" "$out/layout/in/boxes"
cp "$synth_netlist" "$out/layout/in/ref.v"
cp "$routed_netlist" "$out/layout/in/net.v"
write_job "$out/layout" "$top" "$top" strict "$wall"
line=$(run_job "$out/layout")
verdict "layout $line"
[[ $line == "exit 0 "* ]] || result=1
exit "$result"
