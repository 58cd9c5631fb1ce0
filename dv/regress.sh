#!/usr/bin/env bash
# Build and run unit and top-level tests; prints one line per run and a closing count
set -u
test_name=${1:-}
variant=${2:-MESH}
seed=${3:-1}
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
vflags=(--binary --timing --assert -Wno-fatal -O2 -j "$jobs" --x-assign unique --x-initial unique)
known=dv/tests/cases/known_failures.txt
mkdir -p "$build/logs"

build_unit() {
  local unit=$1
  verilator "${vflags[@]}" -f "dv/unit/$unit/tb.f" --top-module "tb_$unit" \
    -Mdir "$build/unit_$unit" >"$build/logs/build_unit_$unit.log" 2>&1
}

build_top() {
  local v=$1 sel=0
  [ "$v" = AXI ] && sel=1
  verilator "${vflags[@]}" -f dv/tb/tb.f --top-module tb_top -GMEM_PORT_SEL=$sel \
    -Mdir "$build/tb_$v" >"$build/logs/build_tb_$v.log" 2>&1
}

# run <label> <log> <expected name> <command...>
run() {
  local label=$1 log=$2 name=$3
  shift 3
  timeout 900 "$@" >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -Eq "^(- )?$name: [1-9][0-9]* passed, 0 failed" "$log"; then
    echo "PASS $label"
  else
    echo "FAIL $label (exit $rc, log $log)"
  fi
}

is_known() {
  [ -f "$known" ] && grep -Eq "^$1[[:space:]]+$2[[:space:]]+$3([[:space:]]|$)" "$known"
}

results=$(mktemp)
units=()
tops=()
if [ -z "$test_name" ]; then
  for f in dv/unit/*/tb.f; do
    [ -e "$f" ] && units+=("$(basename "$(dirname "$f")")")
  done
  if [ -f dv/tests/cases/regress.txt ]; then
    while read -r name v s; do
      case "$name" in ''|\#*) continue ;; esac
      tops+=("$name $v $s")
    done <dv/tests/cases/regress.txt
  fi
elif [ -f "dv/unit/$test_name/tb.f" ]; then
  units+=("$test_name")
else
  tops+=("$test_name $variant $seed")
fi

# Builds
for u in "${units[@]}"; do
  build_unit "$u" || echo "FAIL build unit $u (log $build/logs/build_unit_$u.log)" >>"$results"
done
built_variants=""
for t in "${tops[@]}"; do
  read -r name v s <<<"$t"
  case " $built_variants " in *" $v "*) continue ;; esac
  built_variants="$built_variants $v"
  build_top "$v" || echo "FAIL build tb $v (log $build/logs/build_tb_$v.log)" >>"$results"
done

# Runs, several at a time
pids=()
for u in "${units[@]}"; do
  [ -x "$build/unit_$u/Vtb_$u" ] || continue
  run "$u unit $seed" "$build/logs/unit_$u.log" "tb_$u" \
    "$build/unit_$u/Vtb_$u" "+seed=$seed" >>"$results" &
  pids+=($!)
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
for t in "${tops[@]}"; do
  read -r name v s <<<"$t"
  [ -x "$build/tb_$v/Vtb_top" ] || continue
  run "$name $v $s" "$build/logs/${name}_${v}_$s.log" "$name" \
    "$build/tb_$v/Vtb_top" "+test=$name" "+seed=$s" >>"$results" &
  pids+=($!)
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
wait

passed=0
failed=0
known_failed=0
while read -r status label; do
  read -r name v s _ <<<"$label"
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $label"
  elif is_known "$name" "$v" "$s"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $label"
  else
    failed=$((failed + 1))
    echo "FAIL $label"
  fi
done < <(sort "$results")
rm -f "$results"

# Figures printed by the measurement tests
grep -h "^FIGURE" "$build"/logs/*.log 2>/dev/null | sort -u

echo "known failures (listed in the README): $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $((passed + known_failed)) -gt 0 ]
