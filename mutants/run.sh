#!/usr/bin/env bash
# Mutant runner: mutants/run.sh [UNIT...]
#
# Runs the table's rows of the given units (default: the units listed in
# mutants/units.txt), each on its own copy of the design, and writes the
# outcome column. Environment: JOBS (mutants at once, default nproc),
# MUTANT_REV (take the copies from this git revision instead of the working
# tree), MUTANT_DIR (scratch folder, default build/formal-mutants/mutants).
#
# A row's test field holds name patterns of ci tests, tried in the order
# given, cheapest first. A mutant's tests run one at a time and stop at the
# first test that fails a check, since one failing test decides the outcome.
set -uo pipefail
unset FIRST_FAILURE

cd "$(dirname "$0")/.."
root=$PWD
table=mutants/table.csv
work=${MUTANT_DIR:-build/formal-mutants/mutants}

# Fresh copy of the repository without its build folder: copy_design DEST
copy_design() {
  local dest=$1
  rm -rf "$dest"
  mkdir -p "$dest"
  if [[ -n ${MUTANT_REV:-} ]]; then
    git archive "$MUTANT_REV" | tar -x -C "$dest" || return 1
  else
    tar -c --exclude=./build --exclude=./.git . | tar -x -C "$dest" || return 1
  fi
}

# The ci tests that the patterns select, in the order of the patterns and
# without repeats: tests_of PATTERN...
tests_of() {
  local pattern name
  local -A seen=()
  for pattern in "$@"; do
    while read -r name; do
      # shellcheck disable=SC2053
      [[ $name == $pattern && -z ${seen[$name]:-} ]] || continue
      seen[$name]=1
      echo "$name"
    done <"$work/ci_tests"
  done
}

# Whether a test's result is a kill: a failed check, not a build error or a
# time-out: is_kill RESULT-FILE
is_kill() {
  local state reason
  [[ -f $1 ]] || return 1
  read -r state reason <"$1"
  [[ $state == FAIL && ! $reason =~ ^(build\ failed|build\ timed\ out|timed\ out) ]]
}

# Verdict of one run of the test runner in a copy: verdict DIR
# A kill is a failing test (an assertion, $error, $fatal or the cycle
# watchdog). A build error or a wall-clock time-out is not.
verdict() {
  local dir=$1 file state reason
  local killed="" broken="" slow="" passed=0
  shopt -s nullglob
  for file in "$dir"/build/tests/*/result; do
    read -r state reason <"$file"
    case $state in
      PASS) passed=$((passed + 1)) ;;
      KNOWN) ;;
      FAIL)
        case $reason in
          "build failed"* | "build timed out"*) broken=${broken:-$(basename "$(dirname "$file")")} ;;
          "timed out"*) slow=${slow:-$(basename "$(dirname "$file")")} ;;
          *) killed=${killed:-"$(basename "$(dirname "$file")"): $reason"} ;;
        esac
        ;;
    esac
  done
  if [[ -n $killed ]]; then
    echo "killed|${killed%% (*}"
  elif [[ -n $broken ]]; then
    echo "no build|$broken"
  elif [[ -n $slow ]]; then
    echo "timeout|$slow"
  elif ((passed == 0)); then
    echo "error|no test ran"
  else
    echo "survived|$passed test(s) passed"
  fi
}

# One mutant: --one ID
run_one() {
  local id=$1
  local dest=$work/$id
  local -a row
  mapfile -t row < <(python3 - "$table" "$id" <<'EOF'
import csv, sys
rows = csv.DictReader(l for l in open(sys.argv[1]) if not l.startswith("#"))
for row in rows:
    if row["id"] == sys.argv[2]:
        for key in ("file", "line", "old", "new", "test"):
            print(row[key])
EOF
  )
  local file=${row[0]} line=${row[1]} old=${row[2]} new=${row[3]} test=${row[4]}

  if ! copy_design "$dest"; then
    echo "$id|error|copy failed" >"$work/$id.outcome"
    return
  fi

  # Apply at the recorded line, or where the same text has moved to if it is the only line with
  # that text. A moved line whose text occurs more than once cannot be told apart from its twins,
  # so the row's line number must be brought up to date by hand.
  local applied
  applied=$(python3 - "$dest/$file" "$line" "$old" "$new" <<'EOF'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
matches = [i for i, text in enumerate(lines) if text.strip() == old]
if not matches:
    print("line gone")
    sys.exit()
if number - 1 in matches:
    index = number - 1
elif len(matches) == 1:
    index = matches[0]
else:
    print("line ambiguous")
    sys.exit()
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
open(path, "w").write("\n".join(lines))
print(f"line {index + 1}")
EOF
  )
  if [[ $applied == "line gone" ]]; then
    echo "$id|line gone|$file no longer has the line" >"$work/$id.outcome"
    return
  fi
  if [[ $applied == "line ambiguous" ]]; then
    echo "$id|line ambiguous|$file has the text on several lines, none at line $line" >"$work/$id.outcome"
    printf '%-4s %-9s %s\n' "$id" "ambiguous" "the text is on several lines of $file, none at line $line"
    return
  fi

  # The simulator compiles self-running testbenches and runs them in one step,
  # so a mutant that does not compile would look like a failing test. The
  # whole design is therefore compiled on its own first.
  if ! (cd "$dest" && slang --quiet --top ajr_top -f rtl/ajr.f) >"$dest/compile.log" 2>&1; then
    echo "$id|no build|the mutated design does not compile ($applied)" >"$work/$id.outcome"
    printf '%-4s %-9s %s\n' "$id" "no build" "the mutated design does not compile"
    return
  fi

  local -a patterns names
  read -r -a patterns <<<"$test"
  mapfile -t names < <(tests_of "${patterns[@]}")
  local name
  : >"$dest/run.log"
  for name in "${names[@]}"; do
    (cd "$dest" && JOBS=1 BUILD_JOBS=1 BUILD_TIMEOUT=${BUILD_TIMEOUT:-900} dv/run_tests.sh ci "$name") \
      >>"$dest/run.log" 2>&1
    is_kill "$dest/build/tests/$name/result" && break
  done
  local result
  result=$(verdict "$dest")

  # A survivor with an equivalence proof is proved against an unmutated copy,
  # by eqy or, for a proof that needs a relation eqy cannot state, by SymbiYosys
  local proof=mutants/proofs/$id.eqy
  local -a prover=(eqy -f -d proof proof.eqy)
  if [[ -f mutants/proofs/$id.sby ]]; then
    proof=mutants/proofs/$id.sby
    prover=(sby -f --prefix proof proof.sby)
  fi
  if [[ ${result%%|*} == survived && -f $proof ]]; then
    if copy_design "$work/$id-gold" &&
      sed -e "s#@GOLD@#$root/$work/$id-gold#g" -e "s#@GATE@#$root/$dest#g" "$proof" >"$dest/${prover[-1]}" &&
      (cd "$dest" && timeout -k 10 "${PROOF_TIMEOUT:-1800}" "${prover[@]}") >"$dest/proof.log" 2>&1 &&
      grep -q 'DONE (PASS, rc=0)' "$dest/proof.log"; then
      result="equivalent|proved by $proof"
    else
      result="survived|$proof did not prove it ($dest/proof.log)"
    fi
  fi
  echo "$id|${result%%|*}|${result#*|} ($applied)" >"$work/$id.outcome"
  printf '%-4s %-9s %s\n' "$id" "${result%%|*}" "${result#*|}"
}

if [[ ${1:-} == --one ]]; then
  run_one "$2"
  exit 0
fi

if [[ ! -f $table ]]; then
  echo "mutants: $table is missing"
  exit 1
fi

if (($# > 0)); then
  units=("$@")
else
  mapfile -t units < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' mutants/units.txt)
fi
if ((${#units[@]} == 0)); then
  echo "mutants: no unit selected"
  exit 1
fi

mapfile -t selected < <(python3 - "$table" "${units[@]}" <<'EOF'
import csv, sys
rows = csv.DictReader(l for l in open(sys.argv[1]) if not l.startswith("#"))
for row in rows:
    if row["unit"] in sys.argv[2:]:
        print(row["id"])
EOF
)
if ((${#selected[@]} == 0)); then
  echo "mutants: the table has no rows for ${units[*]}"
  exit 1
fi

rm -rf "$work"
mkdir -p "$work"
jobs=${JOBS:-$(nproc)}
((jobs < 1)) && jobs=1

# Names of the ci tests, for the rows' patterns
while IFS= read -r file; do
  [[ $(sed -n 's/^SUITE=//p' "$file" | tr -d '\r' | tail -n 1) == ci ]] && basename "$file" .test
done < <(find dv -name '*.test' -type f | sort) >"$work/ci_tests"

echo "mutants: units ${units[*]}, ${#selected[@]} row(s), $jobs at a time"
printf '%s\n' "${selected[@]}" | xargs -P "$jobs" -n 1 "$root/mutants/run.sh" --one

# A kill counts only if the test that made it passes on the unmutated design.
# Every such test is run once on an unmutated copy, after the mutants, so that
# only the tests that decided an outcome are run twice.
mapfile -t killers < <(sed -n 's/^[^|]*|killed|\([^:]*\):.*/\1/p' "$work"/*.outcome 2>/dev/null | sort -u)
: >"$work/baseline_failed"
if ((${#killers[@]})); then
  dest=$work/baseline
  copy_design "$dest" || { echo "mutants: copy failed"; exit 1; }
  printf '%s\n' "${killers[@]}" | (cd "$dest" &&
    xargs -P "$jobs" -I '{}' env JOBS=1 BUILD_JOBS=1 dv/run_tests.sh ci '{}') >"$dest/run.log" 2>&1
  for test in "${killers[@]}"; do
    read -r state _ <"$dest/build/tests/$test/result" 2>/dev/null || state=none
    if [[ $state != PASS ]]; then
      echo "mutants: the unmutated design fails $test ($dest/build/tests/$test)"
      echo "$test" >>"$work/baseline_failed"
    fi
  done
  echo "mutants: ${#killers[@]} killing test(s) run on the unmutated design"
fi

# Outcome column, and the verdict
printf '%s\n' "${selected[@]}" >"$work/selected"
python3 - "$table" "$work" <<'EOF'
import csv, sys
from pathlib import Path
table, work = Path(sys.argv[1]), Path(sys.argv[2])
selected = set((work / "selected").read_text().split())
baseline_failed = set((work / "baseline_failed").read_text().split())
text = table.read_text().split("\n")
comments = [line for line in text if line.startswith("#")]
rows = list(csv.DictReader(line for line in text if line and not line.startswith("#")))
fields = list(rows[0].keys())
counts = {}
failed = False
for row in rows:
    if row["id"] not in selected:
        continue
    outcome_file = work / f"{row['id']}.outcome"
    if not outcome_file.exists():
        print(f"mutants: {row['id']} left no outcome")
        failed = True
        continue
    _, outcome, detail = outcome_file.read_text().strip().split("|", 2)
    if outcome == "killed" and detail.split(":")[0] in baseline_failed:
        outcome = "error"
        detail = f"killed by {detail.split(':')[0]}, which fails on the unmutated design too"
    row["outcome"] = outcome
    counts[outcome] = counts.get(outcome, 0) + 1
    waived = row["note"].startswith("waived")
    if outcome in ("killed", "equivalent") or (outcome == "survived" and waived):
        continue
    # A survivor that is neither killed nor proved equivalent stays listed as
    # a known issue, and only a new survivor fails the run
    if outcome == "survived" and row["note"].startswith("known survivor"):
        print(f"mutants: {row['id']} survived, listed as a known issue")
        continue
    failed = True
    print(f"mutants: {row['id']} {outcome} ({detail}) {row['file']}: {row['new']}")
with table.open("w", newline="") as handle:
    handle.write("\n".join(comments) + "\n")
    writer = csv.DictWriter(handle, fieldnames=fields, lineterminator="\n")
    writer.writeheader()
    writer.writerows(rows)
print("mutants: " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
sys.exit(1 if failed else 0)
EOF
status=$?
if ((status)); then
  echo "mutants: FAILED"
else
  echo "mutants: every mutant killed, proved equivalent, waived or listed as a known survivor"
fi
exit $status
