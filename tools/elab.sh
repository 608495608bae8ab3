#!/usr/bin/env bash
# Elaboration check with gatesyn lint: tools/elab.sh TOP FILELIST LOG [MACRO_MODEL...]
# Fails on a refusal, a tool error or any warning that tools/elab_waivers.txt
# does not waive.
set -uo pipefail

top=$1
filelist=$2
log=$3
shift 3

models=()
for model in "$@"; do
  models+=(--ours "$model")
done

gatesyn lint --top "$top" --rules chip --no-latches "${models[@]}" -f "$filelist" >"$log" 2>&1
status=$?

# Waivers: lines of CODE FILE-GLOB REASON
findings=0
while IFS= read -r line; do
  case $line in
    Warning:* | ERROR:*) ;;
    *) continue ;;
  esac
  waived=0
  while read -r code glob reason; do
    [[ -z $code || $code == \#* ]] && continue
    if [[ $line == *"[$code]"* && $line == *$glob* && -n $reason ]]; then
      waived=1
      break
    fi
  done <tools/elab_waivers.txt
  if ((!waived)); then
    echo "$line"
    findings=$((findings + 1))
  fi
done <"$log"

if ((status != 0)); then
  echo "elaboration of $top failed with exit code $status (log in $log)"
  exit 1
fi
if ((findings != 0)); then
  echo "elaboration of $top: $findings finding(s) (log in $log)"
  exit 1
fi
echo "elaboration of $top: clean"
