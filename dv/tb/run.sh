#!/usr/bin/env bash
# ============================================================================
# run.sh : build the top-level testbench and run one test
# ============================================================================

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build_root=${BUILD_ROOT:-build}
case "$build_root" in
  /*) ;;
  *) build_root="$root/$build_root" ;;
esac

selftests="basic format dram_errors resets neg_panel neg_dram vtrim neg_vtrim"

total_passed=0
total_failed=0

fail() {
  echo "run.sh: $*" >&2
  total_failed=$((total_failed + 1))
}

summary() {
  echo "$total_passed passed, $total_failed failed"
  [ "$total_failed" -eq 0 ]
  exit $?
}

trim() {
  local text=$1
  text=${text#"${text%%[![:space:]]*}"}
  text=${text%"${text##*[![:space:]]}"}
  printf '%s' "$text"
}

# Adds the last "N passed, N failed" line of a log to the totals.
count_log() {
  local log=$1 line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [ -z "$line" ]; then
    fail "no result line in $log"
    return 1
  fi
  total_passed=$((total_passed + $(echo "$line" | cut -d' ' -f1)))
  total_failed=$((total_failed + $(echo "$line" | cut -d' ' -f3)))
}

# ============================================================================
# Build
# ============================================================================
# Tests may run in parallel, so one build at a time holds a lock.
build() {
  local kind=$1 dir lock status
  case "$kind" in
    selftest) dir="$build_root/tb_selftest" ;;
    gaming) dir="$build_root/tb_gaming" ;;
    *) dir="$build_root/tb" ;;
  esac
  mkdir -p "$dir"
  binary="$dir/frc_tb"
  exec {lock}>"$dir/build.lock"
  flock "$lock"
  build_locked "$kind" "$dir"
  status=$?
  exec {lock}>&-
  return $status
}

build_locked() {
  local kind=$1 dir=$2 header_dir sources defines=() files=() files_rtl=()

  if [ "$kind" = selftest ]; then
    defines+=(+define+FRC_TB_SELFTEST +define+FRC_TB_DUT=frc_tb_loopback)
    files=("$root/rtl/pkg/frc_pkg.sv" "$root/rtl/pkg/frc_mem_pkg.sv"
      "$root/rtl/pkg/frc_reg_pkg.sv" "$root/dv/tb/selftest/frc_tb_loopback.sv")
  else
    local list="$root/rtl/frc_tv.f"
    [ "$kind" = gaming ] && list="$root/rtl/frc_gaming.f"
    if [ ! -f "$list" ]; then
      fail "file list $list not found"
      return 1
    fi
    defines+=(-F "$list")
    files+=("$root/dv/tb/frc_tb_cover.sv" "$root/dv/tb/frc_tb_trace.sv"
      "$root/dv/tb/frc_tb_drain_log.sv")
    while read -r entry; do
      entry=$(trim "${entry%%#*}")
      case "$entry" in
        "" | +*) ;;
        *) files_rtl+=("$(dirname "$list")/$entry") ;;
      esac
    done <"$list"
  fi
  files+=("$root/dv/tb/frc_tb_pkg.sv" "$root/dv/tb/frc_tb_src_model.sv"
    "$root/dv/tb/frc_tb_panel_model.sv" "$root/dv/tb/frc_tb_axi_dram.sv"
    "$root/dv/tb/frc_tb_apb_driver.sv" "$root/dv/tb/frc_tb.sv")

  # The register header comes from sw/. The self-test alone may run before
  # it exists, with a header made from the register package.
  header_dir="$root/sw"
  if [ ! -f "$header_dir/frc_regs.h" ]; then
    if [ "$kind" != selftest ]; then
      fail "register header sw/frc_regs.h not found"
      return 1
    fi
    header_dir="$dir/include"
    mkdir -p "$header_dir"
    sed -n 's/^ *\(FRC_REG_[A-Z0-9_]*\) *= *12'"'"'h\([0-9A-Fa-f]*\).*/#define \1 0x\2u/p' \
      "$root/rtl/pkg/frc_reg_pkg.sv" >"$header_dir/frc_regs.h"
  fi

  sources=("${files[@]}" "${files_rtl[@]}" "$root/dv/tb/frc_tb_dpi.c" "$header_dir/frc_regs.h"
    "$root/dv/tb/frc_tb_scenarios.svh" "$root/dv/tb/frc_tb_shadow.svh"
    "$root/dv/tb/selftest/frc_tb_selftest.svh"
    "$root/rtl/common/frc_assert.svh" "$0")

  # Case statements are left as compare chains. As a decision tree over
  # every address, the register read decode becomes one C++ function of
  # 93,000 lines with coverage, three times the size of any other.
  # Functions are split and every C++ file is compiled on its own. With one
  # group of 150,000 to 185,000 lines per job, the slowest group took 56
  # minutes of a 59-minute build with coverage at four jobs.
  local options=(--binary --timing --assert -Wno-fatal --x-initial unique -fno-case
    --output-split-cfuncs 3000 --output-groups 0
    --timescale 1ps/1fs --no-sched-zero-delay --top-module frc_tb)

  # A build is reused while its sources are older and it was made by the
  # same verilator with the same options, so a build with coverage is never
  # mistaken for one without.
  local stamp
  stamp="$(command -v verilator) ${options[*]}"
  if [ -x "$binary" ] && [ "$(cat "$dir/build.options" 2>/dev/null)" = "$stamp" ]; then
    local stale=0 source
    for source in "${sources[@]}"; do
      if [ -e "$source" ] && [ "$source" -nt "$binary" ]; then
        stale=1
        break
      fi
    done
    [ "$stale" -eq 0 ] && return 0
  fi

  echo "run.sh: building $kind testbench in $dir"
  rm -f "$dir/build.options"
  if ! verilator "${options[@]}" -Mdir "$dir/obj" -o "$binary" \
    -j "${TB_VERILATOR_JOBS:-${VERILATOR_JOBS:-2}}" -CFLAGS "-O2 -I$header_dir" \
    +incdir+"$root/rtl/common" +incdir+"$root/dv/tb" +incdir+"$root/dv/tb/selftest" \
    "${defines[@]}" "${files[@]}" "$root/dv/tb/frc_tb_dpi.c" >"$dir/build.log" 2>&1; then
    tail -n 40 "$dir/build.log" >&2
    fail "testbench build failed, see $dir/build.log"
    return 1
  fi
  echo "$stamp" >"$dir/build.options"
}

# ============================================================================
# One simulation
# ============================================================================
simulate() {
  local kind=$1 name=$2 seed=$3 run=$4
  shift 4
  mkdir -p "$run"
  build "$kind" || return 1
  echo "run.sh: $name (seed $seed) in $run"
  "$binary" +verilator+seed+"$seed" +verilator+rand+reset+2 +TEST="$name" +SEED="$seed" \
    +OUTDIR="$run" "$@" >"$run/sim.log" 2>&1
  local status=$?
  tail -n 5 "$run/sim.log"
  count_log "$run/sim.log" || return 1
  if [ "$status" -ne 0 ] && ! grep -qE '^[0-9]+ passed, [1-9][0-9]* failed$' "$run/sim.log"; then
    fail "simulation of $name exited with $status"
  fi
}

make_clip() {
  local run=$1 width=$2 height=$3 frames=$4
  shift 4
  if ! python3 "$root/dv/model/make_clip.py" --width "$width" --height "$height" \
    --frames "$frames" --out "$run/clip.yuv" "$@"; then
    fail "clip generation failed"
    return 1
  fi
}

# ============================================================================
# Model self-test
# ============================================================================
run_selftest() {
  local scenario=$1 run="$build_root/tb_selftest/run/$1" args=()
  mkdir -p "$run"

  # The self-test makes its own clip, so it does not rely on the model.
  if ! ffmpeg -loglevel error -y -f lavfi -i testsrc2=size=256x64:rate=50 -frames:v 8 \
    -pix_fmt yuv422p10le -f rawvideo "$run/clip.yuv"; then
    fail "ffmpeg could not make the self-test clip"
    return 1
  fi
  case "$scenario" in
    selftest_basic) args=(+DRAM_STALL=200 +DRAM_RD_JITTER=64) ;;
    selftest_format) args=(+DRAM_STALL=100) ;;
    selftest_neg_panel) args=(+LB_GLITCH=4) ;;
    selftest_neg_dram) args=(+LB_CROSS_4K=1) ;;
    selftest_vtrim) args=(+LB_VTRIM=1 +ST_VTRIM_ALLOWED=1) ;;
    selftest_neg_vtrim) args=(+LB_VTRIM=1) ;;
  esac
  simulate selftest "$scenario" 1 "$run" "${args[@]}" +MAX_CYCLES=3000000 "${extra[@]}"
}

# ============================================================================
# Case file
# ============================================================================
run_case() {
  local file=$1 name test seed=1 width=256 height=128 frames=8 clip="" budget=""
  local run plusargs=() checks=() key value kind=top
  name=$(basename "$file" .case)
  test=$name
  [ "${TB_BUILD:-}" = gaming ] && kind=gaming
  while IFS= read -r line || [ -n "$line" ]; do
    line=$(trim "${line%%#*}")
    [ -z "$line" ] && continue
    key=${line%%[[:space:]]*}
    value=""
    [ "$key" != "$line" ] && value=$(trim "${line#"$key"}")
    case "$key" in
      test) test=$value ;;
      seed) seed=$value ;;
      width) width=$value ;;
      height) height=$value ;;
      frames) frames=$value ;;
      clip) clip=$value ;;
      plusarg) plusargs+=("$value") ;;
      check) checks+=("$value") ;;
      budget) budget=$value ;;
      build) [ "$value" = gaming ] && kind=gaming ;;
      *)
        fail "$file: unknown key $key"
        summary
        ;;
    esac
  done <"$file"

  run="$build_root/tb/run/$name"
  [ "$kind" = gaming ] && run="$build_root/tb_gaming/run/$name"
  rm -rf "$run"
  mkdir -p "$run"
  cp "$file" "$run/case.case"
  if [ -n "$clip" ]; then
    # A lavfi graph may hold glob characters, so the words are split
    # without pathname expansion.
    local words=()
    read -r -a words <<<"$clip"
    make_clip "$run" "$width" "$height" "$frames" "${words[@]}" || return 1
  fi
  [ -n "$budget" ] && plusargs+=(+MAX_CYCLES="$budget")
  simulate "$kind" "$test" "$seed" "$run" +WIDTH="$width" +HEIGHT="$height" \
    +FRAMES="$frames" "${plusargs[@]}" "${extra[@]}" || return 1

  local check checker
  for check in "${checks[@]}"; do
    checker=${check%%[[:space:]]*}
    local args=""
    [ "$checker" != "$check" ] && args=$(trim "${check#"$checker"}")
    echo "run.sh: checker $checker $args"
    local words=()
    read -r -a words <<<"$args"
    python3 "$root/dv/model/$checker.py" --run "$run" "${words[@]}" >"$run/$checker.log" 2>&1
    local status=$?
    tail -n 5 "$run/$checker.log"
    count_log "$run/$checker.log"
    if [ "$status" -ne 0 ] && ! grep -qE '^[0-9]+ passed, [1-9][0-9]* failed$' \
      "$run/$checker.log"; then
      fail "checker $checker exited with $status"
    fi
  done
}

# ============================================================================
# Main
# ============================================================================
if [ $# -lt 1 ]; then
  echo "usage: dv/tb/run.sh NAME [+PLUSARG...]" >&2
  echo "  NAME: a case in dv/tests/cases, a scenario, selftest or selftest_<scenario>" >&2
  echo "       dv/tb/run.sh --build [top|gaming|selftest...]" >&2
  echo "  BUILD_ROOT places the build (default build), TB_BUILD=gaming selects that build" >&2
  exit 2
fi

# Builds alone, side by side
if [ "$1" = --build ]; then
  shift
  kinds=("$@")
  [ ${#kinds[@]} -gt 0 ] || kinds=(top gaming selftest)
  pids=()
  for kind in "${kinds[@]}"; do
    case "$kind" in
      top | gaming | selftest) ;;
      *)
        fail "unknown build $kind"
        summary
        ;;
    esac
  done
  for kind in "${kinds[@]}"; do
    build "$kind" &
    pids+=($!)
  done
  for index in "${!pids[@]}"; do
    if wait "${pids[index]}"; then
      total_passed=$((total_passed + 1))
    else
      fail "${kinds[index]} testbench build failed"
    fi
  done
  summary
fi

name=$1
shift
extra=("$@")

case "$name" in
  selftest)
    for scenario in $selftests; do
      run_selftest "selftest_$scenario"
    done
    ;;
  selftest_*)
    run_selftest "$name"
    ;;
  *)
    if [ -f "$root/dv/tests/cases/$name.case" ]; then
      run_case "$root/dv/tests/cases/$name.case"
    else
      kind=top
      [ "${TB_BUILD:-}" = gaming ] && kind=gaming
      simulate "$kind" "$name" 1 "$build_root/tb/run/$name" "${extra[@]}"
    fi
    ;;
esac
summary
