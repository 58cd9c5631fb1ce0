#!/usr/bin/env bash
# Build and run unit and top-level tests; prints one line per run and a closing count
set -u
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
known=dv/tests/cases/known_failures.txt

# One run, called by make: --run <result file> <expected name> <command...>
if [ "${1:-}" = --run ]; then
  result=$2 name=$3
  shift 3
  log=$build/logs/$(basename "$result").log
  mkdir -p "$(dirname "$result")" "$build/logs" "$build/coverage"
  rm -f "$build/coverage/$(basename "$result").dat"

  # Random initial state, drawn from the run's name so that each run starts
  # differently and a repeat of it starts the same
  initial_seed=$(($(printf %s "$(basename "$result")" | cksum | cut -d' ' -f1) % 2147483647 + 1))
  echo "initial state: +verilator+rand+reset+2 +verilator+seed+$initial_seed" >"$log"
  SECONDS=0
  timeout 900 "$@" +verilator+rand+reset+2 +verilator+seed+$initial_seed >>"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -Eq "^(- )?$name: [1-9][0-9]* passed, 0 failed" "$log"; then
    echo "PASS ($SECONDS s)" >"$result"
  else
    echo "FAIL (exit $rc after $SECONDS s, log $log)" >"$result"
  fi
  exit 0
fi

# At most one job per core and per 2 GB of free memory
memory_jobs=$(awk '/^MemAvailable:/ { j = int($2 / 2097152); print (j < 1 ? 1 : j) }' /proc/meminfo)
[ "$jobs" -gt "$memory_jobs" ] && jobs=$memory_jobs

test_names=${1:-}
variant=${2:-MESH}
seed=${3:-1}

# Run list: unit.<unit>.<seed> and <test>.<variant>.<seed>; TEST may name several
runs=()
if [ -z "$test_names" ]; then
  for f in dv/unit/*/tb.f; do
    [ -e "$f" ] && runs+=("unit.$(basename "$(dirname "$f")").$seed")
  done
  while read -r name v s; do
    case "$name" in '' | \#*) continue ;; esac
    runs+=("$name.$v.$s")
  done <dv/tests/cases/regress.txt
fi
for test_name in $test_names; do
  if [ -f "dv/unit/$test_name/tb.f" ]; then
    runs+=("unit.$test_name.$seed")
  else
    runs+=("$test_name.$variant.$seed")
  fi
done

# The run list, which the coverage report checks its counts against
mkdir -p "$build/runs" "$build/logs"
printf '%s\n' "${runs[@]}" >"$build/runs.list"

# Builds and runs share one pool of job slots. Runs that build the whole design
# are listed first so that the longest builds start first.
first=()
others=()
for r in "${runs[@]}"; do
  rm -f "$build/runs/$r"
  IFS=. read -r name v _ <<<"$r"
  if [ "$name" != unit ] || grep -q "rtl/ahn.f" "dv/unit/$v/tb.f"; then
    first+=("$build/runs/$r")
  else
    others+=("$build/runs/$r")
  fi
done
targets=("${first[@]}" "${others[@]}")
make -s -k -j"$jobs" BUILD="$build" "${targets[@]}" >"$build/logs/make.log" 2>&1

results=$(mktemp)
for r in "${runs[@]}"; do
  IFS=. read -r name v s <<<"$r"
  if [ "$name" = unit ]; then
    set -- "$v" unit "$s" "$build/logs/build_unit_$v.log"
  else
    set -- "$name" "$v" "$s" "$build/logs/build_tb_$v.log"
  fi
  if [ -f "$build/runs/$r" ]; then
    read -r word detail <"$build/runs/$r"
    echo "$word $1 $2 $3 $detail"
  else
    echo "NOTRUN $1 $2 $3 (not run, build log $4)"
  fi
done >"$results"

passed=0
failed=0
known_failed=0
while read -r status name v s rest; do
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $name $v $s"
  elif [ "$status" = FAIL ] && [ -f "$known" ] && grep -Eq "^$name[[:space:]]+$v[[:space:]]+$s([[:space:]]|$)" "$known"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $name $v $s"
  else
    # A listed run that never ran is a failure like any other
    failed=$((failed + 1))
    echo "FAIL $name $v $s $rest"
  fi
done < <(sort -k2 "$results")
rm -f "$results"

# Figures printed by the measurement tests
for r in "${runs[@]}"; do
  grep -h "^FIGURE" "$build/logs/$r.log" 2>/dev/null
done | sort -u

echo "known failures (listed in the README): $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $((passed + known_failed)) -gt 0 ]
