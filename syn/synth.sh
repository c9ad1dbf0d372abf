#!/usr/bin/env bash
# ============================================================================
# synth.sh : full-size synthesis and pre-placement timing
# ============================================================================
# Usage: syn/synth.sh [tv|gaming ...]   (default: both builds)
#        FRC_UNIT=frc_memport syn/synth.sh tv   (one unit alone)
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
build_root="${BUILD_ROOT:-$root/build}"
work="$build_root/synth"
unit="${FRC_UNIT:-}"
builds=("$@")
if [ ${#builds[@]} -eq 0 ]; then
  builds=(tv gaming)
fi

passed=0
failed=0

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth.sh: FLOW_HOME does not point at OpenROAD-flow-scripts"
  echo "0 passed, ${#builds[@]} failed"
  exit 1
fi

mkdir -p "$work"
orfs=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$root/syn/config.mk" "WORK_HOME=$work")
if [ -n "$unit" ]; then
  top="$unit"
  clock_args=()
else
  top=frc_top
  clock_args=(--clocks clk_core clk_in clk_out)
fi

# abc hangs on a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi

for build in "${builds[@]}"; do
  name="$build${unit:+.$unit}"
  log="$work/$name.synth.log"
  sta_log="$work/$name.sta.log"
  report="$work/$name.report.txt"
  results="$work/results/asap7/frc_$build${unit:+_$unit}/base"
  netlist="$results/1_2_yosys.v"

  # ==========================================================================
  # Synthesis
  # ==========================================================================
  echo "synth.sh: synthesizing $top ($build build), log in $log"
  FRC_BUILD=$build "${orfs[@]}" clean_synth >/dev/null 2>&1
  if ! FRC_BUILD=$build "${orfs[@]}" synth >"$log" 2>&1 || [ ! -s "$netlist" ]; then
    tail -n 20 "$log"
    echo "FAIL $name synthesis"
    failed=$((failed + 1))
    continue
  fi

  # ==========================================================================
  # Timing and figures
  # ==========================================================================
  wc_libs="$(FRC_BUILD=$build "${orfs[@]}" -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES://')"
  bc_libs="$(FRC_BUILD=$build "${orfs[@]}" -s print-BC_LIB_FILES | sed 's/^BC_LIB_FILES://')"
  FRC_BUILD=$build FRC_TOP="$top" FRC_NETLIST="$netlist" FRC_SDC="$root/syn/frc.sdc" \
    FRC_WC_LIBS="$wc_libs" FRC_BC_LIBS="$bc_libs" \
    sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$sta_log" 2>&1
  sta_status=$?

  # shellcheck disable=SC2086
  python3 "$root/syn/report.py" --build "$name" --top "$top" "${clock_args[@]}" \
    --netlist "$netlist" --sta-log "$sta_log" --libs $wc_libs >"$report" 2>&1
  report_status=$?
  cat "$report"

  if [ $sta_status -ne 0 ] || [ $report_status -ne 0 ]; then
    echo "FAIL $name report (sta exit $sta_status, report exit $report_status)"
    failed=$((failed + 1))
  else
    echo "PASS $name"
    passed=$((passed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
