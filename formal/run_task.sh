#!/usr/bin/env bash
# Run one SymbiYosys task and print one result line: run_task.sh HARNESS TASK DIR TIMEOUT
# Only a PASS within the time-out passes. A failed, undecided, stopped or
# crashed proof, and a missing status, fail.
set -u
name=$1
task=$2
dir=$3/${name}_${task}
limit=$4
log=$3/${name}_${task}.log

rm -rf "$dir"
start=$(date +%s)
rc=0
(cd "$(dirname "$0")" && timeout "$limit" sby -f "gsn_formal_$name.sby" -d "$dir" "$task") > "$log" 2>&1 || rc=$?
seconds=$(($(date +%s) - start))
status=$(cat "$dir/status" 2>/dev/null || echo "no status")
if [ $rc -eq 124 ]; then
  status="timed out after $limit s"
fi

if [ $rc -eq 0 ] && [ "${status%% *}" = PASS ]; then
  echo "PASS $name $task ($seconds s)"
  exit 0
fi
echo "FAIL $name $task: $status, log in $log"
{ grep -E "failed assertion|Unreached cover|ERROR" "$log" || tail -n 3 "$log"; } | head -n 5 | sed 's/^/     /'
exit 1
