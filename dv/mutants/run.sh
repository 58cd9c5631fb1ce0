#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its catching test.
# Rows whose test is "pending" have not joined CI yet. A survivor fails the run unless it is
# proved equivalent (proved.tsv, by dv/mutants/prove.sh outside CI), waived (waivers.tsv, at most
# two) or listed as a known survivor (known_survivors.tsv, in the README).
set -u
table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.tsv
known=dv/mutants/known_survivors.tsv
proved=dv/mutants/proved.tsv
root=build/mutants
parallel=${MUTANT_PARALLEL:-4}
mkdir -p "$root"

# run_one <id> <file> <line> <old> <new> <test>; prints one status line
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$root/$id indent tname tvariant tseed
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv sw Makefile "$copy/"
  # Edits above a row shift its line, so the row's text is looked up and the
  # occurrence nearest the recorded line is taken.
  line=$(MUTANT_OLD="$old" awk -v near="$line" '
    { text = $0; sub(/^[[:space:]]+/, "", text) }
    text == ENVIRON["MUTANT_OLD"] { d = NR - near; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
    END { print best }' "$copy/$file")
  if [ -z "$line" ]; then
    echo "GONE $id $file"
    return
  fi
  indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^[:space:]].*//')
  MUTANT_TEXT="$indent$new" awk -v n="$line" \
    'NR == n { print ENVIRON["MUTANT_TEXT"]; next } { print }' \
    "$copy/$file" >"$copy/$file.tmp" && mv "$copy/$file.tmp" "$copy/$file"
  read -r tname tvariant tseed <<<"$test"
  (cd "$copy" && JOBS=2 bash dv/regress.sh "$tname" "${tvariant:-MESH}" "${tseed:-1}") \
    >"$copy/result.log" 2>&1
  if grep -q "^FAIL build" "$copy/result.log"; then
    echo "NOBUILD $id $file:$line"
  elif grep -q "^FAIL " "$copy/result.log"; then
    echo "KILLED $id by $test"
  elif [ -f "$proved" ] && grep -q "^$id"$'\t' "$proved"; then
    echo "PROVED $id equivalent: $(grep "^$id"$'\t' "$proved" | cut -f2)"
  elif [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
    echo "WAIVED $id: $(grep "^$id"$'\t' "$waivers" | cut -f2)"
  elif [ -f "$known" ] && grep -q "^$id"$'\t' "$known"; then
    echo "KNOWN $id survives $test: $(grep "^$id"$'\t' "$known" | cut -f2)"
  else
    echo "SURVIVED $id $file:$line with $test"
  fi
}

results=$(mktemp)
pending=0
while IFS=$'\t' read -r id file line old new test; do
  case "$id" in id | \#*) continue ;; esac
  if [ "$test" = pending ]; then
    pending=$((pending + 1))
    continue
  fi
  run_one "$id" "$file" "$line" "$old" "$new" "$test" >>"$results" &
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
done <"$table"
wait

sort "$results"
killed=$(grep -c "^KILLED" "$results")
waived=$(grep -c "^WAIVED" "$results")
proved_count=$(grep -c "^PROVED" "$results")
known_count=$(grep -c "^KNOWN" "$results")
failed=$(grep -Ec "^(SURVIVED|GONE|NOBUILD)" "$results")
rm -f "$results"
echo "mutants: $killed killed, $proved_count proved equivalent, $waived waived, $known_count known survivors, $failed not killed, $pending pending"
echo "$((killed + proved_count + waived)) passed, $failed failed"
[ "$failed" -eq 0 ]
