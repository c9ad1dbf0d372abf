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
# C register header against the package and the register block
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

  verilator "${vflags[@]}" tb_frc_regs_header -I"${RTL_ROOT:-$root/rtl}/common" -I"$here" \
    --Mdir "$dir/obj" -o sim "${rtl[@]}" "$here/tb_frc_regs_header.sv" \
    "$dir/libfrc_regs_header.so" -LDFLAGS "-Wl,-rpath,$dir" >"$dir/build.log" 2>&1 ||
    { cat "$dir/build.log"; echo "0 passed, 1 failed"; return 1; }
  simulate "$dir"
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
