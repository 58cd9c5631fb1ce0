#!/usr/bin/env bash
# One proof of make formal: prove.sh <file[:task]> <output folder>; prints one result line and fails on anything but a pass or a known failure
proof=$1 out=$2
file=${proof%%:*}
task=${proof#"$file"}
task=${task#:}
name=$file${task:+_$task}
log=$out/$name.log

cd "$(dirname "$0")" || exit 1
sby -f -d "$out/$name" "$file.sby" $task >"$log" 2>&1
if grep -q "DONE (PASS" "$log"; then
  echo "formal: $name PASS"
elif grep -q "DONE (FAIL" "$log" && grep -sEq "^$name[[:space:]]" known_failures.txt; then
  echo "formal: $name KNOWN"
else
  tail -20 "$log"
  echo "formal: $name FAIL"
  exit 1
fi
