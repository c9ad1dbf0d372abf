#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the refinement window fill tests
# ============================================================================
# Usage: dv/unit/refine_fill/run.sh [test ...]   (default: every test)
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
rtl="${RTL_ROOT:-$root/rtl}"
build="${BUILD_ROOT:-$root/build}/unit_refine_fill"
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  tests=(pan pan_b random edges abort pan4k pan4k_mixed random_k1 random_k15)
fi

mkdir -p "$build"
verilator --binary --timing --assert -O2 -j "${VERILATOR_JOBS:-2}" \
  -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
  -I"$rtl/common" \
  --top-module frc_refine_fill_tb -Mdir "$build/obj" -o frc_refine_fill_tb \
  "$rtl/pkg/frc_pkg.sv" \
  "$rtl/pkg/frc_reg_pkg.sv" \
  "$rtl/refine/frc_refine_pkg.sv" \
  "$rtl/refine/frc_refine_win.sv" \
  "$rtl/refine/frc_refine_plan.sv" \
  "$rtl/refine/frc_refine_fill.sv" \
  "$here/frc_refine_fill_tb.sv" > "$build/build.log" 2>&1
if [ $? -ne 0 ]; then
  cat "$build/build.log"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

pass=0
fail=0
for test in "${tests[@]}"; do
  log="$build/$test.log"
  "$build/obj/frc_refine_fill_tb" +TEST="$test" +SEED=3 +verilator+seed+3 > "$log" 2>&1
  status=$?
  summary="$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)"
  if [ $status -eq 0 ] && [ -n "$summary" ] && [[ "$summary" == *" 0 failed" ]] \
     && [[ "$summary" != "0 passed"* ]]; then
    pass=$((pass + 1))
    echo "PASS $test ($summary)"
  else
    fail=$((fail + 1))
    echo "FAIL $test (exit $status, ${summary:-no summary})"
    grep -E 'FAIL|Error|Assertion|%Warning' "$log" | head -n 10
  fi
  grep -hE '^(rate|note):' "$log" || true
done

echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
