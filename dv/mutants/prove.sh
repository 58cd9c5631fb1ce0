#!/usr/bin/env bash
# Prove a mutant equivalent with eqy: prove.sh <id>. Runs outside CI, each proof for minutes.
set -u
id=${1:?usage: prove.sh <mutant id>}
table=dv/mutants/table.tsv
config=dv/mutants/eqy/$id.eqy
work=${BUILD:-build}/eqy/$id
[ -f "$config" ] || { echo "FAIL $id: no $config"; exit 1; }
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "FAIL $id: not in $table"; exit 1; }
IFS=$'\t' read -r _ file line old new _ <<<"$row"

# Original and mutated copies of the RTL, the mutant found by its text as in run.sh
rm -rf "$work"
mkdir -p "$work"
cp -r rtl "$work/gold"
cp -r rtl "$work/gate"
target=$work/gate/${file#rtl/}
line=$(MUTANT_OLD="$old" awk -v near="$line" '
  { text = $0; sub(/^[[:space:]]+/, "", text) }
  text == ENVIRON["MUTANT_OLD"] { d = NR - near; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
  END { print best }' "$target")
[ -n "$line" ] || { echo "FAIL $id: line gone from $file"; exit 1; }
indent=$(sed -n "${line}p" "$target" | sed 's/[^[:space:]].*//')
MUTANT_TEXT="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["MUTANT_TEXT"]; next } { print }' \
  "$target" >"$target.tmp" && mv "$target.tmp" "$target"
if cmp -s "$work/gold/${file#rtl/}" "$target"; then
  echo "FAIL $id: the mutant changed nothing"
  exit 1
fi

cp "$config" "$work/"
(cd "$work" && eqy -f -j "${JOBS:-2}" "$id.eqy" >eqy.log 2>&1)
rc=$?
if [ $rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$work/eqy.log"; then
  echo "PASS $id: $(grep -c 'Proved equivalence of partition' "$work/eqy.log") partitions proved equivalent"
else
  echo "FAIL $id: eqy exit $rc, log $work/eqy.log"
  exit 1
fi
