#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the interpolator unit tests
# ============================================================================
# Usage: dv/unit/interp/run.sh [test ...]   (default: every test)
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${BUILD_ROOT:-$root/build}/unit_interp"
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  tests=(zero uniform pan perpixel fade copy_black black abort abort_quick abort_trickle replay
         replay_queued replay_cut lost_counting lost_after_start lost_disabled cache_err throughput
         lead_ok lead_over rescue_stall rescue_err rescue_err_partial cache_err_raster random
         wide wide_rescue wide_stall soon_late soon_missed rescue_soon hole_queue skip_count
         skip_many)
fi

mkdir -p "$build"
verilator --binary --timing --assert -O2 -j "${VERILATOR_JOBS:-2}" \
  -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
  -I"${RTL_ROOT:-$root/rtl}/common" \
  --top-module frc_interp_tb -Mdir "$build/obj" -o frc_interp_tb \
  "${RTL_ROOT:-$root/rtl}/pkg/frc_pkg.sv" \
  "${RTL_ROOT:-$root/rtl}/pkg/frc_mem_pkg.sv" \
  "${RTL_ROOT:-$root/rtl}/pkg/frc_reg_pkg.sv" \
  "${RTL_ROOT:-$root/rtl}/interp/frc_interp_pkg.sv" \
  "${RTL_ROOT:-$root/rtl}/common/frc_fifo.sv" \
  "${RTL_ROOT:-$root/rtl}/common/frc_ram_1r1w.sv" \
  "${RTL_ROOT:-$root/rtl}/interp/frc_interp_geom.sv" \
  "${RTL_ROOT:-$root/rtl}/interp/frc_interp_fetch.sv" \
  "${RTL_ROOT:-$root/rtl}/interp/frc_interp_gather.sv" \
  "${RTL_ROOT:-$root/rtl}/interp/frc_interp_blend.sv" \
  "${RTL_ROOT:-$root/rtl}/interp/frc_outbuf.sv" \
  "${RTL_ROOT:-$root/rtl}/interp/frc_drain.sv" \
  "${RTL_ROOT:-$root/rtl}/interp/frc_rescue.sv" \
  "${RTL_ROOT:-$root/rtl}/interp/frc_interp.sv" \
  "$here/frc_interp_tb_pkg.sv" \
  "$here/frc_interp_tb.sv" > "$build/build.log" 2>&1
if [ $? -ne 0 ]; then
  cat "$build/build.log"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

pass=0
fail=0
for test in "${tests[@]}"; do
  log="$build/$test.log"
  "$build/obj/frc_interp_tb" +TEST="$test" +SEED=11 +verilator+seed+11 > "$log" 2>&1
  status=$?
  summary="$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)"
  if [ $status -eq 0 ] && [ -n "$summary" ] && [[ "$summary" == *" 0 failed" ]]; then
    pass=$((pass + 1))
    echo "PASS $test ($summary)"
  else
    fail=$((fail + 1))
    echo "FAIL $test (exit $status, ${summary:-no summary})"
    grep -E 'FAIL|Error|Assertion|%Warning' "$log" | head -n 10
  fi
  grep -E '^(throughput|rate|[a-z_]+ seed)' "$log" || true
done

echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
