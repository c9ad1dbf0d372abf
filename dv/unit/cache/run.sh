#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the reference cache unit tests
# ============================================================================
# Usage: dv/unit/cache/run.sh [test ...]        (default: the base group)
#        dv/unit/cache/run.sh --group NAME      (base, touch or rate)
# A group builds in a folder of its own, so groups can run side by side.
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${BUILD_ROOT:-$root/build}/unit_cache"
group=base
if [ "${1:-}" = --group ]; then
  group=${2:-}
  shift 2
  [ "$group" = base ] || build="${build}_$group"
fi
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  case "$group" in
    base)
      tests=(ooo rresp frames ahead ahead_withdrawn ahead_withdrawn_same inval dr02_valid dr02_pending
        dr02_current reset random perf perf4k pan pan4k
        tile_hits tile_miss tile_pressure tile_pressure_80 tile_rresp tile_frame tile_reset tile_clash tile_pending tile_inval tile_random tile_reach tile_reach_k15) ;;
    touch)
      tests=(touch_hit touch_miss touch_window touch_prefetch touch_unread touch_later touch_oldest
        touch_ahead touch_pinned touch_take touch_rresp touch_stop touch_frame touch_replay touch_reset
        touch_walk touch_inval touch_claimed read_claimed) ;;
    rate)
      tests=(tile_rate) ;;
    *)
      echo "unknown group $group"
      echo "0 passed, 1 failed"
      exit 1 ;;
  esac
fi

mkdir -p "$build"
verilator --binary --timing --assert -O2 -j "${VERILATOR_JOBS:-2}" \
  -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
  -I"${RTL_ROOT:-$root/rtl}/common" \
  --top-module frc_cache_tb -Mdir "$build/obj" -o frc_cache_tb \
  "${RTL_ROOT:-$root/rtl}/pkg/frc_pkg.sv" \
  "${RTL_ROOT:-$root/rtl}/pkg/frc_mem_pkg.sv" \
  "${RTL_ROOT:-$root/rtl}/pkg/frc_reg_pkg.sv" \
  "${RTL_ROOT:-$root/rtl}/cache/frc_cache_pkg.sv" \
  "${RTL_ROOT:-$root/rtl}/common/frc_fifo.sv" \
  "${RTL_ROOT:-$root/rtl}/common/frc_ram_1p.sv" \
  "${RTL_ROOT:-$root/rtl}/common/frc_ram_1r1w.sv" \
  "${RTL_ROOT:-$root/rtl}/cache/frc_cache_port.sv" \
  "${RTL_ROOT:-$root/rtl}/cache/frc_cache_compare.sv" \
  "${RTL_ROOT:-$root/rtl}/cache/frc_cache_assembly.sv" \
  "${RTL_ROOT:-$root/rtl}/cache/frc_cache_tport.sv" \
  "${RTL_ROOT:-$root/rtl}/cache/frc_cache_tags.sv" \
  "${RTL_ROOT:-$root/rtl}/cache/frc_cache_alloc.sv" \
  "${RTL_ROOT:-$root/rtl}/cache/frc_cache_fill.sv" \
  "${RTL_ROOT:-$root/rtl}/cache/frc_cache_banks.sv" \
  "${RTL_ROOT:-$root/rtl}/cache/frc_cache_footprint.sv" \
  "${RTL_ROOT:-$root/rtl}/cache/frc_cache_prefetch.sv" \
  "${RTL_ROOT:-$root/rtl}/cache/frc_cache_refetch.sv" \
  "${RTL_ROOT:-$root/rtl}/cache/frc_cache.sv" \
  "$here/frc_cache_tb_pkg.sv" \
  "$here/frc_cache_tb.sv" > "$build/build.log" 2>&1
if [ $? -ne 0 ]; then
  cat "$build/build.log"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

pass=0
fail=0
for test in "${tests[@]}"; do
  log="$build/$test.log"
  "$build/obj/frc_cache_tb" +TEST="$test" +SEED=7 +verilator+seed+7 > "$log" 2>&1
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
  grep -E "^(perf|random|frames|ahead(_[a-z]+)*|inval|tile_[a-z]+|touch_[a-z]+):" "$log" || true
done

echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
