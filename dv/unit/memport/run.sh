#!/usr/bin/env bash
# Unit test of the memory port. Usage: run.sh [plusargs]
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build_root=${BUILD_ROOT:-$root/build}
test=frc_memport_tb
dir="$build_root/$test"
mkdir -p "$dir"

files=(
  "${RTL_ROOT:-$root/rtl}/pkg/frc_pkg.sv"
  "${RTL_ROOT:-$root/rtl}/pkg/frc_mem_pkg.sv"
  "${RTL_ROOT:-$root/rtl}/pkg/frc_reg_pkg.sv"
  "${RTL_ROOT:-$root/rtl}/common/frc_ram_1r1w.sv"
  "${RTL_ROOT:-$root/rtl}/common/frc_fifo.sv"
  "${RTL_ROOT:-$root/rtl}/memport/frc_memport_arb.sv"
  "${RTL_ROOT:-$root/rtl}/memport/frc_memport_rd.sv"
  "${RTL_ROOT:-$root/rtl}/memport/frc_memport_wr.sv"
  "${RTL_ROOT:-$root/rtl}/memport/frc_memport.sv"
  "$root/dv/unit/memport/frc_memport_tb_pkg.sv"
  "$root/dv/unit/memport/frc_memport_tb.sv"
)

echo "== $test"
if ! verilator --binary --timing --assert --x-assign unique --x-initial unique --no-sched-zero-delay -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -j "${VERILATOR_JOBS:-2}" --timescale 1ns/1ps \
    -I"${RTL_ROOT:-$root/rtl}/common" -I"$root/dv/unit/common" \
    --top-module "$test" --Mdir "$dir/obj" -o "$test" \
    "${files[@]}" >"$dir/build.log" 2>&1; then
  cat "$dir/build.log"
  echo "$test: build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

# The simulator's own "- " notes are dropped so the summary stays last.
"$dir/obj/$test" +verilator+quiet +verilator+rand+reset+2 +verilator+seed+5 +SEED=7 "$@" >"$dir/run.log" 2>&1
code=$?
grep -v '^- ' "$dir/run.log"
if ! tail -n 5 "$dir/run.log" | grep -qE '^[0-9]+ passed, 0 failed$'; then
  grep -qE '^[0-9]+ passed, [0-9]+ failed$' "$dir/run.log" || echo "0 passed, 1 failed"
  exit 1
fi
exit $code
