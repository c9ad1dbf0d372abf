#!/usr/bin/env bash
# ============================================================================
# run.sh : frame lock and variable refresh of the timing units
# ============================================================================
# Usage: dv/unit/lock/run.sh [short|full] [run name]
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
rtl=${RTL_ROOT:-$root/rtl}
dir="${BUILD_ROOT:-$root/build}/lock"
set_name=${1:-short}
only=${2:-}
mkdir -p "$dir"

sources=(
  "$rtl/pkg/frc_pkg.sv"
  "$rtl/pkg/frc_reg_pkg.sv"
  "$rtl/timing/frc_timing_pkg.sv"
  "$rtl/common/frc_reset_sync.sv"
  "$rtl/common/frc_joint_reset.sv"
  "$rtl/common/frc_sync_2ff.sv"
  "$rtl/common/frc_pulse_sync.sv"
  "$rtl/common/frc_reqack_sync.sv"
  "$rtl/common/frc_async_fifo.sv"
  "$rtl/timing/frc_raster.sv"
  "$rtl/timing/frc_frame_timer.sv"
  "$rtl/timing/frc_input_loss.sv"
  "$rtl/timing/frc_lock_servo.sv"
  "$rtl/timing/frc_vrr.sv"
  "$rtl/timing/frc_output.sv"
  "$here/tb_frc_lock.sv"
)

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
build() {
  local name=$1; shift
  verilator -j "${VERILATOR_JOBS:-2}" --binary --timing --assert --timescale 1ns/1fs --no-sched-zero-delay -O2 -Wno-lint -Wno-style "$@" \
    --top-module tb_frc_lock -I"$rtl/common" --Mdir "$dir/$name" -o sim \
    "${sources[@]}" >"$dir/$name.log" 2>&1
}

if ! build tv || ! build gaming +define+FRC_GAMING; then
  cat "$dir/tv.log" "$dir/gaming.log" 2>/dev/null | grep -E "Error|error" | head -20
  echo "0 passed, 1 failed"
  exit 1
fi

# ----------------------------------------------------------------------------
# Runs: name, build, arguments
# ----------------------------------------------------------------------------
runs=()
if [[ $set_name == full ]]; then
  seed=3
  for conv in "60_120 1 2 76" "24_120 1 5 76" "50_100 1 2 92" "50_75 2 3 76" "24_60 2 5 76"; do
    set -- $conv
    for pattern in uniform alternating; do
      for ppm in 100 -100; do
        runs+=("$1_${pattern}_$ppm tv +MODE=run +N=$2 +M=$3 +HTOTAL=$4 +PPM=$ppm +PATTERN=$pattern +FRAMES=2000 +SEED=$seed")
        seed=$((seed + 1))
      done
    done
  done
  runs+=("loss tv +MODE=loss +N=1 +M=2 +PPM=100 +FRAMES=200 +SEED=$seed")
  runs+=("ratio_same tv +MODE=ratio +N=1 +M=2 +NEW_N=2 +NEW_M=4 +TRIM=6 +PPM=2500 +SEED=$((seed + 3))")
  runs+=("ratio_new tv +MODE=ratio +N=4 +M=5 +NEW_N=5 +NEW_M=6 +TRIM=6 +PPM=2500 +SEED=$((seed + 4))")
  runs+=("vrr gaming +MODE=vrr +PPM=100 +FRAMES=2000 +SEED=$((seed + 1))")
  runs+=("vrr_burst gaming +MODE=vrr +BURST +PPM=100 +FRAMES=600 +SEED=$((seed + 2))")
else
  runs+=("60_120_uniform_100 tv +MODE=run +N=1 +M=2 +PPM=100 +PATTERN=uniform +FRAMES=400 +SEED=3")
  runs+=("50_75_alternating_-100 tv +MODE=run +N=2 +M=3 +PPM=-100 +PATTERN=alternating +FRAMES=400 +SEED=4")
  runs+=("24_60_alternating_100 tv +MODE=run +N=2 +M=5 +PPM=100 +PATTERN=alternating +FRAMES=400 +SEED=7")
  runs+=("loss tv +MODE=loss +N=1 +M=2 +PPM=-100 +FRAMES=100 +SEED=5")
  runs+=("ratio_same tv +MODE=ratio +N=1 +M=2 +NEW_N=2 +NEW_M=4 +TRIM=6 +PPM=2500 +SEED=9")
  runs+=("ratio_new tv +MODE=ratio +N=4 +M=5 +NEW_N=5 +NEW_M=6 +TRIM=6 +PPM=2500 +SEED=10")
  runs+=("vrr gaming +MODE=vrr +PPM=100 +FRAMES=300 +SEED=6")
  runs+=("vrr_burst gaming +MODE=vrr +BURST +PPM=100 +FRAMES=200 +SEED=8")
fi

# A run name picks that one run of the set.
if [[ -n $only ]]; then
  picked=()
  for line in "${runs[@]}"; do
    [[ ${line%% *} == "$only" ]] && picked+=("$line")
  done
  if [[ ${#picked[@]} -eq 0 ]]; then
    echo "no run named $only in the $set_name set"
    echo "0 passed, 1 failed"
    exit 1
  fi
  runs=("${picked[@]}")
fi

passed=0
failed=0
for line in "${runs[@]}"; do
  set -- $line
  name=$1; build_name=$2; shift 2
  log="$dir/run_$name.log"
  "$dir/$build_name/sim" "$@" +verilator+seed+1 +verilator+quiet >"$log" 2>&1
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  grep -E '^figure' "$log" | sed "s/^figure /$name: /"
  if [[ -n $summary && $summary == *" 0 failed" ]]; then
    passed=$((passed + 1))
    echo "PASS $name ($summary)"
  else
    failed=$((failed + 1))
    echo "FAIL $name (${summary:-stopped before its summary})"
    grep -E 'FAIL|Error|Assertion' "$log" | head -n 10
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
