#!/usr/bin/env bash
# One proof of make formal: prove.sh <file[:task]> <output folder>; prints one result line
proof=$1 out=$2
file=${proof%%:*}
task=${proof#"$file"}
task=${task#:}
name=$file${task:+_$task}
log=$out/$name.log

cd "$(dirname "$0")" || exit 1
sby -f -d "$out/$name" "$file.sby" $task >"$log" 2>&1
if grep -q "DONE (PASS" "$log"; then
  echo "formal: $name PASS" | tee "$out/$name.result"
elif grep -q "DONE (FAIL" "$log" && grep -sEq "^$name[[:space:]]" known_failures.txt; then
  echo "formal: $name KNOWN" | tee "$out/$name.result"
else
  tail -20 "$log"
  echo "formal: $name FAIL" | tee "$out/$name.result"
fi
