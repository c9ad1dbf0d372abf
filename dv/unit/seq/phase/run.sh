#!/usr/bin/env bash
# ============================================================================
# run.sh : sequencer schedule and phase unit test
# ============================================================================
set -uo pipefail
cd "$(dirname "$0")/../../../.."

name=seq_phase
out="${BUILD_ROOT:-build}/${name}"
mkdir -p "${out}"

# The model mixes int and longint freely; the RTL is linted on its own.
# The run is short, so its C++ is built unoptimized to save build time.
verilator --binary --timing --assert --timescale 1ns/1ps -O2 -j "${VERILATOR_JOBS:-2}" -CFLAGS -O0 \
  -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
  -I"${RTL_ROOT:-rtl}/common" --top-module frc_sequencer_tb \
  -Mdir "${out}/obj" -o sim \
  "${RTL_ROOT:-rtl}/pkg/frc_pkg.sv" "${RTL_ROOT:-rtl}/pkg/frc_reg_pkg.sv" "${RTL_ROOT:-rtl}/seq/frc_seq_pkg.sv" \
  "${RTL_ROOT:-rtl}/seq/frc_seq_divider.sv" "${RTL_ROOT:-rtl}/seq/frc_seq_list.sv" \
  "${RTL_ROOT:-rtl}/seq/frc_seq_bufmgr.sv" \
  "${RTL_ROOT:-rtl}/seq/frc_seq_sched.sv" "${RTL_ROOT:-rtl}/seq/frc_sequencer.sv" \
  dv/unit/seq/phase/frc_sequencer_tb.sv >"${out}/build.log" 2>&1
if [ $? -ne 0 ]; then
  cat "${out}/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

"${out}/obj/sim" >"${out}/sim.log" 2>&1
status=$?
cat "${out}/sim.log"
dv/unit/seq/result.sh "${out}/sim.log" "${status}"
