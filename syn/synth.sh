#!/usr/bin/env bash
# Synthesize the design (or the named units) in the OpenROAD flow and time it before placement
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
variant=${VARIANT:-MESH}
work=$root/build/synth
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}"
[ -f "$FLOW_HOME/Makefile" ] || { echo "SYNTH: no flow in $FLOW_HOME" >&2; exit 1; }

# Yosys's abc hangs when TMPDIR is a long path
export TMPDIR=/tmp

modules=("$@")
if [ ${#modules[@]} -eq 0 ]; then
  modules=(ahn_top)
fi

mkdir -p "$work"
cd "$work"

status=0
for module in "${modules[@]}"; do
  run=$module
  flow_variant=base
  if [ "$module" = ahn_top ]; then
    run=ahn_top_$variant
    flow_variant=$variant
  fi
  flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
    DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$module" FLOW_VARIANT="$flow_variant"
    AHN_VARIANT="$variant" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}")

  # Tools and libraries, checked up front because a missing macro library
  # would otherwise leave its macros untimed
  if ! "${flow[@]}" check-yosys check-openroad > /dev/null; then
    echo "SYNTH $run: Yosys or OpenROAD is missing" >&2
    exit 1
  fi
  for lib in $("${flow[@]}" print-LIB_FILES | sed 's/^LIB_FILES: *//'); do
    [ -s "$lib" ] || { echo "SYNTH $run: library $lib is missing" >&2; exit 1; }
  done
  reports=$work/reports/asap7/$module/$flow_variant
  summary=$reports/ahn_timing.txt
  start=$SECONDS

  # Synthesis from scratch, so a config change always takes effect
  "${flow[@]}" clean_synth > /dev/null
  rm -f "$summary" "$reports/ahn_timing.rpt"
  if ! "${flow[@]}" synth > "$work/$run.synth.log" 2>&1; then
    echo "SYNTH $run: synthesis failed, see $work/$run.synth.log" >&2
    status=1
    continue
  fi

  # Timing before placement
  if ! "${flow[@]}" run RUN_SCRIPT="$root/syn/timing.tcl" \
    RUN_LOG_NAME_STEM=ahn_timing > "$work/$run.timing.log" 2>&1; then
    echo "SYNTH $run: timing failed, see $work/$run.timing.log" >&2
    status=1
    continue
  fi

  # Summary by unit
  if [ ! -s "$reports/synth_stat.txt" ] || [ ! -s "$summary" ] || [ ! -s "$reports/ahn_timing.rpt" ]; then
    echo "SYNTH $run: a report is missing in $reports" >&2
    status=1
    continue
  fi
  period=$(awk '$1 == "period" { print $2 }' "$summary")
  if [[ ! $period =~ ^[0-9.]+$ ]] || [ "$(printf '%.0f' "$period")" != 2222 ] ||
    ! grep -q '^unit ' "$summary" || ! grep -q '^worst slack ' "$summary" ||
    ! grep -q '^crossing ' "$summary" ||
    awk '$1 == "unit" && ($4 !~ /^[0-9]+$/ || $12 !~ /^-?[0-9.]+$/ || $14 !~ /^[0-9]+$/) { bad = 1 }
      END { exit !bad }' "$summary"; then
    echo "SYNTH $run: cannot read $summary" >&2
    status=1
    continue
  fi

  # Every unit of the whole design must have its own line
  if [ "$module" = ahn_top ]; then
    missing=""
    for unit in u_ingress u_ingress/u_admission u_ingress/u_arb links u_hazard u_sf u_binv \
      u_tracker u_snoop u_databuf u_memport u_regs u_part_mon; do
      grep -q "^unit $unit " "$summary" || missing="$missing $unit"
    done
    if [ -n "$missing" ]; then
      echo "SYNTH $run: no timing for$missing in $summary" >&2
      status=1
      continue
    fi
  fi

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
done
exit $status
