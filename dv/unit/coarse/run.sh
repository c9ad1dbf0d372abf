#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the coarse estimator unit tests
# ============================================================================
# Usage: dv/unit/coarse/run.sh [test ...]   (default: every test)
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
rtl="${RTL_ROOT:-$root/rtl}"
build="${BUILD_ROOT:-$root/build}/unit_coarse"
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  tests=(pan_small pan_odd pan_even pan_full pan_range_y0 crossing noise scene_cut read_error
         write_error abandon abandon_early abandon_write withdraw_ready withdraw_twice withdraw_run
         median_late withdraw_gaming late reset disable vports vports_rows backpressure tiny
         random_0 random_1 random_2 random_3 random_4 kinds_off kinds_max kinds_zero saturate
         saturate_all perf4k perf4k_shared perf_gaming)
fi

mkdir -p "$build"
if ! python3 "$here/gen.py" --out "$build/cases" "${tests[@]}" > "$build/gen.log" 2>&1; then
  cat "$build/gen.log"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

# Cases named *_gaming run on the gaming build.
build_tb() {
  local obj=$1
  shift
  verilator --binary --timing --assert -O2 -j "${VERILATOR_JOBS:-2}" \
    -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC "$@" \
    -I"$rtl/common" \
    --top-module frc_coarse_tb -Mdir "$obj" -o frc_coarse_tb \
    "$rtl/pkg/frc_pkg.sv" \
    "$rtl/pkg/frc_mem_pkg.sv" \
    "$rtl/pkg/frc_reg_pkg.sv" \
    "$rtl/coarse/frc_coarse_pkg.sv" \
    "$rtl/common/frc_fifo.sv" \
    "$rtl/common/frc_ram_1r1w.sv" \
    "$rtl/coarse/frc_coarse_lines.sv" \
    "$rtl/coarse/frc_coarse_fill.sv" \
    "$rtl/coarse/frc_coarse_search.sv" \
    "$rtl/coarse/frc_coarse_field.sv" \
    "$rtl/coarse/frc_coarse_median.sv" \
    "$rtl/coarse/frc_coarse_vport.sv" \
    "$rtl/coarse/frc_coarse.sv" \
    "$here/frc_coarse_tb.sv"
}

# The two builds run side by side with one job each.
gaming=0
for test in "${tests[@]}"; do
  if [[ "$test" == *_gaming ]]; then
    gaming=1
  fi
done
build_tb "$build/obj" > "$build/build.log" 2>&1 &
tv_pid=$!
gaming_status=0
if [ $gaming -eq 1 ]; then
  build_tb "$build/obj_gaming" +define+FRC_GAMING > "$build/build_gaming.log" 2>&1
  gaming_status=$?
fi
wait $tv_pid
tv_status=$?
if [ $tv_status -ne 0 ] || [ $gaming_status -ne 0 ]; then
  cat "$build/build.log" "$build/build_gaming.log" 2>/dev/null | tail -n 40
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

pass=0
fail=0
for test in "${tests[@]}"; do
  case_dir="$build/cases/$test"
  log="$build/$test.log"
  rm -f "$case_dir/result.txt"
  obj="$build/obj"
  if [[ "$test" == *_gaming ]]; then
    obj="$build/obj_gaming"
  fi
  "$obj/frc_coarse_tb" +DIR="$case_dir" +SEED=7 +verilator+seed+7 > "$log" 2>&1
  status=$?
  python3 "$here/check.py" "$case_dir" >> "$log" 2>&1
  check_status=$?
  summary="$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 2 | tr '\n' ' ')"
  if [ $status -eq 0 ] && [ $check_status -eq 0 ] && [ "$(grep -cE '^[0-9]+ passed, 0 failed$' "$log")" -eq 2 ]; then
    pass=$((pass + 1))
    echo "PASS $test ($summary)"
  else
    fail=$((fail + 1))
    echo "FAIL $test (exit $status/$check_status, ${summary:-no summary})"
    grep -E 'FAIL|Error|Assertion|%Warning|timeout' "$log" | head -n 10
  fi
  grep -E "^(cycles|perf):" "$log" || true
done

echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
