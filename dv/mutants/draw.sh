#!/usr/bin/env bash
# Draw mutant lines with shuf and append rows to the mutant table
# Usage: dv/mutants/draw.sh [-c] COUNT FILE[:FIRST-LAST]...   (half the rows come from control lines, all of them with -c)
set -eu
control_only=0
if [ "$1" = -c ]; then
  control_only=1
  shift
fi
count=$1
shift
table=dv/mutants/table.tsv

# Fixed operator list, tried in order on each drawn line
from_ops=('==' '!=' '&&' '||' ' + ' ' - ' "1'b1" "1'b0" ' < ' ' > ' '~' '!')
to_ops=('!=' '==' '||' '&&' ' - ' ' + ' "1'b0" "1'b1" ' <= ' ' >= ' '' '')
control_re='\bif\b|\?|valid|ready|state|pop|push|grant|retire|credit|hit|match|full|empty'

# file:line:text of candidate lines: logic before the assertion section, not comments or declarations
candidates() {
  local spec f first last
  for spec in "$@"; do
    f=${spec%%:*}
    first=1
    last=0
    if [ "$f" != "$spec" ]; then
      first=${spec#*:}
      first=${first%-*}
      last=${spec##*-}
    fi
    awk -v f="$f" -v first="$first" -v last="$last" '
      /ifndef SYNTHESIS/ { stop = 1 }
      stop { next }
      NR < first || (last > 0 && NR > last) { next }
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(input|output|logic|localparam|parameter|typedef|import|module|function|endfunction)([[:space:]]|$)/ { next }
      { print f ":" NR ":" $0 }
    ' "$f"
  done
}

mutate() {
  local text=$1 i
  for i in "${!from_ops[@]}"; do
    case "$text" in
      *"${from_ops[$i]}"*)
        printf '%s' "${text/"${from_ops[$i]}"/"${to_ops[$i]}"}"
        return 0
        ;;
    esac
  done
  return 1
}

[ -f "$table" ] || printf '# Deliberate test bugs: one-line faults applied to a copy of the tree, never to the product. Each row must be caught by its test.\nid\tfile\tline\told\tnew\ttest\n' >"$table"
next_id=$(($(awk -F'\t' '/^M/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table") + 1))
all=$(mktemp)
candidates "$@" | while IFS=: read -r file line text; do
  if mutate "$text" >/dev/null; then
    printf '%s:%s:%s\n' "$file" "$line" "$text"
  fi
done >"$all"
half=$((count / 2))
[ "$control_only" -eq 0 ] || half=$count
# The class is taken from the text alone, since a file name such as ahn_credit_arb.sv matches too
{
  grep -E "^[^:]*:[0-9]+:.*($control_re)" "$all" | shuf -n "$half"
  grep -Ev "^[^:]*:[0-9]+:.*($control_re)" "$all" | shuf -n $((count - half))
} | while IFS=: read -r file line text; do
  old=$(printf '%s' "$text" | sed 's/^[[:space:]]*//')
  new=$(mutate "$old")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$old" "$new" "TBD" >>"$table"
  next_id=$((next_id + 1))
done
rm -f "$all"
