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

# Why a listed run did not fail as listed, or nothing when it did. It must have
# reached the closing count with exactly one check failed, that check must have
# printed the row's own tag, and nothing else may have stopped the run.
known_mismatch() {
  local tag=$1 status=$2 detail=$3 log=$4 name=$5
  case "$tag" in
    '' | *[!A-Za-z0-9_-]*) echo "the row carries no tag" && return ;;
  esac
  [ "$status" = FAIL ] || { echo "the run did not run" && return; }
  [ -f "$log" ] || { echo "no log" && return; }
  [[ "$detail" == "(exit 1 "* ]] || { echo "the run ended with ${detail#(}" && return; }
  if ! grep -Eq "^(- )?$name: [0-9]+ passed, 1 failed\$" "$log"; then
    echo "its closing count is missing or does not show exactly one failed check"
  elif [ "$(grep -c '^KNOWN-ISSUE ' "$log")" -ne 1 ] || ! grep -q "^KNOWN-ISSUE $tag: " "$log"; then
    echo "the failed check is not the one tagged $tag"
  elif grep -E '%(Error|Fatal|Warning)' "$log" | grep -Evq 'Verilog \$stop|held checks missed'; then
    echo "the log shows another error"
  fi
}

passed=0
failed=0
known_failed=0
while read -r status name v s rest; do
  row=
  [ -f "$known" ] && row=$(grep -E "^$name[[:space:]]+$v[[:space:]]+$s([[:space:]]|$)" "$known" | head -1)
  if [ -z "$row" ] && [ "$status" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $name $v $s"
  elif [ -z "$row" ]; then
    failed=$((failed + 1))
    echo "FAIL $name $v $s $rest"
  elif [ "$status" = PASS ]; then
    # The list must stay true, so a listed run that passes fails CI until its row is removed
    failed=$((failed + 1))
    echo "FAIL $name $v $s (passes, but is listed in $known)"
  else
    read -r _ _ _ tag _ <<<"$row"
    if [ "$v" = unit ]; then
      why=$(known_mismatch "$tag" "$status" "$rest" "$build/logs/unit.$name.$s.log" "tb_$name")
    else
      why=$(known_mismatch "$tag" "$status" "$rest" "$build/logs/$name.$v.$s.log" "$name")
    fi
    if [ -z "$why" ]; then
      known_failed=$((known_failed + 1))
      echo "KNOWN $name $v $s ($tag)"
    else
      failed=$((failed + 1))
      echo "FAIL $name $v $s (listed for $tag, but $why) $rest"
    fi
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
