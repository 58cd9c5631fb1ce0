#!/usr/bin/env bash
# Synthesize the design (or the named units) in the OpenROAD flow and time it before placement
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
variant=${VARIANT:-MESH}
work=$root/build/synth
limit=${SYNTH_TIMEOUT:-1800}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}"
[ -f "$FLOW_HOME/Makefile" ] || { echo "SYNTH: no flow in $FLOW_HOME" >&2; exit 1; }

# Yosys's abc hangs when TMPDIR is a long path
export TMPDIR=/tmp

# Units of the whole design that must each have their own timing line
top_units="u_ingress u_ingress/u_admission u_ingress/u_arb links u_hazard u_sf u_binv
  u_tracker u_snoop u_databuf u_memport u_regs u_part_mon"

# One run: synthesis, timing and the summary check of one module, output in
# $work/<run>.result. Runs go side by side, so each writes only its own files.
run_one() {
  local module=$1 run=$1 flow_variant=base start=$SECONDS
  if [ "$module" = ahn_top ]; then
    run=ahn_top_$variant
    flow_variant=$variant
  fi
  local result=$work/$run.result
  local flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
    DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$module" FLOW_VARIANT="$flow_variant"
    AHN_VARIANT="$variant" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}")
  local reports=$work/reports/asap7/$module/$flow_variant
  local summary=$reports/ahn_timing.txt
  rm -f "$result"

  # Tools and libraries, checked up front because a missing macro library
  # would otherwise leave its macros untimed
  if ! "${flow[@]}" check-yosys check-openroad >/dev/null; then
    echo "SYNTH $run: Yosys or OpenROAD is missing" >"$result"
    return 1
  fi
  local lib
  for lib in $("${flow[@]}" print-LIB_FILES | sed 's/^LIB_FILES: *//'); do
    if [ ! -s "$lib" ]; then
      echo "SYNTH $run: library $lib is missing" >"$result"
      return 1
    fi
  done

  # Synthesis from scratch, so a config change always takes effect. The time
  # limit covers synthesis and timing together; running out of it is a failure.
  "${flow[@]}" clean_synth >/dev/null
  rm -f "$summary" "$reports/ahn_timing.rpt"
  local rc=0
  timeout "$limit" "${flow[@]}" synth >"$work/$run.synth.log" 2>&1 || rc=$?
  if [ $rc -eq 124 ]; then
    echo "SYNTH $run: synthesis did not finish within $limit s, see $work/$run.synth.log" >"$result"
    return 1
  elif [ $rc -ne 0 ]; then
    echo "SYNTH $run: synthesis failed, see $work/$run.synth.log" >"$result"
    return 1
  fi
  local left=$((limit - (SECONDS - start)))
  [ $left -gt 60 ] || left=60
  timeout "$left" "${flow[@]}" run RUN_SCRIPT="$root/syn/timing.tcl" \
    RUN_LOG_NAME_STEM=ahn_timing >"$work/$run.timing.log" 2>&1 || rc=$?
  if [ $rc -eq 124 ]; then
    echo "SYNTH $run: timing did not finish within $limit s, see $work/$run.timing.log" >"$result"
    return 1
  elif [ $rc -ne 0 ]; then
    echo "SYNTH $run: timing failed, see $work/$run.timing.log" >"$result"
    return 1
  fi

  # Summary by unit
  if [ ! -s "$reports/synth_stat.txt" ] || [ ! -s "$summary" ] || [ ! -s "$reports/ahn_timing.rpt" ]; then
    echo "SYNTH $run: a report is missing in $reports" >"$result"
    return 1
  fi
  local period
  period=$(awk '$1 == "period" { print $2 }' "$summary")
  if [[ ! $period =~ ^[0-9.]+$ ]] || [ "$(printf '%.0f' "$period")" != 2222 ] ||
    ! grep -q '^unit ' "$summary" || ! grep -q '^worst slack ' "$summary" ||
    ! grep -q '^crossing ' "$summary" ||
    awk '$1 == "unit" && ($4 !~ /^[0-9]+$/ || $12 !~ /^-?[0-9.]+$/ || $14 !~ /^[0-9]+$/) { bad = 1 }
      END { exit !bad }' "$summary"; then
    echo "SYNTH $run: cannot read $summary" >"$result"
    return 1
  fi

  if [ "$module" = ahn_top ]; then
    local missing="" unit
    for unit in $top_units; do
      grep -q "^unit $unit " "$summary" || missing="$missing $unit"
    done
    if [ -n "$missing" ]; then
      echo "SYNTH $run: no timing for$missing in $summary" >"$result"
      return 1
    fi
  fi

  {
    echo "SYNTH $run at 2222 ps, $((SECONDS - start)) s, paths in $reports/ahn_timing.rpt"
    awk '
      BEGIN {
        printf "  %-22s %8s %7s %6s %10s %10s %8s\n", "unit", "cells", "flops", "macros", "raw ps",
          "slack ps", "failing"
      }
      $1 == "unit" {
        printf "  %-22s %8d %7d %6d %10.0f %10.0f %8d\n", $2, $4, $6, $8, $10, $12, $14
        cells += $4; flops += $6; macros += $8; failing += $14
        n++
        path[n] = $2 ": " substr($0, index($0, "depth"))
      }
      $1 == "worst" { worst = $3; worst_path = substr($0, index($0, "depth")) }
      $1 == "crossing" {
        crossing = ($2 == "slack") ? sprintf("%.0f ps, %s", $3, substr($0, index($0, "depth"))) : \
          substr($0, index($0, " ") + 1)
      }
      END {
        printf "  %-22s %8d %7d %6d %10s %10.0f %8d\n", "total", cells, flops, macros, "", worst, failing
        for (i = 1; i <= n; i++) print "  " path[i]
        print "  worst: " worst_path
        print "  worst between units: " crossing
      }' "$summary"
  } >"$result"
}

if [ "${1:-}" = --one ]; then
  run_one "$2"
  exit $?
fi

modules=("$@")
if [ ${#modules[@]} -eq 0 ]; then
  modules=(ahn_top)
fi
mkdir -p "$work"

# Runs side by side, SYNTH_JOBS at a time (half the cores by default, as each
# run's placement-free timing and Yosys's passes use about two)
jobs=${SYNTH_JOBS:-$(($(nproc) / 2))}
[ "$jobs" -ge 1 ] || jobs=1
printf '%s\n' "${modules[@]}" | xargs -P "$jobs" -I{} bash "$0" --one {} || true

status=0
for module in "${modules[@]}"; do
  run=$module
  [ "$module" = ahn_top ] && run=ahn_top_$variant
  if [ -s "$work/$run.result" ]; then
    cat "$work/$run.result"
    grep -q "^SYNTH $run at 2222 ps" "$work/$run.result" || status=1
  else
    echo "SYNTH $run: no result"
    status=1
  fi
done
exit $status
