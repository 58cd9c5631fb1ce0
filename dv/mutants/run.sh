#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its catching test.
# Rows whose test is "pending" have not joined CI yet. A survivor fails the run unless waived.
set -u
table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.tsv
root=build/mutants
mkdir -p "$root"
killed=0
survived=0
waived=0
skipped=0

while IFS=$'\t' read -r id file line old new test; do
  [ "$id" = id ] && continue
  [ "$test" = pending ] && { skipped=$((skipped + 1)); continue; }
  copy=$root/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv Makefile "$copy/"
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    echo "GONE $id $file:$line (line changed; row to be removed)"
    survived=$((survived + 1))
    continue
  fi
  indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^[:space:]].*//')
  MUTANT_TEXT="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["MUTANT_TEXT"]; next } { print }' \
    "$copy/$file" >"$copy/$file.tmp" && mv "$copy/$file.tmp" "$copy/$file"
  read -r tname tvariant tseed <<<"$test"
  (cd "$copy" && bash dv/regress.sh "$tname" "${tvariant:-MESH}" "${tseed:-1}") >"$copy/result.log" 2>&1
  if grep -q "^FAIL build" "$copy/result.log"; then
    echo "NOBUILD $id $file:$line (row to be removed)"
    survived=$((survived + 1))
  elif grep -q "^FAIL " "$copy/result.log"; then
    echo "KILLED $id by $test"
    killed=$((killed + 1))
  elif [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
    echo "WAIVED $id ($(grep "^$id"$'\t' "$waivers" | cut -f2))"
    waived=$((waived + 1))
  else
    echo "SURVIVED $id $file:$line with $test"
    survived=$((survived + 1))
  fi
done <"$table"

echo "mutants: $killed killed, $survived survived, $waived waived, $skipped pending"
echo "$killed passed, $survived failed"
[ "$survived" -eq 0 ]
