#!/usr/bin/env bash
# ============================================================================
# run.sh : output timing test
# ============================================================================
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build_root=${BUILD_ROOT:-$root/build}
seed=${SEED:-1}
dir="$build_root/output"
mkdir -p "$dir"

# The two-flop synchronizer is replaced by a model whose first stage
# resolves a changed input one cycle late at random.
rtl=(
  "${RTL_ROOT:-$root/rtl}/pkg/frc_pkg.sv"
  "${RTL_ROOT:-$root/rtl}/pkg/frc_reg_pkg.sv"
  "${RTL_ROOT:-$root/rtl}/timing/frc_timing_pkg.sv"
  "${RTL_ROOT:-$root/rtl}/common/frc_reset_sync.sv"
  "${RTL_ROOT:-$root/rtl}/common/frc_joint_reset.sv"
  "$here/frc_sync_2ff_model.sv"
  "${RTL_ROOT:-$root/rtl}/common/frc_pulse_sync.sv"
  "${RTL_ROOT:-$root/rtl}/common/frc_reqack_sync.sv"
  "${RTL_ROOT:-$root/rtl}/common/frc_async_fifo.sv"
  "${RTL_ROOT:-$root/rtl}/timing/frc_raster.sv"
  "${RTL_ROOT:-$root/rtl}/timing/frc_frame_timer.sv"
  "${RTL_ROOT:-$root/rtl}/timing/frc_input_loss.sv"
  "${RTL_ROOT:-$root/rtl}/timing/frc_lock_servo.sv"
  "${RTL_ROOT:-$root/rtl}/timing/frc_vrr.sv"
  "${RTL_ROOT:-$root/rtl}/timing/frc_output.sv"
)

verilator -j "${VERILATOR_JOBS:-2}" --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style \
  --top-module tb_frc_output -I"${RTL_ROOT:-$root/rtl}/common" -I"$root/dv/unit/common" --Mdir "$dir/obj" -o sim \
  "${rtl[@]}" "$here/tb_frc_output.sv" >"$dir/build.log" 2>&1 ||
  { cat "$dir/build.log"; echo "0 passed, 1 failed"; exit 1; }

# A simulation stopped by an assertion ends without its summary line, so
# one is added for it.
"$dir/obj/sim" +verilator+seed+"$seed" +SYNC_SEED="$seed" +verilator+quiet "$@" >"$dir/run.log" 2>&1 || true
grep -v "^- " "$dir/run.log"
if ! grep -q "^[0-9]* passed, [0-9]* failed$" "$dir/run.log"; then
  echo "simulation stopped before its summary"
  echo "0 passed, 1 failed"
  exit 1
fi
grep -q "^[0-9]* passed, 0 failed$" "$dir/run.log"
