#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the refinement unit tests
# ============================================================================
# Usage: dv/unit/refine/run.sh [test ...]   (default: every test)
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
rtl="${RTL_ROOT:-$root/rtl}"
build="${BUILD_ROOT:-$root/build}/unit_refine"
jobs="${UNIT_JOBS:-4}"
[[ "$jobs" =~ ^[1-9][0-9]*$ ]] || jobs=1
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  mapfile -t tests < <(python3 "$here/cases.py" --list)
fi

mkdir -p "$build"
verilator --binary --timing --assert -O2 -j "${VERILATOR_JOBS:-2}" \
  -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
  -I"$rtl/common" \
  --top-module frc_refine_tb -Mdir "$build/obj" -o frc_refine_tb \
  "$rtl/pkg/frc_pkg.sv" \
  "$rtl/pkg/frc_reg_pkg.sv" \
  "$rtl/refine/frc_refine_pkg.sv" \
  "$rtl/refine/frc_refine_walk.sv" \
  "$rtl/refine/frc_refine_prep.sv" \
  "$rtl/refine/frc_refine_ahead.sv" \
  "$rtl/refine/frc_refine_win.sv" \
  "$rtl/refine/frc_refine_plan.sv" \
  "$rtl/refine/frc_refine_touch.sv" \
  "$rtl/refine/frc_refine_fill.sv" \
  "$rtl/refine/frc_refine_win_select.sv" \
  "$rtl/refine/frc_refine_band_cut.sv" \
  "$rtl/refine/frc_refine_band.sv" \
  "$rtl/refine/frc_refine_patch.sv" \
  "$rtl/refine/frc_refine_lane.sv" \
  "$rtl/refine/frc_refine_loop.sv" \
  "$rtl/refine/frc_refine.sv" \
  "$here/frc_refine_tb.sv" > "$build/build.log" 2>&1
if [ $? -ne 0 ]; then
  cat "$build/build.log"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

# ----------------------------------------------------------------------------
# One case
# ----------------------------------------------------------------------------
# The report and the verdict go to files of the case, so that cases can run
# side by side and still be printed in list order.
run_case() {
  local test=$1 dir="$build/$1"
  local log="$dir/run.log" status check_status tb_summary check_summary
  if ! python3 "$here/cases.py" --make "$test" --dir "$dir" > "$dir/make.log" 2>&1; then
    echo "FAIL $test (case not made)"
    tail -n 5 "$dir/make.log"
    echo FAIL > "$dir/verdict"
    return
  fi
  "$build/obj/frc_refine_tb" +CASE="$dir" +verilator+seed+5 > "$log" 2>&1
  status=$?
  tb_summary="$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)"
  python3 "$here/check.py" --dir "$dir" > "$dir/check.log" 2>&1
  check_status=$?
  check_summary="$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$dir/check.log" | tail -n 1)"
  if [ $status -eq 0 ] && [[ "$tb_summary" == *" 0 failed" ]] \
     && [ $check_status -eq 0 ] && [[ "$check_summary" == *" 0 failed" ]]; then
    echo "PASS $test (testbench ${tb_summary}, checker ${check_summary})"
    echo PASS > "$dir/verdict"
  else
    echo "FAIL $test (exit $status/$check_status, testbench ${tb_summary:-no summary}, checker ${check_summary:-no summary})"
    grep -E 'FAIL|Error|Assertion|%Warning|Traceback' "$log" "$dir/check.log" | head -n 10
    echo FAIL > "$dir/verdict"
  fi
  grep -hE '^(measure|note):' "$log" "$dir/check.log" || true
}

any_failed() {
  local test
  for test in "${started[@]}"; do
    [ "$(cat "$build/$test/verdict" 2>/dev/null)" = FAIL ] && return 0
  done
  return 1
}

# ----------------------------------------------------------------------------
# Cases, UNIT_JOBS at a time
# ----------------------------------------------------------------------------
# A mutant run needs only the first failing case, so with FRC_STOP_ON_FAIL
# no case starts after a failure and the report ends at the first failure.
started=()
for test in "${tests[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  [ -n "${FRC_STOP_ON_FAIL:-}" ] && any_failed && break
  rm -rf "$build/$test"
  mkdir -p "$build/$test"
  run_case "$test" > "$build/$test/report.txt" 2>&1 &
  started+=("$test")
done
wait

# ----------------------------------------------------------------------------
# Report in list order
# ----------------------------------------------------------------------------
# A case that ended without a verdict was killed and counts as a failure.
pass=0
fail=0
for test in "${started[@]}"; do
  cat "$build/$test/report.txt"
  if [ "$(cat "$build/$test/verdict" 2>/dev/null)" = PASS ]; then
    pass=$((pass + 1))
  else
    [ -f "$build/$test/verdict" ] || echo "FAIL $test (no verdict)"
    fail=$((fail + 1))
    [ -n "${FRC_STOP_ON_FAIL:-}" ] && break
  fi
done

echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
