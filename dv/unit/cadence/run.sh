#!/usr/bin/env bash
# ============================================================================
# run.sh : cadence detector unit tests
# ============================================================================
# Usage: dv/unit/cadence/run.sh [case ...]   (every case by default)
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
rtl=${RTL_ROOT:-$root/rtl}
build="${BUILD_ROOT:-$root/build}/unit_cadence"
seed=${SEED:-5}

tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  mapfile -t tests < <(python3 "$here/cadence_cases.py" --list)
fi
if [ ${#tests[@]} -eq 0 ]; then
  echo "no cases listed"
  echo "0 passed, 1 failed"
  exit 1
fi

mkdir -p "$build"
verilator --binary --timing --assert --timescale 1ns/1ps -O2 -j "${VERILATOR_JOBS:-2}" -CFLAGS -O1 \
  -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
  -I"$rtl/common" --top-module tb_frc_cadence -Mdir "$build/obj" -o sim \
  "$rtl/pkg/frc_pkg.sv" "$rtl/pkg/frc_reg_pkg.sv" "$rtl/cadence/frc_cadence.sv" \
  "$here/tb_frc_cadence.sv" >"$build/build.log" 2>&1
if [ $? -ne 0 ]; then
  cat "$build/build.log"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

pass=0
fail=0
for test in "${tests[@]}"; do
  dir="$build/$test"
  mkdir -p "$dir"
  if ! python3 "$here/cadence_cases.py" --make "$test" --dir "$dir" >"$dir/make.log" 2>&1; then
    fail=$((fail + 1))
    echo "FAIL $test (case generation)"
    cat "$dir/make.log"
    continue
  fi
  "$build/obj/sim" +STIM="$dir/stim.txt" +EXPECT="$dir/expect.txt" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 >"$dir/sim.log" 2>&1
  status=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$dir/sim.log" | tail -n 1)
  if [ $status -eq 0 ] && [ -n "$summary" ] && [[ "$summary" == *" 0 failed" ]]; then
    pass=$((pass + 1))
    echo "PASS $test ($(cat "$dir/make.log"), $summary)"
  else
    fail=$((fail + 1))
    echo "FAIL $test (exit $status, ${summary:-no summary})"
    grep -E 'FAIL|Error|Assertion|%Warning' "$dir/sim.log" | head -n 10
  fi
done

echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
