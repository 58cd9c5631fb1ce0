#!/usr/bin/env bash
# Synthesize the design bottom-up (or the named units) in the OpenROAD flow and time it before placement
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
variant=${VARIANT:-MESH}
work=$root/build/synth
limit=${SYNTH_TIMEOUT:-1800}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}"
[ -f "$FLOW_HOME/Makefile" ] || { echo "SYNTH: no flow in $FLOW_HOME" >&2; exit 1; }

# Yosys's abc hangs when TMPDIR is a long path
export TMPDIR=/tmp

# Units of the build, each synthesized as its own top, the largest first.
# Only the data buffer, the tracker and the memory port differ between the builds.
memport=ahn_memport_mesh
[ "$variant" = AXI ] && memport=ahn_memport_axi
case $variant in
  MESH | AXI) ;;
  *) echo "SYNTH: unknown build $variant" >&2; exit 1 ;;
esac
units="ahn_tracker ahn_databuf $memport ahn_credit_arb ahn_hazard ahn_link ahn_sf ahn_snoop
  ahn_atomic_path ahn_ingress ahn_admission ahn_regs ahn_part_mon ahn_binv"

# Units inside a run, which it takes as black boxes. Such a run is timed
# only once the netlists are linked.
inner_units() {
  case $1 in
    ahn_top) echo "$units" ;;
    ahn_ingress) echo "ahn_admission ahn_credit_arb" ;;
  esac
}

# Units of the linked design that must each have their own timing line
top_units="u_ingress u_ingress/u_admission u_ingress/u_arb links u_hazard u_sf u_binv
  u_tracker u_snoop u_databuf u_atomic_path u_memport u_regs u_part_mon"

# Flow variant of a run: the top, the data buffer and the tracker are built per build,
# the other units once for both
flow_variant() {
  case $1 in
    ahn_top | ahn_databuf | ahn_tracker) echo "$variant" ;;
    ahn_top_linked) echo "${variant}_linked" ;;
    *_linked) echo linked ;;
    *) echo base ;;
  esac
}

run_name() {
  local fv
  fv=$(flow_variant "$1")
  case $fv in
    base) echo "$1" ;;
    linked) echo "$1" ;;
    *) echo "${1%_linked}_$fv" ;;
  esac
}

netlist() {
  echo "$work/results/asap7/$1/$(flow_variant "$1")/1_2_yosys.v"
}

# One run, output in $work/<run>.result. A unit is synthesized as its own
# top and timed with the port budgets of the SDC. A run with units inside
# takes them as black boxes and is timed by its linked run, which reads its
# netlist and theirs, so only its own ports carry budgets. Runs go side by
# side, so each writes only its own files.
run_one() {
  local run module=${1%_linked} start=$SECONDS
  local fv inner
  fv=$(flow_variant "$1")
  run=$(run_name "$1")
  inner=$(inner_units "$module")
  local result=$work/$run.result
  local flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
    DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$module" FLOW_VARIANT="$fv"
    AHN_VARIANT="$variant" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}")
  local results=$work/results/asap7/$module/$fv
  local reports=$work/reports/asap7/$module/$fv
  local summary=$reports/ahn_timing.txt
  local linked=0
  [ "$1" = "$module" ] || linked=1
  rm -f "$result"

  if [ $linked -eq 1 ]; then
    local files=() unit
    for unit in "$module" $inner; do
      if ! grep -q "^SYNTH $(run_name "$unit") at 2222 ps" "$work/$(run_name "$unit").result" \
        2>/dev/null || [ ! -s "$(netlist "$unit")" ]; then
        echo "SYNTH $run: no netlist of $unit from this run" >"$result"
        return 1
      fi
      files+=("$(netlist "$unit")")
    done
    flow+=(SYNTH_NETLIST_FILES="${files[*]}")
  elif [ -n "$inner" ]; then
    flow+=(SYNTH_BLACKBOXES="$inner")
  fi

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

  # The time limit covers every step of the run; running out of it is a
  # failure. A unit or top whose canonical netlist, flow settings, SDC,
  # timing script and ABC script (ABC_AREA=1 picks the flow's faster area
  # script) are unchanged since its last complete run keeps its results. The
  # canonical netlist already shows what keep.tcl did.
  local rc=0 key="" target=synth abc=""
  [ "${ABC_AREA:-0}" = 0 ] || abc=" (ABC area script)"
  [ -z "$inner" ] || [ $linked -eq 1 ] || target=$results/1_2_yosys.v
  if [ $linked -eq 0 ]; then
    mkdir -p "$results"
    timeout "$limit" "${flow[@]}" do-yosys-canonicalize >"$work/$run.synth.log" 2>&1 || rc=$?
    if [ $rc -ne 0 ]; then
      echo "SYNTH $run: reading the design failed or timed out, see $work/$run.synth.log" >"$result"
      return 1
    fi
    key=$({ cat "$results/1_1_yosys_canonicalize.rtlil" "$root"/syn/{config.mk,ahn.sdc,timing.tcl}
      echo "ABC_AREA=${ABC_AREA:-0}"; } | sha256sum | cut -d' ' -f1)
  fi
  if [ -n "$key" ] && [ "$(cat "$results/ahn.key" 2>/dev/null)" = "$key" ]; then
    echo "reused from the last run with the same canonical netlist" >"$work/$run.synth.log"
    abc="$abc, results of the last run"
  else
    rm -f "$results/ahn.key" "$results"/1_2_* "$results"/1_synth.* "$reports"/synth_* "$summary" \
      "$reports/ahn_timing.rpt"
    [ $linked -eq 0 ] || "${flow[@]}" clean_synth >/dev/null
    local left=$((limit - (SECONDS - start)))
    timeout "$left" "${flow[@]}" "$target" >>"$work/$run.synth.log" 2>&1 || rc=$?
    if [ $rc -eq 124 ]; then
      echo "SYNTH $run: synthesis did not finish within $limit s, see $work/$run.synth.log" >"$result"
      return 1
    elif [ $rc -ne 0 ]; then
      echo "SYNTH $run: synthesis failed, see $work/$run.synth.log" >"$result"
      return 1
    fi
    if [ "$target" = synth ]; then
      left=$((limit - (SECONDS - start)))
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
    fi
    [ -z "$key" ] || echo "$key" >"$results/ahn.key"
  fi

  # A run with units inside: its own cells
  if [ "$target" != synth ]; then
    local cells
    cells=$(awk '$1 ~ /^[0-9]+$/ && $NF == "cells" { n = $1 } END { print n }' "$reports/synth_stat.txt" \
      2>/dev/null || true)
    if [[ ! $cells =~ ^[0-9]+$ ]]; then
      echo "SYNTH $run: cannot read $reports/synth_stat.txt" >"$result"
      return 1
    fi
    echo "SYNTH $run at 2222 ps, $((SECONDS - start)) s$abc, $cells cells outside its units, timed when linked" \
      >"$result"
    return 0
  fi

  # Summary by unit
  if [ ! -s "$summary" ] || [ ! -s "$reports/ahn_timing.rpt" ] ||
    { [ $linked -eq 0 ] && [ ! -s "$reports/synth_stat.txt" ]; }; then
    echo "SYNTH $run: a report is missing in $reports" >"$result"
    return 1
  fi
  local period
  period=$(awk '$1 == "period" { print $2 }' "$summary")
  if [[ ! $period =~ ^[0-9.]+$ ]] || [ "$(printf '%.0f' "$period")" != 2222 ] ||
    ! grep -q '^unit ' "$summary" || ! grep -q '^worst slack ' "$summary" ||
    ! grep -q '^crossing ' "$summary" ||
    awk '$1 != "period" && $1 != "unit" && $1 != "worst" && $1 != "crossing" { bad = 1 }
      $1 == "unit" && ($4 !~ /^[0-9]+$/ || $12 !~ /^-?[0-9.]+$/ || $14 !~ /^[0-9]+$/) { bad = 1 }
      END { exit !bad }' "$summary"; then
    echo "SYNTH $run: cannot read $summary" >"$result"
    return 1
  fi

  if [ "$1" = ahn_top_linked ]; then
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
    echo "SYNTH $run at 2222 ps, $((SECONDS - start)) s$abc, paths in $reports/ahn_timing.rpt"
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

# Named units, or every unit of the build and the top, side by side with
# SYNTH_JOBS at a time (half the cores by default, as each run's Yosys passes
# and timing use about two). The runs with units inside are linked after.
# The unit list spans lines, so it is split on every blank, not read as one line.
runs=()
if [ $# -gt 0 ]; then
  runs=("$@")
else
  read -r -d '' -a runs <<<"$units ahn_top" || true
fi
for run in "${runs[@]}"; do
  for unit in $(inner_units "$run"); do
    [[ " ${runs[*]} " == *" $unit "* ]] || runs+=("$unit")
  done
done
mkdir -p "$work"
jobs=${SYNTH_JOBS:-$(($(nproc) / 2))}
[ "$jobs" -ge 1 ] || jobs=1
printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -I{} bash "$0" --one {} || true

status=0
report() {
  local run
  run=$(run_name "$1")
  if [ -s "$work/$run.result" ]; then
    cat "$work/$run.result"
    grep -q "^SYNTH $run at 2222 ps" "$work/$run.result" || status=1
  else
    echo "SYNTH $run: no result"
    status=1
  fi
}

for run in "${runs[@]}"; do
  report "$run"
done
for run in ahn_ingress ahn_top; do
  [[ " ${runs[*]} " == *" $run "* ]] || continue
  if grep -q "^SYNTH $(run_name "$run") at 2222 ps" "$work/$(run_name "$run").result" 2>/dev/null; then
    bash "$0" --one "${run}_linked" || true
  else
    echo "SYNTH $(run_name "${run}_linked"): not linked, because its synthesis failed" \
      >"$work/$(run_name "${run}_linked").result"
  fi
  report "${run}_linked"
done
exit $status
