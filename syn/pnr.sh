#!/usr/bin/env bash
# ============================================================================
# pnr.sh : stock OpenROAD flow on single core-domain units
# ============================================================================
# Usage: syn/pnr.sh [unit ...]   (default: frc_memport)
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
build_root="${BUILD_ROOT:-$root/build}"
work="$build_root/pnr"
build="${FRC_BUILD:-tv}"
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  units=(frc_memport)
fi

passed=0
failed=0

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr.sh: FLOW_HOME does not point at OpenROAD-flow-scripts"
  echo "0 passed, ${#units[@]} failed"
  exit 1
fi

mkdir -p "$work"

for unit in "${units[@]}"; do
  log="$work/$build.$unit.log"
  reports="$work/reports/asap7/frc_${build}_$unit/base"
  results="$work/results/asap7/frc_${build}_$unit/base"
  echo "pnr.sh: $unit ($build build), log in $log"
  FRC_BUILD=$build FRC_UNIT=$unit make -f "$FLOW_HOME/Makefile" \
    "DESIGN_CONFIG=$root/syn/config.mk" "WORK_HOME=$work" >"$log" 2>&1
  status=$?
  summary="$reports/6_finish.rpt"
  if [ $status -ne 0 ] || [ ! -s "$results/6_final.odb" ] || [ ! -s "$summary" ]; then
    tail -n 20 "$log"
    echo "FAIL $unit (exit $status)"
    failed=$((failed + 1))
    continue
  fi
  if ! grep -E -i "^(tns|wns|worst slack)|design area" "$summary"; then
    echo "FAIL $unit (no slack or area in $summary)"
    failed=$((failed + 1))
    continue
  fi
  if awk 'tolower($0) ~ /^(tns|wns|worst slack)/ { if ($NF + 0 < 0) bad = 1 } END { exit !bad }' "$summary"; then
    echo "FAIL $unit (negative slack in $summary)"
    failed=$((failed + 1))
    continue
  fi
  drc="$reports/5_route_drc.rpt"
  if [ ! -f "$drc" ] || [ -s "$drc" ]; then
    echo "FAIL $unit (router DRC report $drc missing or not empty)"
    failed=$((failed + 1))
    continue
  fi
  echo "PASS $unit"
  passed=$((passed + 1))
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
