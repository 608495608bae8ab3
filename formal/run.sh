#!/usr/bin/env bash
# Formal proofs: formal/run.sh [NAME...]
#
# Runs every formal/*.sby (or the named ones, NAME or NAME:TASK) with
# SymbiYosys and prints one line per proof, or per task of a file that has
# tasks. Only a full proof, or a bounded check that reached its stated depth,
# passes. Environment: FORMAL_JOBS (proofs at once, default nproc / 2),
# FORMAL_TIMEOUT (seconds per proof, default 1800).
set -uo pipefail

cd "$(dirname "$0")/.."
work=build/formal-mutants/formal
timeout_s=${FORMAL_TIMEOUT:-1800}

# ABC hangs on a long TMPDIR when TERM is unset, as it is in CI
export TMPDIR=/tmp

# One proof: NAME, or NAME:TASK for one task of NAME.sby
run_proof() {
  local name=${1%%:*} task=""
  [[ $1 == *:* ]] && task=${1#*:}
  local sby=formal/$name.sby
  name=$name${task:+_$task}
  local dir=$work/$name start=$SECONDS status
  rm -rf "$dir"
  timeout -k 10 "$timeout_s" sby -f -d "$dir" "$sby" $task >"$work/$name.log" 2>&1
  status=$?
  local took=$((SECONDS - start))
  local mode depth engine result
  mode=$(sed -n 's/^mode[[:space:]]\+//p' "$sby" | head -n 1)
  depth=$(sed -n 's/^depth[[:space:]]\+//p' "$sby" | head -n 1)
  engine=$(sed -n '/^\[engines\]/{n;p}' "$sby" | head -n 1)
  if ((status == 124 || status == 137)); then
    result="FAIL  undecided, stopped after ${timeout_s} s"
  elif ((status != 0)) || ! grep -q 'DONE (PASS, rc=0)' "$work/$name.log"; then
    local why
    why=$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' "$work/$name.log" | tail -n 1)
    result="FAIL  ${why:-sby exit $status} ($work/$name.log)"
  elif [[ $mode == prove ]]; then
    if grep -q 'successful proof by k-induction' "$work/$name.log"; then
      result="PASS  proved by k-induction (depth ${depth:-20})"
    else
      result="PASS  proved ($engine)"
    fi
  elif [[ $mode == bmc ]]; then
    result="PASS  bounded, no failure in ${depth:-20} cycles"
  else
    result="FAIL  unknown mode '$mode' in $sby"
  fi
  printf '%-18s %s, %d s\n' "$name" "$result" "$took" | tee "$work/$name.result"
}

if [[ ${1:-} == --one ]]; then
  run_proof "$2"
  exit 0
fi

if ! command -v sby >/dev/null || ! command -v yosys >/dev/null; then
  echo "formal: sby or yosys is not on PATH"
  exit 1
fi

if (($# > 0)); then
  files=("$@")
else
  files=()
  for file in formal/*.sby; do
    files+=("$(basename "$file" .sby)")
  done
fi

# A file with tasks gives one proof per task, and NAME:TASK names one of them
names=()
for file in "${files[@]}"; do
  if [[ ! -f formal/${file%%:*}.sby ]]; then
    echo "formal: no formal/${file%%:*}.sby"
    exit 1
  fi
  if [[ $file == *:* ]]; then
    names+=("$file")
    continue
  fi
  tasks=$(sby --dumptasks "formal/$file.sby") || {
    echo "formal: cannot list the tasks of formal/$file.sby"
    exit 1
  }
  if [[ -z $tasks ]]; then
    names+=("$file")
  else
    for task in $tasks; do
      names+=("$file:$task")
    done
  fi
done
if ((${#names[@]} == 0)); then
  echo "formal: no proofs found"
  exit 1
fi

mkdir -p "$work"
rm -f "$work"/*.result
jobs=${FORMAL_JOBS:-$(($(nproc) / 2))}
((jobs < 1)) && jobs=1

printf '%s\n' "${names[@]}" | xargs -P "$jobs" -n 1 "$PWD/formal/run.sh" --one >/dev/null

status=0
for entry in "${names[@]}"; do
  name=${entry/:/_}
  if [[ -f $work/$name.result ]]; then
    cat "$work/$name.result"
    grep -q '^[^ ]* *PASS ' "$work/$name.result" || status=1
  else
    printf '%-18s FAIL  no result\n' "$name"
    status=1
  fi
done
if ((status)); then
  echo "formal: FAILED"
else
  echo "formal: all proofs passed"
fi
exit $status
