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
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  mapfile -t tests < <(python3 "$here/cases.py" --list)
fi

mkdir -p "$build"
verilator --binary --timing --assert -O2 -j 2 \
  -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
  -I"$rtl/common" \
  --top-module frc_refine_tb -Mdir "$build/obj" -o frc_refine_tb \
  "$rtl/pkg/frc_pkg.sv" \
  "$rtl/pkg/frc_reg_pkg.sv" \
  "$rtl/refine/frc_refine_pkg.sv" \
  "$rtl/refine/frc_refine_walk.sv" \
  "$rtl/refine/frc_refine_prep.sv" \
  "$rtl/refine/frc_refine_win.sv" \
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

pass=0
fail=0
for test in "${tests[@]}"; do
  dir="$build/$test"
  log="$dir/run.log"
  rm -rf "$dir"
  mkdir -p "$dir"
  if ! python3 "$here/cases.py" --make "$test" --dir "$dir" > "$dir/make.log" 2>&1; then
    fail=$((fail + 1))
    echo "FAIL $test (case not made)"
    tail -n 5 "$dir/make.log"
    continue
  fi
  "$build/obj/frc_refine_tb" +CASE="$dir" +verilator+seed+5 > "$log" 2>&1
  status=$?
  tb_summary="$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)"
  python3 "$here/check.py" --dir "$dir" > "$dir/check.log" 2>&1
  check_status=$?
  check_summary="$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$dir/check.log" | tail -n 1)"
  if [ $status -eq 0 ] && [[ "$tb_summary" == *" 0 failed" ]] \
     && [ $check_status -eq 0 ] && [[ "$check_summary" == *" 0 failed" ]]; then
    pass=$((pass + 1))
    echo "PASS $test (testbench ${tb_summary}, checker ${check_summary})"
  else
    fail=$((fail + 1))
    echo "FAIL $test (exit $status/$check_status, testbench ${tb_summary:-no summary}, checker ${check_summary:-no summary})"
    grep -E 'FAIL|Error|Assertion|%Warning|Traceback' "$log" "$dir/check.log" | head -n 10
    # A mutant run needs only the first failing case
    [ -n "${FRC_STOP_ON_FAIL:-}" ] && break
  fi
  grep -hE '^(measure|note):' "$log" "$dir/check.log" || true
done

echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
