#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the vector median and occlusion unit tests
# ============================================================================
# Usage: dv/unit/median/run.sh [case ...]   (default: every case)
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
rtl="${RTL_ROOT:-$root/rtl}"
build="${BUILD_ROOT:-$root/build}/unit_median"
cases=("$@")
if [ ${#cases[@]} -eq 0 ]; then
  cases=(random wide_range crossing thresholds fade_unreliable edges minimum abort reset
         not_interpolated config_held throughput occ_random occ_crossing occ_throughput
         clip_pan clip_cross)
fi

mkdir -p "$build"
verilator --binary --timing --assert -O2 -j "${VERILATOR_JOBS:-2}" \
  -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
  -I"$rtl/common" -I"$root/dv/unit/common" \
  --top-module frc_median_tb -Mdir "$build/obj" -o frc_median_tb \
  "$rtl/pkg/frc_pkg.sv" \
  "$rtl/pkg/frc_reg_pkg.sv" \
  "$rtl/median/frc_median_pkg.sv" \
  "$rtl/common/frc_ram_1p.sv" \
  "$rtl/common/frc_ram_1r1w.sv" \
  "$rtl/common/frc_fifo.sv" \
  "$rtl/median/frc_vec_window.sv" \
  "$rtl/median/frc_median_filter.sv" \
  "$rtl/median/frc_median.sv" \
  "$rtl/median/frc_occ_decide.sv" \
  "$rtl/median/frc_occlusion.sv" \
  "$here/frc_median_tb.sv" > "$build/build.log" 2>&1
if [ $? -ne 0 ]; then
  cat "$build/build.log"
  echo "0 passed, ${#cases[@]} failed"
  exit 1
fi

pass=0
fail=0
for name in "${cases[@]}"; do
  dir="$build/$name"
  mkdir -p "$dir"
  rm -f "$dir/out.txt"
  status=0
  python3 "$here/gen_cases.py" "$name" "$dir" > "$dir/gen.log" 2>&1 || status=$?
  if [ $status -eq 0 ]; then
    "$build/obj/frc_median_tb" +STIM="$dir/stim.txt" +OUT="$dir/out.txt" +SEED=11 \
      +verilator+seed+11 > "$dir/sim.log" 2>&1 || status=$?
  fi
  if [ $status -eq 0 ] && grep -qE '%Error|Assertion|failed' "$dir/sim.log"; then
    status=1
  fi
  python3 "$here/check.py" "$dir" > "$dir/check.log" 2>&1
  check_status=$?
  summary="$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$dir/check.log" | tail -n 1)"
  if [ $status -eq 0 ] && [ $check_status -eq 0 ] && [[ "$summary" == *" 0 failed" ]]; then
    pass=$((pass + 1))
    echo "PASS $name ($summary)"
  else
    fail=$((fail + 1))
    echo "FAIL $name (simulation status $status, ${summary:-no summary})"
    cat "$dir/gen.log"
    grep -E 'FAIL|Error|Assertion|%Warning' "$dir/sim.log" | head -n 10
    grep -E 'FAIL' "$dir/check.log" | head -n 10
  fi
  grep -E '^throughput' "$dir/check.log" || true
done

echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
