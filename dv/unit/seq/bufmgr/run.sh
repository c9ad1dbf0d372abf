#!/usr/bin/env bash
# ============================================================================
# run.sh : buffer manager unit test
# ============================================================================
set -uo pipefail
cd "$(dirname "$0")/../../../.."

name=seq_bufmgr
out="${BUILD_ROOT:-build}/${name}"
mkdir -p "${out}"

verilator --binary --timing --assert --timescale 1ns/1ps -O2 -j "${VERILATOR_JOBS:-2}" \
  -I"${RTL_ROOT:-rtl}/common" --top-module frc_seq_bufmgr_tb \
  -Mdir "${out}/obj" -o sim \
  "${RTL_ROOT:-rtl}/pkg/frc_pkg.sv" "${RTL_ROOT:-rtl}/seq/frc_seq_pkg.sv" \
  "${RTL_ROOT:-rtl}/seq/frc_seq_bufmgr.sv" \
  dv/unit/seq/bufmgr/frc_seq_bufmgr_tb.sv >"${out}/build.log" 2>&1
if [ $? -ne 0 ]; then
  cat "${out}/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

"${out}/obj/sim" +SEED="${SEED:-2}" >"${out}/sim.log" 2>&1
status=$?
cat "${out}/sim.log"
dv/unit/seq/result.sh "${out}/sim.log" "${status}"
