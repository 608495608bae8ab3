#!/usr/bin/env bash
# Coverage report of a covered run: dv/coverage_report.sh [TARGET-PERCENT]
#
# Merges build/cov/*/coverage.dat (COVERAGE_RUNS) of the tests that passed or
# failed as known issues, and writes build/coverage/summary.txt (COVERAGE_OUT)
# with the line and branch figures of the RTL, one row per RTL file, the
# excluded lines, the count of every cover property of the RTL and of every
# cover point of the test plan. Exits 1 below the target or when anything is
# missing, including a cover property or plan point that no test counts and
# a point of the bench that the plan does not list.
set -uo pipefail

cd "$(dirname "$0")/.."
target=${1:-90}
runs=${COVERAGE_RUNS:-build/cov}
out=${COVERAGE_OUT:-build/coverage}
verilator_coverage=${VERILATOR_COVERAGE:-verilator_coverage}
mkdir -p "$out"

# Data of the tests that ran to a verdict
data=()
counted_tests=()
tests_merged=0
failed_tests=()
known_without_data=()
uncovered_tests=()
shopt -s nullglob
for result in "$runs"/*/result; do
  dir=${result%/result}
  verdict=$(cut -d' ' -f1 "$result")
  if [[ -e $dir/uncovered && ( $verdict == PASS || $verdict == KNOWN ) ]]; then
    uncovered_tests+=("$(basename "$dir")")
  elif [[ $verdict == PASS || $verdict == KNOWN ]]; then
    # A harness that runs models one after another writes one file for each
    if [[ -s $dir/coverage.dat ]]; then
      data+=("$dir"/coverage.dat "$dir"/coverage.dat.*)
      counted_tests+=("$dir")
      tests_merged=$((tests_merged + 1))
    elif [[ $verdict == KNOWN ]]; then
      # A known issue that stopped before writing is listed, not failed
      known_without_data+=("$(basename "$dir")")
    else
      failed_tests+=("$(basename "$dir") (no coverage data)")
    fi
  else
    failed_tests+=("$(basename "$dir")")
  fi
done
if ((!${#data[@]})); then
  echo "coverage: no coverage data in $runs"
  exit 1
fi

"$verilator_coverage" --write "$out/merged.dat" "${data[@]}" || exit 1

# RTL files that must have data, without the macro models
mapfile -t sources < <(grep -v '^rtl/macro/' rtl/ajr.f | grep '\.sv$')
mapfile -t modules < <(grep -l '^module' "${sources[@]}")

# Cover properties count as neither lines nor branches, so the line and
# branch figures come from the data without them
grep -av $'\001t\002user\001' "$out/merged.dat" >"$out/merged_code.dat"
"$verilator_coverage" --write-info "$out/merged.info" "$out/merged_code.dat" || exit 1
rm -rf "$out/annotated"
"$verilator_coverage" --annotate "$out/annotated" "$out/merged.dat" >/dev/null || exit 1

# Cover properties of the RTL, as FILE<TAB>LABEL from the sources and as
# TEST<TAB>LABEL<TAB>COUNT from each test's data
awk '
  FNR == 1 { label = "" }
  /^[[:space:]]*[A-Za-z_][A-Za-z0-9_]*[[:space:]]*:[[:space:]]*$/ { label = $1; sub(/:$/, "", label); next }
  /cover[[:space:]]+property/ {
    if (match($0, /^[[:space:]]*[A-Za-z_][A-Za-z0-9_]*[[:space:]]*:[[:space:]]*cover/)) {
      label = $0; sub(/^[[:space:]]*/, "", label); sub(/[[:space:]]*:.*/, "", label)
    }
    printf "%s\t%s\n", FILENAME, (label == "" ? "(unnamed, line " FNR ")" : label)
  }
  !/^[[:space:]]*$/ { label = "" }
' "${sources[@]:-/dev/null}" >"$out/cover_properties.txt" 2>/dev/null


# Exclusions: lines between `ifndef SYNTHESIS and its `else or `endif hold
# the assertions and their helper logic, which synthesis never sees
awk '
  FNR == 1 {
    if (inside) print previous, first, "-", "unterminated ifndef SYNTHESIS"
    depth = 0; inside = 0; previous = FILENAME
  }
  /^[[:space:]]*`if(n)?def[[:space:]]/ {
    depth++
    if (!inside && $1 == "`ifndef" && $2 == "SYNTHESIS") { inside = depth; first = FNR }
    next
  }
  /^[[:space:]]*`(else|elsif)/ {
    if (inside == depth) { print FILENAME, first, FNR, "assertions under ifndef SYNTHESIS"; inside = 0 }
    next
  }
  /^[[:space:]]*`endif/ {
    if (inside == depth) { print FILENAME, first, FNR, "assertions under ifndef SYNTHESIS"; inside = 0 }
    depth--
    next
  }
  END { if (inside) print previous, first, "-", "unterminated ifndef SYNTHESIS" }
' "${modules[@]}" >"$out/excluded.txt"
if grep -q unterminated "$out/excluded.txt"; then
  echo "coverage: an ifndef SYNTHESIS block has no end:"
  grep unterminated "$out/excluded.txt"
  exit 1
fi

# Cover properties of the RTL that each test counted
for dir in "${counted_tests[@]}"; do
  cat "$dir"/coverage.dat "$dir"/coverage.dat.* 2>/dev/null |
    awk -F "'" -v test="$(basename "$dir")" '/^C / && index($2, "\001t\002user\001") {
      n = split($2, pair, "\001"); file = ""; label = ""
      for (i = 1; i <= n; i++) {
        if (substr(pair[i], 1, 2) == "f\002") file = substr(pair[i], 3)
        if (substr(pair[i], 1, 2) == "o\002") label = substr(pair[i], 3)
      }
      if (file ~ /^rtl\// && file !~ /^rtl\/macro\//) count[file "\t" label] += $3
    } END { for (key in count) printf "%s\t%s\t%d\n", test, key, count[key] }'
done >"$out/cover_property_counts.tsv"

# Cover points the bench printed, as TEST<TAB>POINT<TAB>COUNT, from the
# tests whose data is merged and from those run without coverage. A
# top-level test prints every point it knows, hit or not, so one that
# printed none did not reach its end.
silent_tests=()
for dir in "${counted_tests[@]}" "${uncovered_tests[@]/#/$runs/}"; do
  name=$(basename "$dir")
  lines=$(sed -n "s/^cover \(.*\): \([0-9][0-9]*\)$/$name\t\1\t\2/p" "$dir/run.log" 2>/dev/null)
  if [[ -n $lines ]]; then
    printf '%s\n' "$lines"
  elif grep -qs '^HARNESS=.*dv/top/' "$(find dv -name "$name.test" -print -quit)"; then
    silent_tests+=("$name")
  fi
done >"$out/cover_points.tsv"

# Cover points of the test plan, under the names the bench counts them by,
# as POINT<TAB>NOTE. The marker reads are counted per physical lane, up to
# the nine of the shipped build. In the ci suite the reads of lanes 3 to 8
# come from top_marker_reads_l8 alone, and the note names the long tests that
# also reached them when run on their own.
{
  printf '%s\t\n' \
    "group marker beat" \
    "erased beat" \
    "pi step of +4 codes" \
    "pi step of -4 codes" \
    "remap request" \
    "remap response accepted" \
    "remap response refused" \
    "remap response stale" \
    "remap request timed out" \
    "commit result 0" \
    "commit result 1" \
    "commit result 2" \
    "commit result 3" \
    "commit result 4" \
    "commit result 5" \
    "master handoff" \
    "bank swap at a marker word" \
    "bank swap on a marker beat" \
    "lane at deskew delay DMIN" \
    "lane at deskew delay DESKEW_DEPTH - 1" \
    "threshold tie" \
    "pass tie" \
    "saturated shifted level" \
    "choice tie" \
    "early beaten on average" \
    "late by bias"
  for lane in 0 1 2; do
    printf '%s\t\n' "marker read, lane $lane aligned" "marker read, lane $lane not aligned"
  done
  printf '%s\t%s\n' \
    "marker read, lane 3 aligned" "top_skew_64_late_l4 top_planned_switch_l4 top_phase_jump_l4 top_repair_l8" \
    "marker read, lane 3 not aligned" "top_planned_switch_l4 top_repair_l8" \
    "marker read, lane 4 aligned" "top_skew_64_late_l4 top_phase_jump_l4 top_repair_l8" \
    "marker read, lane 4 not aligned" "top_planned_switch_l4 top_repair_l8"
  for lane in 5 6 7; do
    printf '%s\t%s\n' "marker read, lane $lane aligned" top_repair_l8 "marker read, lane $lane not aligned" top_repair_l8
  done
  printf '%s\t\n' "marker read, lane 8 aligned"
  printf '%s\t%s\n' "marker read, lane 8 not aligned" top_repair_l8
} >"$out/planned_points.txt"

status=0
{
  echo "covered tests merged: $tests_merged"
  if ((${#uncovered_tests[@]})); then
    echo "tests run without coverage (cover points from the bench only): ${uncovered_tests[*]}"
  fi
  if ((${#known_without_data[@]})); then
    echo "known-issue tests without data, not counted: ${known_without_data[*]}"
  fi
  if ((${#failed_tests[@]})); then
    echo "tests left out (failed or wrote no data): ${failed_tests[*]}"
    status=1
  fi
  echo

  awk -v target="$target" -v expected="${modules[*]}" -v listed="${sources[*]}" '
    FILENAME ~ /excluded\.txt$/ {
      for (line = $2; line <= $3; line++) excluded[$1 ":" line] = 1
      excluded_lines[$1] += $3 - $2 + 1
      next
    }
    # Branch arms from the points of the merged data, one per file, line,
    # column and kind over every instance and parameter set. The info file
    # is not used for them, because it gives BRDA records only for lines
    # with more than one point.
    FILENAME ~ /merged_code\.dat$/ {
      if ($0 !~ /^C /) next
      split("", point)
      fields = split($2, pair, "\001")
      for (i = 1; i <= fields; i++) {
        split(pair[i], part, "\002")
        point[part[1]] = part[2]
      }
      file = point["f"]
      if (file !~ /^rtl\// || file ~ /^rtl\/macro\// || point["o"] == "block") next
      if ((file ":" point["l"]) in excluded) next
      key = file ":" point["l"] ":" point["n"] ":" point["o"]
      if (!(key in branch_hit)) { branch_hit[key] = 0; branches[file]++ }
      if ($3 + 0 > 0 && !branch_hit[key]) { branch_hit[key] = 1; branches_hit[file]++ }
      next
    }
    /^SF:/ {
      file = substr($0, 4)
      keep = (file ~ /^rtl\// && file !~ /^rtl\/macro\//)
      if (keep) seen[file] = 1
      next
    }
    !keep { next }
    /^DA:/ {
      split(substr($0, 4), field, ",")
      key = file ":" field[1]
      if (key in excluded) next
      if (!(key in line_hit)) { line_hit[key] = 0; lines[file]++ }
      if (field[2] > 0 && !line_hit[key]) { line_hit[key] = 1; lines_hit[file]++ }
      next
    }
    END {
      count = split(expected, module_files, " ")
      for (i = 1; i <= count; i++)
        if (!(module_files[i] in seen)) { printf "coverage: no test covers %s\n", module_files[i]; missing++ }

      printf "%-28s %18s %18s %9s\n", "RTL file", "lines", "branches", "excluded"
      count = split(listed, source_files, " ")
      for (i = 1; i <= count; i++) {
        f = source_files[i]
        if (!(f in seen)) continue
        lp = lines[f] ? 100 * lines_hit[f] / lines[f] : 100
        bp = branches[f] ? 100 * branches_hit[f] / branches[f] : 100
        printf "%-28s %6.1f%% %4d/%-5d %6.1f%% %4d/%-5d %9d\n", substr(f, 5), lp, lines_hit[f], lines[f], bp, branches_hit[f], branches[f], excluded_lines[f]
        all_lines += lines[f]; all_lines_hit += lines_hit[f]
        all_branches += branches[f]; all_branches_hit += branches_hit[f]
      }
      if (!all_lines) { print "coverage: no RTL lines measured"; exit 1 }
      line_pct = 100 * all_lines_hit / all_lines
      branch_pct = all_branches ? 100 * all_branches_hit / all_branches : 0
      printf "\nline coverage   %6.2f%% (%d of %d)\n", line_pct, all_lines_hit, all_lines
      printf "branch coverage %6.2f%% (%d of %d)\n", branch_pct, all_branches_hit, all_branches
      if (missing) { print "coverage: some RTL files have no coverage data"; exit 1 }
      if (line_pct < target || branch_pct < target) { printf "coverage: below the %d%% target\n", target; exit 1 }
      printf "coverage: meets the %d%% target\n", target
    }
  ' "$out/excluded.txt" "$out/merged.info" FS="\047" "$out/merged_code.dat" || status=1

  echo
  echo "excluded lines (file, first, last, reason):"
  awk '{ printf "  %s %d-%d ", $1, $2, $3; $1 = $2 = $3 = ""; sub(/^ +/, ""); print }' "$out/excluded.txt"
  echo "  rtl/macro/*.sv whole files: simulation models of the SRAM macros"

  echo
  echo "cover properties of the RTL (count, tests that hit it):"
  awk -F '\t' '
    FILENAME ~ /counts\.tsv$/ {
      key = $2 "\t" $3
      total[key] += $4
      counted[key] = 1
      if ($4 > 0) { tests[key] = tests[key] ? tests[key] " " $1 : $1; hitting[key]++ }
      next
    }
    {
      key = $1 "\t" $2
      name = substr($1, 5) " " $2
      if ($2 ~ /^\(unnamed/) {
        printf "  %-48s has no label, so no test can name it\n", name
        unnamed++
      } else if (!(key in counted)) {
        printf "  %-48s counted by no test that ran\n", name
        uncounted++
      } else if (hitting[key] > 4) {
        printf "  %-48s hit %d (%d tests)\n", name, total[key], hitting[key]
      } else if (total[key] > 0) {
        printf "  %-48s hit %d (%s)\n", name, total[key], tests[key]
      } else {
        printf "  %-48s not hit\n", name
      }
      listed++
    }
    END {
      if (!listed) print "  none in the RTL"
      if (uncounted) printf "coverage: %d cover properties were counted by no test\n", uncounted
      if (unnamed) printf "coverage: %d cover properties have no label\n", unnamed
      if (uncounted || unnamed) exit 1
    }
  ' "$out/cover_property_counts.tsv" "$out/cover_properties.txt" || status=1

  echo
  echo "cover points of the test plan (count, tests that hit it):"
  if ((${#silent_tests[@]})); then
    echo "coverage: top-level tests that printed no cover points: ${silent_tests[*]}"
    status=1
  fi
  awk -F '\t' '
    FILENAME ~ /cover_points\.tsv$/ {
      total[$2] += $3
      if ($3 > 0) {
        tests[$2] = tests[$2] ? tests[$2] " " $1 : $1
        hitting[$2]++
      }
      printed[$2] = 1
      any = 1
      next
    }
    {
      point = $1
      planned[point] = 1
      if (!(point in printed)) {
        printf "  %-40s not hit, counted by no test that ran\n", point
        uncounted++
      } else if (hitting[point] > 4) {
        printf "  %-40s hit %d (%d tests)\n", point, total[point], hitting[point]
      } else if (total[point] > 0) {
        printf "  %-40s hit %d (%s)\n", point, total[point], tests[point]
      } else if ($2 != "") {
        printf "  %-40s not hit in the ci suite, reached by the long tests %s\n", point, $2
      } else {
        printf "  %-40s not hit\n", point
      }
    }
    END {
      for (point in printed)
        if (!(point in planned)) {
          printf "  %-40s hit %d, not in the plan (%s)\n", point, total[point], tests[point]
          unplanned++
        }
      if (!any) { print "coverage: no test printed a cover point"; exit 1 }
      if (uncounted) printf "coverage: %d plan points were counted by no test\n", uncounted
      if (unplanned) printf "coverage: %d points of the bench are not in the plan\n", unplanned
      if (uncounted || unplanned) exit 1
    }
  ' "$out/cover_points.tsv" "$out/planned_points.txt" || status=1
  exit $status
} | tee "$out/summary.txt"
exit "${PIPESTATUS[0]}"
