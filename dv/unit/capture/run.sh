#!/usr/bin/env bash
# ============================================================================
# run.sh : capture unit test
# ============================================================================
set -uo pipefail
cd "$(dirname "$0")/../../.."

name=capture
out="${BUILD_ROOT:-build}/${name}"
mkdir -p "${out}"

rtl=(
  "${RTL_ROOT:-rtl}/pkg/frc_pkg.sv"
  "${RTL_ROOT:-rtl}/pkg/frc_mem_pkg.sv"
  "${RTL_ROOT:-rtl}/pkg/frc_reg_pkg.sv"
  "${RTL_ROOT:-rtl}/capture/frc_cap_pkg.sv"
  "${RTL_ROOT:-rtl}/common/frc_reset_sync.sv"
  "${RTL_ROOT:-rtl}/common/frc_joint_reset.sv"
  "${RTL_ROOT:-rtl}/common/frc_sync_2ff.sv"
  "${RTL_ROOT:-rtl}/common/frc_reqack_sync.sv"
  "${RTL_ROOT:-rtl}/common/frc_async_fifo.sv"
  "${RTL_ROOT:-rtl}/common/frc_fifo.sv"
  "${RTL_ROOT:-rtl}/common/frc_ram_1p.sv"
  "${RTL_ROOT:-rtl}/common/frc_ram_1r1w.sv"
  "${RTL_ROOT:-rtl}/capture/frc_cap_stream.sv"
  "${RTL_ROOT:-rtl}/capture/frc_cap_frame.sv"
  "${RTL_ROOT:-rtl}/capture/frc_cap_band.sv"
  "${RTL_ROOT:-rtl}/capture/frc_cap_tiles.sv"
  "${RTL_ROOT:-rtl}/capture/frc_cap_quarter.sv"
  "${RTL_ROOT:-rtl}/capture/frc_cap_signature.sv"
  "${RTL_ROOT:-rtl}/capture/frc_cap_writer.sv"
  "${RTL_ROOT:-rtl}/capture/frc_capture.sv"
  dv/unit/capture/tb_frc_capture.sv
)

if ! verilator --binary --timing --assert -O2 -j "${VERILATOR_JOBS:-2}" --timescale 1ps/1ps --no-sched-zero-delay \
    -I"${RTL_ROOT:-rtl}/common" --top-module tb_frc_capture \
    -Mdir "${out}/obj" -o sim "${rtl[@]}" >"${out}/build.log" 2>&1; then
  cat "${out}/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# The television input clock with gaps, the gaming input clock with no gaps
# at all, and write responses that return almost at once.
runs=(
  "tv +SEED=1 +IN_HALF_PS=3367"
  "gaming +SEED=7 +IN_HALF_PS=1684 +DENSE=1"
  "fast +SEED=3 +IN_HALF_PS=3367 +LATENCY=21"
)

total_passed=0
total_failed=0
for run in "${runs[@]}"; do
  set -- ${run}
  label=$1
  shift
  log="${out}/${label}.log"
  "${out}/obj/sim" "$@" >"${log}" 2>&1
  status=$?
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "${log}" | tail -n 1)
  if [ -z "${line}" ]; then
    tail -n 20 "${log}"
    passed=0
    failed=1
  else
    grep -E 'FAIL|%Error' "${log}" | head -n 20
    passed=${line%% passed*}
    failed=${line#*, }
    failed=${failed%% failed}
    if [ "${status}" -ne 0 ] && [ "${failed}" -eq 0 ]; then
      failed=1
    fi
  fi
  echo "${label}: ${passed} passed, ${failed} failed"
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
done

echo "${total_passed} passed, ${total_failed} failed"
[ "${total_failed}" -eq 0 ]
