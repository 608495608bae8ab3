#!/usr/bin/env bash
# Test runner: dv/run_tests.sh SUITE [NAME-GLOB]
#
# Environment: JOBS (tests at once, default nproc), BUILD_JOBS (compile jobs
# of each build), SEED (random start state and $urandom, default 1),
# COVERAGE=1 (build with Verilator's line and branch coverage into build/cov),
# BUILD_TIMEOUT (seconds for one build, default 1800).
#
# In coverage runs a C++ harness must write its own data before it returns,
# with contextp->coveragep()->write() under #if VM_COVERAGE. The runner names
# the file by plusarg, and a test that writes none fails.
set -uo pipefail

cd "$(dirname "$0")/.."
root=$PWD

# Simulator commands, from tools/tools.mk unless set already
tool_var() {
  local name=$1
  if [[ -n ${!name:-} ]]; then
    printf '%s\n' "${!name}"
  else
    make -s --no-print-directory -f tools/tools.mk \
      --eval "print-tool-var: ; @printf '%s\n' '\$($name)'" print-tool-var
  fi
}

# One test, run in its own process: --one FILE
run_one() {
  local file=$1
  local name
  name=$(basename "$file" .test)

  local -A cfg=()
  local line key value problem=""
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%$'\r'}
    [[ $line =~ ^[[:space:]]*(#.*)?$ ]] && continue
    if [[ $line =~ ^([A-Z_]+)=(.*)$ ]]; then
      key=${BASH_REMATCH[1]}
      value=${BASH_REMATCH[2]}
      case $key in
        TOP | FILES | HARNESS | DEFINES | PARAMS | INCLUDES | ARGS | TIMEOUT | SUITE | KNOWN_ISSUE)
          cfg[$key]=$value
          ;;
        *) problem="unknown key $key" ;;
      esac
    else
      problem="unparsed line: $line"
    fi
  done <"$file"
  for key in TOP FILES TIMEOUT SUITE; do
    [[ -z ${cfg[$key]:-} ]] && problem="missing $key"
  done
  if [[ -z $problem && ! ${cfg[TIMEOUT]} =~ ^[0-9]+$ ]]; then
    problem="TIMEOUT is not a number of seconds"
  fi

  local dir
  if ((coverage)); then
    dir=build/cov/$name
  else
    dir=build/tests/$name
  fi
  rm -rf "$dir"
  mkdir -p "$dir"

  local verdict reason
  if [[ -n $problem ]]; then
    verdict=FAIL
    reason="$file: $problem"
  else
    build_and_run "$name" "$dir"
  fi

  if [[ $verdict == FAIL && -n ${cfg[KNOWN_ISSUE]:-} ]]; then
    verdict=KNOWN
    reason="$reason; known issue: ${cfg[KNOWN_ISSUE]}"
  elif [[ $verdict == PASS && -n ${cfg[KNOWN_ISSUE]:-} ]]; then
    reason="$reason; passes despite its known issue"
  fi
  printf '%s %s\n' "$verdict" "$reason" >"$dir/result"
  printf '%-5s %-40s %s\n' "$verdict" "$name" "$reason"
}

# Sets verdict and reason
build_and_run() {
  local name=$1 dir=$2
  local top=${cfg[TOP]}
  local -a files=() defines=() params=() includes=() args=() harness=()
  local f
  for f in ${cfg[FILES]}; do files+=(-f "$f"); done
  read -r -a defines <<<"${cfg[DEFINES]:-}"
  for f in ${cfg[PARAMS]:-}; do
    # A bare NAME=VALUE is a parameter of the top
    if [[ $f =~ ^[A-Za-z_][A-Za-z0-9_]*=.+$ ]]; then
      params+=("-G$f")
    else
      params+=("$f")
    fi
  done
  read -r -a includes <<<"${cfg[INCLUDES]:-}"
  read -r -a args <<<"${cfg[ARGS]:-}"
  read -r -a harness <<<"${cfg[HARNESS]:-}"

  local start=$SECONDS status
  local -a run_cmd

  if ((coverage)) || ((${#harness[@]})); then
    # Verilator-style build into obj, then run the binary
    local -a verilate cxx_includes=() kind
    if ((coverage)); then
      read -r -a verilate <<<"$cov_verilate"
      verilate+=(--coverage-line)
    else
      read -r -a verilate <<<"$sim_verilate"
    fi
    if ((${#harness[@]})); then
      kind=(--cc --exe --build)
      for f in "${includes[@]}"; do
        [[ $f == -I* ]] && cxx_includes+=(-CFLAGS "-I$root/${f#-I}")
      done
    else
      kind=(--binary --timing)
    fi
    timeout -k 10 "$build_timeout" "${verilate[@]}" "${kind[@]}" --assert \
      --x-assign unique --x-initial unique -Wno-fatal -j "$build_jobs" \
      -CFLAGS -O1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
      --top-module "$top" -Mdir "$dir/obj" \
      "${defines[@]}" "${params[@]}" "${includes[@]}" "${cxx_includes[@]}" \
      "${files[@]}" "${harness[@]}" >"$dir/build.log" 2>&1
    status=$?
    if ((status != 0)); then
      verdict=FAIL
      if ((status == 124 || status == 137)); then
        reason="build timed out after ${build_timeout} s ($dir/build.log)"
      else
        reason="build failed ($dir/build.log)"
      fi
      return
    fi
    run_cmd=("$dir/obj/V$top" "+verilator+seed+$seed" "+verilator+rand+reset+2")
    ((coverage)) && run_cmd+=("+verilator+coverage+file+$dir/coverage.dat")
    run_cmd+=("${args[@]}")
  else
    # One-step compile and run
    local -a sim
    read -r -a sim <<<"$sim_sv ${sim_sv_seed//@SEED@/$seed}"
    run_cmd=("${sim[@]}" --top-module "$top" "${defines[@]}" "${params[@]}"
      "${includes[@]}" "${files[@]}" "${args[@]}")
  fi

  # A binary that another process still holds open for writing cannot be
  # started yet (ETXTBSY), which happened once right after a large build, so
  # such a start is tried again a few times.
  local attempt
  for attempt in 1 2 3 4 5; do
    timeout -k 10 "${cfg[TIMEOUT]}" "${run_cmd[@]}" >"$dir/run.log" 2>&1 </dev/null
    status=$?
    ((status == 126)) && grep -q 'Text file busy' "$dir/run.log" || break
    sleep $((2 * attempt))
  done
  local took=$((SECONDS - start))
  verdict=FAIL
  if ((status == 124 || status == 137)); then
    reason="timed out after ${cfg[TIMEOUT]} s ($dir/run.log)"
  elif ((status != 0)); then
    reason="exit code $status ($dir/run.log)"
  elif ! grep -qx 'TEST PASSED' "$dir/run.log"; then
    reason="no TEST PASSED line ($dir/run.log)"
  elif ((coverage)) && [[ ! -s $dir/coverage.dat ]]; then
    reason="no coverage data written ($dir/coverage.dat)"
  else
    verdict=PASS
    reason="${took} s"
  fi
}

coverage=${COVERAGE:-0}
seed=${SEED:-1}
build_timeout=${BUILD_TIMEOUT:-1800}

if [[ ${1:-} == --one ]]; then
  sim_sv=$SIM_SV_RESOLVED
  sim_sv_seed=$SIM_SV_SEED_RESOLVED
  sim_verilate=$SIM_VERILATE_RESOLVED
  cov_verilate=$COV_VERILATE_RESOLVED
  build_jobs=$BUILD_JOBS_RESOLVED
  run_one "$2"
  exit 0
fi

if [[ $# -lt 1 || $# -gt 2 ]]; then
  echo "usage: dv/run_tests.sh SUITE [NAME-GLOB]" >&2
  exit 2
fi
suite=$1
pattern=${2:-*}
jobs=${JOBS:-$(nproc)}
((jobs < 1)) && jobs=1
cores=$(nproc)
default_build_jobs=$((cores / jobs))
((default_build_jobs < 1)) && default_build_jobs=1

export COVERAGE=$coverage SEED=$seed BUILD_TIMEOUT=$build_timeout
export BUILD_JOBS_RESOLVED=${BUILD_JOBS:-$default_build_jobs}
export SIM_SV_RESOLVED SIM_SV_SEED_RESOLVED SIM_VERILATE_RESOLVED COV_VERILATE_RESOLVED
SIM_SV_RESOLVED=$(tool_var SIM_SV) || exit 2
SIM_SV_SEED_RESOLVED=$(tool_var SIM_SV_SEED) || exit 2
SIM_VERILATE_RESOLVED=$(tool_var SIM_VERILATE) || exit 2
COV_VERILATE_RESOLVED=${COV_VERILATE:-verilator}
for name in SIM_SV_RESOLVED SIM_VERILATE_RESOLVED COV_VERILATE_RESOLVED; do
  if [[ -z ${!name} ]]; then
    echo "run_tests: no simulator command for ${name%_RESOLVED} in tools/tools.mk" >&2
    exit 2
  fi
  if ! command -v "${!name%% *}" >/dev/null; then
    echo "run_tests: ${!name%% *} not found" >&2
    exit 2
  fi
done

# Select the suite's tests, with unique names
selected=()
declare -A seen=()
while IFS= read -r file; do
  name=$(basename "$file" .test)
  test_suite=$(sed -n 's/^SUITE=//p' "$file" | tr -d '\r' | tail -n 1)
  [[ $test_suite == "$suite" ]] || continue
  [[ $name == $pattern ]] || continue
  if [[ -n ${seen[$name]:-} ]]; then
    echo "run_tests: two tests named $name: ${seen[$name]} and $file" >&2
    exit 2
  fi
  seen[$name]=$file
  selected+=("$file")
done < <(find dv -name '*.test' -type f | sort)

if ((${#selected[@]} == 0)); then
  echo "run_tests: no test of suite $suite matches '$pattern'" >&2
  echo "0 passed, 0 failed"
  exit 2
fi

# Longest time-outs start first, so that a long test does not start last
# and hold up the end of the run
start_order() {
  local file limit
  for file in "${selected[@]}"; do
    limit=$(sed -n 's/^TIMEOUT=//p' "$file" | tr -d '\r' | tail -n 1)
    [[ $limit =~ ^[0-9]+$ ]] || limit=0
    printf '%s %s\n' "$limit" "$file"
  done | sort -s -k1,1nr | cut -d' ' -f2-
}

echo "running ${#selected[@]} test(s) of suite $suite, $jobs at a time, seed $seed"
start_order | xargs -d '\n' -P "$jobs" -n 1 "$0" --one

passed=0
failed=0
known=0
for file in "${selected[@]}"; do
  name=$(basename "$file" .test)
  if ((coverage)); then
    result=build/cov/$name/result
  else
    result=build/tests/$name/result
  fi
  verdict=$(cut -d' ' -f1 "$result" 2>/dev/null)
  case $verdict in
    PASS) passed=$((passed + 1)) ;;
    KNOWN) known=$((known + 1)) ;;
    *)
      failed=$((failed + 1))
      [[ -z $verdict ]] && echo "FAIL  $name: the runner left no result"
      ;;
  esac
done

echo "$known known issue(s) failed, not counted as failures"
echo "$passed passed, $failed failed"
((failed == 0))
