#!/usr/bin/env bash
# Test runner: dv/run_tests.sh SUITE [NAME-GLOB]
#
# Environment: JOBS (tests at once, default nproc), BUILD_JOBS (compile jobs
# of each build), SEED (random start state and $urandom, default 1),
# COVERAGE=1 (build with Verilator's line, branch and cover-property
# coverage into build/cov, one build shared by the tests that differ only in
# ARGS; tests of the tops in UNCOVERED_TOPS run in the simulator without
# coverage),
# BUILD_TIMEOUT (seconds for one build, default 1800, or 7200 when covered),
# FIRST_FAILURE=1 (start no further test once one has failed a check, for
# the mutant runs, where one failing test decides the outcome; a build
# failure or a time-out does not stop the run, and the tests left out are
# marked SKIP).
#
# A test file with KNOWN_ISSUE=, which describes an issue not yet mended,
# names the failure that the issue causes in KNOWN_ERROR=, an extended
# regular expression. A C++ bench lists each distinct failed check with its
# count before its verdict ("failed 3 times: CHECK" under "failed checks: N"),
# and the test is reported KNOWN, which does not fail the run, only when it
# ended with exit code 1 on TEST FAILED after that list and KNOWN_ERROR
# matches every line of the list whole. The cycle watchdog, a bench stopped
# by an exception and an error of the model (an RTL assertion or $error) are
# never excused. Any other failure, a missing list and a KNOWN_ISSUE without
# KNOWN_ERROR fail the test.
#
# A test file with an UNCOVERED= line, which gives the reason, runs in the
# simulator without coverage in a covered run too, as do the tests of the
# tops in UNCOVERED_TOPS.
#
# A test file may list cover points in COVERS=, separated by spaces, with a
# bench point that has spaces in its name in double quotes. In a covered
# run the test fails unless each was hit at least once in its own run: a
# cover property of the RTL by its label, summed over every instance, and a
# point of the bench by its "cover NAME: COUNT" line. A test that a covered
# run takes without coverage has only the bench's lines, so there a cover
# property of the RTL cannot be found and fails the test.
#
# Each test leaves resources in its folder (build and run: wall seconds, user
# and system CPU seconds, peak memory in kB), and the run ends with their sum,
# the longest test and the largest memory, so that the time of a run on
# another machine can be estimated from a run on a busy one.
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

# Command with its CPU time and peak memory: timed FILE COMMAND...
# FILE gets one line, wall user system kB. Without /usr/bin/time the command
# runs as it is and FILE says so.
timed() {
  local file=$1
  shift
  if [[ -x /usr/bin/time ]]; then
    /usr/bin/time -o "$file" -f '%e %U %S %M' "$@"
  else
    echo "unmeasured" >"$file"
    "$@"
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
        TOP | FILES | HARNESS | DEFINES | PARAMS | INCLUDES | ARGS | TIMEOUT | SUITE | KNOWN_ISSUE | KNOWN_ERROR | COVERS | UNCOVERED)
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
  if [[ -z $problem && -n ${cfg[KNOWN_ISSUE]:-} && -z ${cfg[KNOWN_ERROR]:-} ]]; then
    problem="KNOWN_ISSUE without the KNOWN_ERROR that it excuses"
  elif [[ -z $problem && -n ${cfg[KNOWN_ERROR]:-} && -z ${cfg[KNOWN_ISSUE]:-} ]]; then
    problem="KNOWN_ERROR without a KNOWN_ISSUE"
  elif [[ -z $problem && -n ${cfg[KNOWN_ERROR]:-} ]]; then
    [[ "" =~ ${cfg[KNOWN_ERROR]} ]]
    (($? == 2)) && problem="KNOWN_ERROR is not an extended regular expression"
  fi

  local dir
  if ((coverage)); then
    dir=build/cov/$name
  else
    dir=build/tests/$name
  fi
  rm -rf "$dir"
  mkdir -p "$dir"

  local verdict reason run_status=""
  if [[ -n $problem ]]; then
    verdict=FAIL
    reason="$file: $problem"
  elif [[ -n $stop_flag && -e $stop_flag ]]; then
    verdict=SKIP
    reason="not run, $(cat "$stop_flag") failed before it (FIRST_FAILURE=1)"
  else
    build_and_run "$name" "$dir"
  fi
  # The build pass of a covered run only makes the shared build
  ((build_only)) && return

  local why
  if [[ $verdict == FAIL && -n ${cfg[KNOWN_ISSUE]:-} && -n $run_status ]]; then
    if named_failure "$dir/run.log" "$run_status"; then
      verdict=KNOWN
      reason="$reason; known issue: ${cfg[KNOWN_ISSUE]}"
    else
      reason="$reason; not its known issue: $why"
    fi
  elif [[ $verdict == PASS && -n ${cfg[KNOWN_ISSUE]:-} ]]; then
    reason="$reason; passes despite its known issue"
  fi
  if [[ $verdict == FAIL && -n $stop_flag ]] && [[ ! $reason =~ ^(build|timed\ out) ]]; then
    echo "$name" >"$stop_flag"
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

  local covered=$coverage
  if ((coverage)) && [[ " $uncovered_tops " == *" $top "* ]]; then
    covered=0
    echo "$top, run without coverage" >"$dir/uncovered"
  elif ((coverage)) && [[ -n ${cfg[UNCOVERED]:-} ]]; then
    covered=0
    echo "run without coverage: ${cfg[UNCOVERED]}" >"$dir/uncovered"
  fi

  if ((covered)) || ((${#harness[@]})); then
    # Verilator-style build into obj, then run the binary
    local -a verilate cxx_includes=() kind
    local obj=$dir/obj build_log=$dir/build.log
    if ((covered)); then
      read -r -a verilate <<<"$cov_verilate"
      verilate+=(--coverage-line --coverage-user)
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
    # A covered build compiles the code that runs only once (Verilator's
    # Slow files, which hold the coverage points' declarations) without
    # optimization. That half of the covered ajr_top_p32_l2 build took 263 s
    # of CPU time at -O1 and 87 s at -O0. The -O1 of CFLAGS would override
    # it, so covered builds leave it out.
    local make_flags="OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"
    local -a cflags=(-CFLAGS -O1)
    # With -j, Verilator also joins its C++ files into as many files as
    # there are compile jobs. With one job the four-lane top became a single
    # file whose compile took 3.4 GB, so covered builds keep the files apart.
    # Apart, the whole build peaked at 2.1 GB in about the same CPU time.
    local -a groups=()
    if ((covered)); then
      make_flags="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
      cflags=()
      groups=(--output-groups 0)
      [[ -n $objcache ]] && make_flags+=" OBJCACHE=$objcache"
    fi
    local -a build_cmd=("${verilate[@]}" "${kind[@]}" --assert
      --x-assign unique --x-initial unique -Wno-fatal -j "$build_jobs" "${groups[@]}"
      "${cflags[@]}" -MAKEFLAGS "$make_flags"
      --top-module "$top"
      "${defines[@]}" "${params[@]}" "${includes[@]}" "${cxx_includes[@]}"
      "${files[@]}" "${harness[@]}")
    if ((coverage)); then
      # Tests with the same sources and parameters share one build, which
      # the first of them makes under a lock while the others wait. In a
      # covered run that holds for the uncovered tops too.
      local key
      key=$(printf '%s\n' "${build_cmd[@]}" | sha1sum | cut -c1-12)
      obj=build/cov/builds/$top-$key
      build_log=$obj.log
      mkdir -p build/cov/builds
      (
        flock 9
        [[ -e $obj.status ]] && exit "$(cat "$obj.status")"
        rm -rf "$obj"
        timed "$obj.time" timeout -k 10 "$build_timeout" "${build_cmd[@]}" -Mdir "$obj" >"$build_log" 2>&1
        echo $? >"$obj.status"
        exit "$(cat "$obj.status")"
      ) 9>"$obj.lock"
      status=$?
      printf '%s\n' "$build_log" >"$dir/build.log"
    else
      timed "$dir/build.time" timeout -k 10 "$build_timeout" "${build_cmd[@]}" -Mdir "$obj" >"$build_log" 2>&1
      status=$?
    fi
    if ((status != 0)); then
      verdict=FAIL
      if ((status == 124 || status == 137)); then
        reason="build timed out after ${build_timeout} s ($build_log)"
      else
        reason="build failed ($build_log)"
      fi
      return
    fi
    ((build_only)) && return
    run_cmd=("$obj/V$top" "+verilator+seed+$seed" "+verilator+rand+reset+2")
    ((covered)) && run_cmd+=("+verilator+coverage+file+$dir/coverage.dat")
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
    timed "$dir/run.time" timeout -k 10 "${cfg[TIMEOUT]}" "${run_cmd[@]}" >"$dir/run.log" 2>&1 </dev/null
    status=$?
    ((status == 126)) && grep -q 'Text file busy' "$dir/run.log" || break
    sleep $((2 * attempt))
  done
  run_status=$status
  local took=$((SECONDS - start))
  verdict=FAIL
  if ((status == 124 || status == 137)); then
    reason="timed out after ${cfg[TIMEOUT]} s ($dir/run.log)"
  elif ((status != 0)); then
    reason="exit code $status ($dir/run.log)"
  elif ! grep -qx 'TEST PASSED' "$dir/run.log"; then
    reason="no TEST PASSED line ($dir/run.log)"
  elif ((covered)) && [[ ! -s $dir/coverage.dat ]]; then
    reason="no coverage data written ($dir/coverage.dat)"
  else
    verdict=PASS
    reason="${took} s"
    [[ -n ${cfg[COVERS]:-} ]] && check_covers "$dir" "$covered"
  fi
}

# Whether a failed run shows the failure that its KNOWN_ERROR names and no
# other: named_failure LOG STATUS. Sets why when it does not.
named_failure() {
  local log=$1 status=$2 check
  why=""
  if ((status != 1)); then
    why="exit code $status, not the bench's failure"
    return 1
  fi

  # The distinct failed checks, which the bench lists under a count line
  # just before its verdict
  local -a checks=()
  mapfile -t checks < <(awk '
    /^failed checks: [0-9]+$/ { listed = $3; n = 0; kept = ""; next }
    listed > n && /^failed [0-9]+ times: / { kept = kept $0 "\n"; ++n; next }
    /^TEST FAILED$/ && listed > 0 && n == listed { found = kept }
    /^TEST PASSED$/ { found = ""; exit }
    END { printf "%s", found }' "$log")
  if ((${#checks[@]} == 0)); then
    why="no list of failed checks before TEST FAILED"
    return 1
  fi
  for check in "${checks[@]}"; do
    if [[ $check =~ ^failed\ [0-9]+\ times:\ (cycle\ watchdog\ |stopped:\ |the\ model\ reported\ an\ error) ]]; then
      why="failed check never excused: $check"
      return 1
    fi
    if [[ ! $check =~ ^(${cfg[KNOWN_ERROR]})$ ]]; then
      why="failed check that KNOWN_ERROR does not name: $check"
      return 1
    fi
  done
}

# Cover points that the test's own run must hit: check_covers DIR COVERED
# Sets verdict and reason when one is missed or cannot be found.
check_covers() {
  local dir=$1 covered=$2
  local -a names=()
  local rest=${cfg[COVERS]} point
  while [[ $rest =~ ^[[:space:]]*(\"([^\"]*)\"|([^[:space:]\"]+))(.*)$ ]]; do
    names+=("${BASH_REMATCH[2]}${BASH_REMATCH[3]}")
    rest=${BASH_REMATCH[4]}
  done
  if [[ -n ${rest//[[:space:]]/} ]]; then
    verdict=FAIL
    reason="COVERS= cannot be read from: $rest"
    return
  fi
  if ((!coverage)); then
    reason+="; COVERS not checked, no coverage in this run"
    return
  fi

  # Counts as NAME<TAB>COUNT, from the RTL's cover properties in every data
  # file of the run and from the bench's cover lines
  local counts
  counts=$(
    {
      ((covered)) && cat "$dir"/coverage.dat "$dir"/coverage.dat.* 2>/dev/null |
        awk -F "'" '/^C / && index($2, "\001t\002user\001") {
          n = split($2, pair, "\001"); label = ""
          for (i = 1; i <= n; i++) if (substr(pair[i], 1, 2) == "o\002") label = substr(pair[i], 3)
          if (label != "") count[label] += $3
        } END { for (label in count) printf "%s\t%d\n", label, count[label] }'
      sed -n 's/^cover \(.*\): \([0-9][0-9]*\)$/\1\t\2/p' "$dir/run.log"
    } | awk -F '\t' '{ count[$1] += $2 } END { for (name in count) printf "%s\t%d\n", name, count[name] }'
  )
  local missed="" unknown="" count
  for point in "${names[@]}"; do
    count=$(awk -F '\t' -v name="$point" '$1 == name { print $2 }' <<<"$counts")
    if [[ -z $count ]]; then
      unknown+="${unknown:+, }$point"
    elif ((count == 0)); then
      missed+="${missed:+, }$point"
    fi
  done
  if [[ -n $unknown ]]; then
    verdict=FAIL
    reason="cover point not found in the run's data: $unknown ($dir)"
    ((covered)) || reason+=", which has the bench's points only"
  elif [[ -n $missed ]]; then
    verdict=FAIL
    reason="cover point not hit: $missed ($dir)"
  elif ((covered)); then
    reason+=", ${#names[@]} cover point(s) hit"
  else
    reason+=", ${#names[@]} cover point(s) hit in the bench's report"
  fi
}

coverage=${COVERAGE:-0}
seed=${SEED:-1}

# Tops whose tests a covered run takes through the simulator without
# coverage. Verilator's covered build of the shipped top takes about an
# hour. Those of the four-lane and eight-lane tops took 2,282 s and 1,693 s
# of CPU time against 43 s and 34 s in the simulator, because Verilator
# emits the code of every lane instance apart. Their lanes run the same RTL
# as the 2 + 1 lane build, and the bench's points in their COVERS lines are
# checked from its report.
uncovered_tops=${UNCOVERED_TOPS-ajr_top ajr_top_p64_l4 ajr_top_p32_l8}

# A covered build of a whole lane or the top takes several times longer, and
# in CI it shares the cores with every other step: the four-lane top's build
# (about 1,900 s of CPU time) ran past 3,600 s on a loaded 8-core machine
if ((coverage)); then
  build_timeout=${BUILD_TIMEOUT:-7200}
else
  build_timeout=${BUILD_TIMEOUT:-1800}
fi

# Covered builds compile the same Verilator runtime and, on a rerun, mostly
# the same model, so they go through ccache where it is installed
objcache=""
if ((coverage)) && command -v ccache >/dev/null; then
  objcache=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
fi

build_only=0
[[ ${1:-} == --build ]] && build_only=1
if [[ ${1:-} == --one || ${1:-} == --build ]]; then
  sim_sv=$SIM_SV_RESOLVED
  sim_sv_seed=$SIM_SV_SEED_RESOLVED
  sim_verilate=$SIM_VERILATE_RESOLVED
  cov_verilate=$COV_VERILATE_RESOLVED
  build_jobs=$BUILD_JOBS_RESOLVED
  stop_flag=${STOP_FLAG_RESOLVED:-}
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
if ((coverage)); then
  results=build/cov
else
  results=build/tests
fi
mkdir -p "$results"
export STOP_FLAG_RESOLVED=""
if [[ ${FIRST_FAILURE:-0} == 1 ]]; then
  STOP_FLAG_RESOLVED=$results/first_failure
  rm -f "$STOP_FLAG_RESOLVED"
fi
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

# Shared covered builds last one run, so a changed source is always rebuilt
((coverage)) && rm -rf build/cov/builds

# A covered run first makes each distinct build once, the top-level builds
# and the other C++ harnesses (the larger ones) first, so no test waits on
# another's build
if ((coverage)); then
  declare -A build_seen=()
  top_builds=()
  harness_builds=()
  other_builds=()
  for file in "${selected[@]}"; do
    key=$(grep -E '^(TOP|FILES|HARNESS|DEFINES|PARAMS|INCLUDES|UNCOVERED)=' "$file" | tr -d '\r' | sha1sum)
    [[ -n ${build_seen[$key]:-} ]] && continue
    build_seen[$key]=1
    if grep -q '^FILES=.*\(rtl/ajr\.f\|dv/builds/\)' "$file"; then
      top_builds+=("$file")
    elif grep -q '^HARNESS=' "$file"; then
      harness_builds+=("$file")
    else
      other_builds+=("$file")
    fi
  done
  builds=("${top_builds[@]}" "${harness_builds[@]}" "${other_builds[@]}")
  echo "building ${#builds[@]} build(s), $jobs at a time"
  ((${#builds[@]})) && printf '%s\n' "${builds[@]}" | xargs -d '\n' -P "$jobs" -n 1 "$0" --build
  echo "builds done after $SECONDS s"
fi

echo "running ${#selected[@]} test(s) of suite $suite, $jobs at a time, seed $seed"
start_order | xargs -d '\n' -P "$jobs" -n 1 "$0" --one

passed=0
failed=0
known=0
skipped=0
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
    SKIP) skipped=$((skipped + 1)) ;;
    *)
      failed=$((failed + 1))
      [[ -z $verdict ]] && echo "FAIL  $name: the runner left no result"
      ;;
  esac
done

echo "$known known issue(s) failed, not counted as failures"
((skipped)) && echo "$skipped test(s) not run after the first failure"
# Resources of each test, as NAME BUILD-WALL BUILD-CPU BUILD-KB RUN-WALL
# RUN-CPU RUN-KB. A shared covered build is counted with the first test that
# names it.
declare -A build_counted=()
for file in "${selected[@]}"; do
  name=$(basename "$file" .test)
  dir=$results/$name
  build_time=$dir/build.time
  if ((coverage)) && [[ -s $dir/build.log ]]; then
    build_time=$(head -n 1 "$dir/build.log")
    build_time=${build_time%.log}.time
    [[ -n ${build_counted[$build_time]:-} ]] && build_time=/dev/null
    build_counted[$build_time]=1
  fi
  build_line=$(tail -n 1 "$build_time" 2>/dev/null)
  run_line=$(tail -n 1 "$dir/run.time" 2>/dev/null)
  awk -v name="$name" -v build="$build_line" -v run="$run_line" 'BEGIN {
    nb = split(build, b, " "); nr = split(run, r, " ")
    if (nb != 4) { b[1] = 0; b[2] = 0; b[3] = 0; b[4] = 0 }
    if (nr != 4) { r[1] = 0; r[2] = 0; r[3] = 0; r[4] = 0 }
    printf "%s %.1f %.1f %d %.1f %.1f %d\n", name, b[1], b[2] + b[3], b[4], r[1], r[2] + r[3], r[4]
  }'
done >"$results/resources.txt"
awk -v wall="$SECONDS" '
  { build_cpu += $3; run_cpu += $6; test = $2 + $5
    if (test > longest) { longest = test; longest_name = $1 }
    if ($4 > memory) { memory = $4; memory_name = $1 " build" }
    if ($7 > memory) { memory = $7; memory_name = $1 " run" } }
  END {
    printf "resources: %d s wall, %d s CPU (builds %d s, runs %d s), longest test %s %d s,", \
      wall, build_cpu + run_cpu, build_cpu, run_cpu, longest_name, longest
    printf " largest memory %.1f GB (%s)\n", memory / 1048576, memory_name
  }' "$results/resources.txt"
echo "$passed passed, $failed failed"
((failed == 0))
