#!/usr/bin/env bash
# Unit tests of the common wrappers. Usage: run.sh [test ...]
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build_root=${BUILD_ROOT:-$root/build}
tests=("$@")
[ ${#tests[@]} -gt 0 ] || tests=(frc_cdc_tb frc_fifo_tb frc_ram_tb frc_ram_macro_tb)

common="${RTL_ROOT:-$root/rtl}/common"
rtl=(
  "$common/frc_reset_sync.sv"
  "$common/frc_joint_reset.sv"
  "$common/frc_sync_2ff.sv"
  "$common/frc_pulse_sync.sv"
  "$common/frc_reqack_sync.sv"
  "$common/frc_async_fifo.sv"
  "$common/frc_ram_1p.sv"
  "$common/frc_ram_1r1w.sv"
  "$common/frc_fifo.sv"
)

declare -A benches=(
  [frc_cdc_tb]="frc_cdc_fifo_check.sv frc_cdc_pulse_check.sv frc_cdc_reqack_check.sv frc_cdc_tb.sv"
  [frc_fifo_tb]="frc_fifo_check.sv frc_fifo_tb.sv"
  [frc_ram_tb]="frc_ram_tb.sv"
  [frc_ram_macro_tb]="frc_asap7_macro_models.sv frc_ram_macro_check.sv frc_ram_macro_tb.sv"
)

# The macro test builds the wrappers' ASAP7 tiling over stand-in macros.
declare -A defines=(
  [frc_ram_macro_tb]="+define+FRC_ASAP7_MACROS"
)

status=0
for test in "${tests[@]}"; do
  if [ -z "${benches[$test]+x}" ]; then
    echo "unknown test $test"
    status=1
    continue
  fi
  dir="$build_root/$test"
  mkdir -p "$dir"
  files=()
  for f in ${benches[$test]}; do
    files+=("$root/dv/unit/common/$f")
  done
  echo "== $test"
  if ! verilator --binary --timing --assert --x-assign unique --x-initial unique --no-sched-zero-delay -j "${VERILATOR_JOBS:-2}" --timescale 1ns/1ps \
      -I"$common" -I"$root/dv/unit/common" \
      ${defines[$test]:-} --top-module "$test" --Mdir "$dir/obj" -o "$test" \
      "${rtl[@]}" "${files[@]}" >"$dir/build.log" 2>&1; then
    cat "$dir/build.log"
    echo "$test: build failed"
    echo "0 passed, 1 failed"
    status=1
    continue
  fi
  # The simulator's own "- " notes are dropped so the summary stays last.
  "$dir/obj/$test" +verilator+quiet +verilator+rand+reset+2 +verilator+seed+5 >"$dir/run.log" 2>&1
  code=$?
  grep -v '^- ' "$dir/run.log"
  [ $code -eq 0 ] || status=1
  # A run that ends without its summary line has failed.
  if ! tail -n 5 "$dir/run.log" | grep -qE '^[0-9]+ passed, 0 failed$'; then
    grep -qE '^[0-9]+ passed, [0-9]+ failed$' "$dir/run.log" || echo "0 passed, 1 failed"
    status=1
  fi
done
exit $status
