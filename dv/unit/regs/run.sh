#!/usr/bin/env bash
# ============================================================================
# run.sh : register block and register header tests
# ============================================================================
# Usage: run.sh [regs|regs_gaming|regs_header]...  (all three by default)
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build_root=${BUILD_ROOT:-$root/build}
seed=${SEED:-1}

rtl=(
  "${RTL_ROOT:-$root/rtl}/pkg/frc_pkg.sv"
  "${RTL_ROOT:-$root/rtl}/pkg/frc_reg_pkg.sv"
  "${RTL_ROOT:-$root/rtl}/regs/frc_regs_stat.sv"
  "${RTL_ROOT:-$root/rtl}/regs/frc_regs_bus.sv"
  "${RTL_ROOT:-$root/rtl}/regs/frc_regs_shadow.sv"
  "${RTL_ROOT:-$root/rtl}/regs/frc_regs_irq.sv"
  "${RTL_ROOT:-$root/rtl}/regs/frc_regs.sv"
)

vflags=(-j "${VERILATOR_JOBS:-2}" --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style --top-module)

# A simulation stopped by an assertion ends without its summary line, so
# one is added for it.
simulate() {
  local dir=$1
  local summary
  "$dir/obj/sim" +verilator+seed+"$seed" +verilator+quiet >"$dir/run.log" 2>&1 || true
  grep -v -e "^- " -e "^[0-9]* passed, [0-9]* failed$" "$dir/run.log"
  summary=$(grep "^[0-9]* passed, [0-9]* failed$" "$dir/run.log" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "simulation stopped before its summary"
    echo "0 passed, 1 failed"
    return 1
  fi
  echo "$summary"
  [[ "$summary" == *" 0 failed" ]]
}

# ----------------------------------------------------------------------------
# Register block against the register model
# ----------------------------------------------------------------------------
run_regs() {
  local name=$1
  shift
  local dir="$build_root/$name"
  mkdir -p "$dir"
  verilator "${vflags[@]}" tb_frc_regs "$@" -I"${RTL_ROOT:-$root/rtl}/common" -I"$here" \
    --Mdir "$dir/obj" -o sim "${rtl[@]}" "$here/tb_frc_regs.sv" >"$dir/build.log" 2>&1 ||
    { cat "$dir/build.log"; echo "0 passed, 1 failed"; return 1; }
  simulate "$dir"
}

# ----------------------------------------------------------------------------
# C register header against the specification, package and register block
# ----------------------------------------------------------------------------
run_header() {
  local dir="$build_root/regs_header"
  mkdir -p "$dir"
  local cc=${CC:-cc}

  # Every object-like FRC_ macro of the header goes into the table, with
  # its value taken by the C compiler.
  "$cc" -std=c99 -dM -E "$root/sw/frc_regs.h" |
    awk '$1 == "#define" && $2 ~ /^FRC_/ && $2 !~ /\(/ && NF >= 3 {
           printf "  {\"%s\", (unsigned long long)(%s)},\n", $2, $2 }' |
    sort >"$dir/frc_regs_table.inc"

  "$cc" -std=c99 -Wall -Wextra -Werror -pedantic -O2 -fPIC -shared \
    -I"$root/sw" -I"$dir" -o "$dir/libfrc_regs_header.so" "$here/frc_regs_header_dpi.c" ||
    { echo "0 passed, 1 failed"; return 1; }

  # Offsets, fields, codes and reset values of the specification's tables
  local spec_status=0
  python3 "$here/header_spec.py" --spec "$root/doc/interface.rst" --lib "$dir/libfrc_regs_header.so" \
    >"$dir/spec.log" 2>&1 || spec_status=1
  cat "$dir/spec.log"

  local sim_status=0
  verilator "${vflags[@]}" tb_frc_regs_header -I"${RTL_ROOT:-$root/rtl}/common" -I"$here" \
    --Mdir "$dir/obj" -o sim "${rtl[@]}" "$here/tb_frc_regs_header.sv" \
    "$dir/libfrc_regs_header.so" -LDFLAGS "-Wl,-rpath,$dir" >"$dir/build.log" 2>&1 ||
    { cat "$dir/build.log"; echo "0 passed, 1 failed"; return 1; }
  simulate "$dir" >"$dir/sim.log" || sim_status=1
  cat "$dir/sim.log"

  # One summary for both, and a missing one counts as a failure
  local spec_summary sim_summary
  spec_summary=$(grep -E "^spec: [0-9]+ passed, [0-9]+ failed$" "$dir/spec.log" | tail -n 1 || true)
  sim_summary=$(grep -E "^[0-9]+ passed, [0-9]+ failed$" "$dir/sim.log" | tail -n 1 || true)
  if [ -z "$spec_summary" ] || [ -z "$sim_summary" ]; then
    echo "regs_header: 0 passed, 1 failed"
    return 1
  fi
  read -r spec_passed _ spec_failed _ <<<"${spec_summary#spec: }"
  read -r sim_passed _ sim_failed _ <<<"$sim_summary"
  echo "regs_header: $((spec_passed + sim_passed)) passed, $((spec_failed + sim_failed)) failed"
  [ "$spec_status" -eq 0 ] && [ "$sim_status" -eq 0 ]
}

tests=("$@")
[ ${#tests[@]} -eq 0 ] && tests=(regs regs_gaming regs_header)

status=0
for test in "${tests[@]}"; do
  case $test in
    regs) run_regs regs || status=1 ;;
    regs_gaming) run_regs regs_gaming +define+FRC_GAMING || status=1 ;;
    regs_header) run_header || status=1 ;;
    *) echo "unknown test $test"; status=1 ;;
  esac
done
exit $status
