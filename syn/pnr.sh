#!/usr/bin/env bash
# ============================================================================
# pnr.sh : stock OpenROAD flow and gate-level reset check per unit
# ============================================================================
# Usage: syn/pnr.sh [unit ...]
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
build_root="${BUILD_ROOT:-$root/build}"
work="$build_root/pnr"
build="${FRC_BUILD:-tv}"
export TMPDIR=/tmp

# Smallest first. The refinement, cache, interpolator and coarse estimator
# are too large for the flow, and one patch cut of a refinement lane is
# routed in place of the refinement.
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  units=(frc_cadence frc_memport frc_occlusion frc_regs frc_refine_patch
         frc_sequencer frc_median frc_output frc_capture)
fi

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr.sh: FLOW_HOME does not point at OpenROAD-flow-scripts"
  echo "0 passed, ${#units[@]} failed"
  exit 1
fi
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"

mkdir -p "$work"

# ----------------------------------------------------------------------------
# Layout and gate-level check
# ----------------------------------------------------------------------------
gate_failed=0
for unit in "${units[@]}"; do
  log="$work/$build.$unit.log"
  echo "pnr.sh: $unit ($build build), log in $log"
  FRC_BUILD=$build FRC_UNIT=$unit make -f "$FLOW_HOME/Makefile" \
    "DESIGN_CONFIG=$root/syn/config.mk" "WORK_HOME=$work" >"$log" 2>&1
  echo "pnr.sh: flow exit $?"

  netlist="$work/results/asap7/frc_${build}_$unit/base/1_2_yosys.v"
  if [ ! -s "$netlist" ]; then
    echo "FAIL $unit gate-level reset (no synthesized netlist)"
    gate_failed=$((gate_failed + 1))
    continue
  fi
  "$root/syn/gate_reset.py" --unit "$unit" --build "$build" \
    --netlist "$netlist" --cells "$cells" \
    --macros "$root/rtl/common/frc_asap7_macros.sv" \
    --work "$work/gate/$build.$unit"
  case $? in
    0 | 2) ;;
    *) gate_failed=$((gate_failed + 1)) ;;
  esac
done

# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
"$root/syn/pnr_report.py" --work "$work" --build "$build" "${units[@]}" \
  | tee "$work/$build.summary.txt"
layout_status=${PIPESTATUS[0]}

[ $layout_status -eq 0 ] && [ $gate_failed -eq 0 ]
