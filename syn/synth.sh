#!/usr/bin/env bash
# ============================================================================
# synth.sh : bottom-up synthesis and pre-placement timing
# ============================================================================
# Usage: syn/synth.sh [tv|gaming ...]   (default: both builds)
#        FRC_UNIT=frc_memport syn/synth.sh tv   (one unit alone)
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
build_root="${BUILD_ROOT:-$root/build}"
work="$build_root/synth"
unit="${FRC_UNIT:-}"
jobs="${SYNTH_JOBS:-3}"
skip=" ${SYNTH_SKIP:-} "
builds=("$@")
if [ ${#builds[@]} -eq 0 ]; then
  builds=(tv gaming)
fi

passed=0
failed=0
partial=0

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth.sh: FLOW_HOME does not point at OpenROAD-flow-scripts"
  echo "0 passed, ${#builds[@]} failed, 0 partial"
  exit 1
fi

# abc hangs on a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi

# ============================================================================
# One synthesis run
# ============================================================================
# run_module BUILD MODULE BLACKBOXES FOLDER KEY
run_module() {
  local build=$1 module=$2 blackboxes=$3 folder=$4 key=$5
  local netlist="$folder/results/asap7/frc_${build}_$module/base/1_2_yosys.v"

  if [ -n "$key" ] && [ -s "$netlist" ] && [ "$(cat "$folder/key" 2>/dev/null)" = "$key" ]; then
    echo reused >"$folder/state"
    return 0
  fi

  rm -rf "$folder"
  mkdir -p "$folder"
  echo "synth.sh: synthesizing $module ($build build), log in $folder/synth.log"

  # The netlist is the make target because the stock synth target also
  # builds a database, which cannot link a netlist holding black boxes.
  /usr/bin/time -f 'elapsed=%e peak_kb=%M' -o "$folder/time.txt" \
    env FRC_BUILD="$build" FRC_UNIT="$module" FRC_BLACKBOXES="${blackboxes//,/ }" \
    make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$root/syn/config.mk" "WORK_HOME=$folder" \
    "$netlist" >"$folder/synth.log" 2>&1
  if [ $? -eq 0 ] && [ -s "$netlist" ]; then
    echo "$key" >"$folder/key"
    echo run >"$folder/state"
  else
    echo failed >"$folder/state"
  fi
}

# Start a job once fewer than SYNTH_JOBS are running
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

for build in "${builds[@]}"; do
  name="$build${unit:+.$unit}"
  build_work="$work/$name"
  mkdir -p "$build_work"

  # ==========================================================================
  # Run plan
  # ==========================================================================
  if [ -n "$unit" ]; then
    plan="$unit - -"
    top="$unit"
  elif ! plan="$(python3 "$root/syn/hier.py" plan --root "$root" --build "$build" \
    --modules "$root/syn/modules.txt")"; then
    echo "FAIL $name run plan"
    failed=$((failed + 1))
    continue
  else
    top=frc_top
  fi

  modules=()
  skipped=()
  units=" "
  while read -r module key blackboxes; do
    [ "$module" = "$top" ] && [ "$blackboxes" != - ] && units=" ${blackboxes//,/ } "
    if [[ "$skip" == *" $module "* ]]; then
      skipped+=("$module")
      continue
    fi
    modules+=("$module")
    [ -n "${SYNTH_FRESH:-}" ] && key=-
    [ "$blackboxes" = - ] && blackboxes=
    throttle
    run_module "$build" "$module" "$blackboxes" "$build_work/$module" "${key#-}" &
  done <<<"$plan"
  wait

  # ==========================================================================
  # Stitch
  # ==========================================================================
  netlists=()
  synth_failed=0
  for module in "${modules[@]}"; do
    folder="$build_work/$module"
    if [ "$(cat "$folder/state" 2>/dev/null)" = failed ]; then
      tail -n 20 "$folder/synth.log"
      echo "FAIL $name $module synthesis"
      synth_failed=1
    fi
    netlists+=("$module=$folder/results/asap7/frc_${build}_$module/base/1_2_yosys.v")
  done
  if [ $synth_failed -ne 0 ] || ! python3 "$root/syn/hier.py" stitch --root "$root" \
    --build "$build" --modules "$root/syn/modules.txt" --out "$build_work/stitched" \
    --netlist "${netlists[@]}"; then
    echo "FAIL $name"
    failed=$((failed + 1))
    continue
  fi

  # ==========================================================================
  # Timing
  # ==========================================================================
  # Every unit of the top is timed alone with the unit clocks, on the
  # stitched netlist below it, and then the top level with its own clocks.
  # A module below a unit is timed inside that unit and the chip only,
  # because its ports are internal wires and a wide one (a window select
  # has 92,000 port bits) takes OpenSTA far longer than the chip. The chip
  # runs alone, because it needs about 10 GB.
  orfs=(make -s -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$root/syn/config.mk")
  wc_libs="$(FRC_BUILD=$build "${orfs[@]}" print-WC_LIB_FILES | sed 's/^WC_LIB_FILES://')"
  bc_libs="$(FRC_BUILD=$build "${orfs[@]}" print-BC_LIB_FILES | sed 's/^BC_LIB_FILES://')"
  mkdir -p "$build_work/sta"
  sta_logs=()
  runs=()
  timed=()
  for module in "${modules[@]}"; do
    runs+=("$module=$build_work/$module")
    if [ "$module" != "$top" ] && [[ "$units" != *" $module "* ]]; then
      continue
    fi
    timed+=("$module")
  done
  for module in "${timed[@]}"; do
    sta_log="$build_work/sta/$module.log"
    sta_logs+=("$module=$sta_log")
    black_boxes=0
    for skipped_module in "${skipped[@]}"; do
      if grep -q "^ *$skipped_module " "$build_work/stitched/$module.v"; then
        black_boxes=1
      fi
    done
    # A chip run also waits for the chip run of another build in this folder.
    lock=()
    if [ "$module" = "$top" ]; then
      wait
      lock=(flock "$work/chip.lock")
    else
      throttle
    fi
    FRC_BUILD=$build FRC_TOP="$module" FRC_NETLIST="$build_work/stitched/$module.v" \
      FRC_SDC="$root/syn/frc.sdc" FRC_WC_LIBS="$wc_libs" FRC_BC_LIBS="$bc_libs" \
      FRC_BLACK_BOXES=$black_boxes \
      "${lock[@]}" sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$sta_log" 2>&1 &
  done
  wait

  # ==========================================================================
  # Figures
  # ==========================================================================
  report="$build_work/report.txt"
  # shellcheck disable=SC2086
  python3 "$root/syn/report.py" --build "$name" --top "$top" \
    --netlist "$build_work/stitched/$top.v" --libs $wc_libs \
    --modules "${modules[@]}" --skipped "${skipped[@]}" \
    --sta "${sta_logs[@]}" --runs "${runs[@]}" >"$report" 2>&1
  report_status=$?
  cat "$report"

  if [ $report_status -ne 0 ]; then
    echo "FAIL $name report (exit $report_status)"
    failed=$((failed + 1))
  elif [ ${#skipped[@]} -gt 0 ]; then
    echo "PARTIAL $name (black boxes: ${skipped[*]})"
    partial=$((partial + 1))
  else
    echo "PASS $name"
    passed=$((passed + 1))
  fi
done

echo "$passed passed, $failed failed, $partial partial"
[ $failed -eq 0 ] && [ $partial -eq 0 ]
