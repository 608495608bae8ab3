#!/bin/sh
# Lane repair models. The deliberate faults at the end are applied to copies,
# and each copy must fail with the property named.

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD:-$here/../build/model}
limit=${MODEL_TIME_LIMIT:-300}
threads=2
status=0
mkdir -p "$build"

for tool in rumur cc timeout; do
    if ! command -v "$tool" >/dev/null 2>&1; then
        echo "FAIL: $tool not found" >&2
        exit 1
    fi
done

# make_copy SOURCE NAME FROM TO: copy with one line replaced, which must exist once
make_copy() {
    source=$1 name=$2 from=$3 to=$4
    count=$(grep -cxF -- "$from" "$source")
    if [ "$count" -ne 1 ]; then
        echo "FAIL: $name: line to change found $count times" >&2
        return 1
    fi
    awk -v from="$from" -v to="$to" '$0 == from { print to; next } { print }' \
        "$source" > "$build/$name.m"
}

# check NAME EXPECT: EXPECT is empty for a pass, or the text of the failing property
check() {
    name=$1 expect=$2
    log=$build/$name.log
    if ! rumur --quiet --colour off --deadlock-detection off --threads $threads \
            --output "$build/$name.c" "$build/$name.m" > "$log" 2>&1; then
        echo "FAIL: $name: rumur reported an error (see $log)"
        status=1
        return
    fi
    if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >> "$log" 2>&1; then
        echo "FAIL: $name: C compile failed (see $log)"
        status=1
        return
    fi
    start=$(date +%s)
    timeout "$limit" "$build/$name" > "$log" 2>&1 < /dev/null
    code=$?
    seconds=$(( $(date +%s) - start ))
    summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 | sed 's/^[[:space:]]*//')
    if [ "$code" -eq 124 ]; then
        echo "FAIL: $name: ran past ${limit} s"
        status=1
    elif [ -z "$expect" ]; then
        if [ "$code" -eq 0 ] && grep -q 'No error found' "$log"; then
            echo "PASS: $name: $summary (${seconds} s)"
        else
            echo "FAIL: $name: exit $code, $(grep -m 1 -E 'failed|deadlock' "$log")"
            status=1
        fi
    else
        if [ "$code" -ne 0 ] && grep -qF -- "$expect" "$log"; then
            echo "PASS: $name: caught by \"$expect\" after $summary (${seconds} s)"
        else
            echo "FAIL: $name: expected \"$expect\", exit $code"
            status=1
        fi
    fi
}

# message model scopes: software or the slow link manager switched off, one
# lane with two spares, and, with neither software nor timeouts, every mapped
# lane dead from reset or repair enable cleared during a repair. The software
# scope keeps the group up. The cycle model runs as it is.
messages=$here/repair_messages.m
make_copy "$messages" links "  SOFTWARE: true;" "  SOFTWARE: false;" || status=1
make_copy "$messages" software_group "  SLOW_LINK: true;" "  SLOW_LINK: false;" || status=1
make_copy "$build/software_group.m" software "  GROUP_DOWN: true;" "  GROUP_DOWN: false;" || status=1

make_copy "$build/links.m" spares "  MAPPED_AT_START: NUM_LOG;" "  MAPPED_AT_START: 1;" || status=1
make_copy "$build/links.m" dead_links "  SLOW_LINK: true;" "  SLOW_LINK: false;" || status=1
make_copy "$build/dead_links.m" dead "  DEAD_AT_START: false;" "  DEAD_AT_START: true;" || status=1
make_copy "$build/dead_links.m" cancel "  CANCEL: false;" "  CANCEL: true;" || status=1

cp "$here/repair_cycles.m" "$build/cycles.m"

check links ""
check spares ""
check software ""
check dead ""
check cancel ""
check cycles ""

# deliberate protocol faults, each in the scope that reaches it
data="no unflagged word from another lane"
pairing="response taken for a request it does not answer"
fault() {
    scope=$1 name=$2 from=$3 to=$4 expect=$5
    if make_copy "$build/$scope.m" "$name" "$from" "$to"; then
        check "$name" "$expect"
    else
        status=1
    fi
}

fault software fault_software_maps_moved_lane \
    "    & (m0 >= NUM_PHYS | is_mapped(m0) | !moved[m0])" \
    "    & (m0 >= NUM_PHYS | is_mapped(m0) | true)" "$data"
fault links fault_timeout_frees_failed_lane \
    "  quarantined[outstanding.p] := true;" "" "$data"
fault software fault_commit_moves_repaired_lane \
    "      if repair != IDLE then" "      if false then" "$data"
fault software fault_completion_ignores_duplicate \
    "  & !duplicate_of_mapped(outstanding.s, outstanding.l)" "" \
    "repair maps a lane that duplicates a healthy mapped lane"
fault links fault_response_without_tag \
    "     & r.req.s = outstanding.s & r.req.tag = outstanding.tag then" \
    "     & r.req.s = outstanding.s then" "$pairing"
fault spares fault_request_while_lanes_held \
    "    & !(exists q: phys_t do quarantined[q] endexists)" "" "$pairing"
fault software fault_old_lane_keeps_lock \
    "    drop_lock(map[l]);" "" "$data"
fault cancel fault_cancel_frees_lanes \
    "    if names(outstanding, q) then quarantined[q] := true; endif;" \
    "    if false then quarantined[q] := true; endif;" "$data"
fault cancel fault_cancel_release_on_accept \
    "     & !r.accepted then" "     then" "$data"
fault dead fault_group_from_mapped_only \
    "  return is_mapped(p) | (repair = WAIT_LOCK & outstanding.s = p);" \
    "  return is_mapped(p);" "every failed mapped lane can be repaired"
fault cycles fault_old_lane_freed_at_completion \
    "    old_lane_held := relocked;" "    old_lane_held := false;" "$data"

exit $status
