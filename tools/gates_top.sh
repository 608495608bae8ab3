#!/usr/bin/env bash
# Top-level tests on a synthesized netlist with Poppy:
#   tools/gates_top.sh TOP NETLIST OUT-DIR CELL-MODELS -- HARNESS... -- TEST-ARGS...
# Builds the C++ bench on the netlist with poppy verilate (two states, every
# register drawn at random by +verilator+rand+reset+2), runs one test and
# writes its log to OUT-DIR. Exit 0 only if the build works and the bench
# prints TEST PASSED.
set -euo pipefail

top=$1
netlist=$2
out=$3
shift 3
models=()
while (($#)) && [[ $1 != -- ]]; do
  models+=("$1")
  shift
done
shift
harness=()
while (($#)) && [[ $1 != -- ]]; do
  harness+=("$1")
  shift
done
shift
args=("$@")

seed=${SEED:-1}
jobs=${BUILD_JOBS:-2}
root=$PWD
mkdir -p "$out"

status=0
timeout -k 10 "${BUILD_TIMEOUT:-1800}" poppy verilate --cc --exe --build --assert \
  --x-assign unique --x-initial unique -Wno-fatal -j "$jobs" \
  -CFLAGS -O1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
  -CFLAGS "-I$root/dv/model" -CFLAGS "-I$root/dv/top" \
  --top-module "$top" "${models[@]}" "$netlist" "${harness[@]}" \
  -Mdir "$out/obj" >"$out/build.log" 2>&1 || status=$?
if ((status)); then
  echo "gates: build of $top failed (exit $status, $out/build.log)"
  exit 1
fi

timeout -k 10 "${RUN_TIMEOUT:-1800}" "$out/obj/V$top" "+verilator+seed+$seed" \
  "+verilator+rand+reset+2" "${args[@]}" >"$out/run.log" 2>&1 || status=$?
grep -v '^cover ' "$out/run.log" | tail -n 12
if ((status)) || ! grep -qx 'TEST PASSED' "$out/run.log"; then
  echo "gates: the bench on the netlist of $top failed (exit $status, $out/run.log)"
  exit 1
fi
