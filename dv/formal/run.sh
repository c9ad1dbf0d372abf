#!/usr/bin/env bash
# ============================================================================
# run.sh : run every proof and its simulation twin
# ============================================================================
# Usage: dv/formal/run.sh [group ...]   (default: every folder with a .sby)
# Each task of each .sby file runs in its own folder under
# ${BUILD_ROOT:-build}/formal. A proof passes only when SymbiYosys reports
# PASS; FAIL, UNKNOWN, ERROR, a timeout or a missing status all count as
# failures. Each harness is then simulated in Verilator with its concurrent
# assertions and the RTL's own assertions on.
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${BUILD_ROOT:-$root/build}/formal
jobs=${JOBS:-$(nproc)}
sim_cycles=${SIM_CYCLES:-200000}
proof_timeout=${PROOF_TIMEOUT:-900}
export TMPDIR=/tmp

mkdir -p "$out"
out=$(cd "$out" && pwd)

groups=("$@")
if [ ${#groups[@]} -eq 0 ]; then
  for sby in "$here"/*/*.sby; do
    groups+=("$(basename "$(dirname "$sby")")")
  done
fi

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
section() {
  sed -n "/^\[$2\]/,/^\[/p" "$1" | sed '1d;/^\[/d;/^#/d;/^[[:space:]]*$/d'
}

option() {
  section "$1" options | awk -v key="$2" '$1 == key { print $2 }' | tail -n 1
}

run_proof() {
  local group=$1 task=$2 work=$3
  local start=$SECONDS
  (cd "$here/$group" && timeout "$proof_timeout" sby -f -d "$work" "$group.sby" $task) \
    >"$work.log" 2>&1
  echo "$((SECONDS - start))" >"$work.time"
}

run_sim() {
  local group=$1 work=$2
  local top files
  top=$(section "$here/$group/$group.sby" script | sed -n 's/.*--top \([A-Za-z0-9_]*\).*/\1/p' | head -n 1)
  files=$(section "$here/$group/$group.sby" files | grep '\.sv$' | sed "s|^|$here/$group/|")
  mkdir -p "$work"
  local start=$SECONDS
  {
    verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
      -I"$root/rtl/common" -DFRC_FV_TOP="$top" --top-module frc_formal_tb \
      -Mdir "$work/obj" -o sim $files "$here/frc_formal_tb.sv" &&
      "$work/obj/sim" +verilator+seed+1 +cycles="$sim_cycles"
  } >"$work.log" 2>&1
  echo "$? $((SECONDS - start))" >"$work.rc"
}

# ----------------------------------------------------------------------------
# Launch
# ----------------------------------------------------------------------------
names=()
for group in "${groups[@]}"; do
  sby_file="$here/$group/$group.sby"
  if [ ! -f "$sby_file" ]; then
    names+=("$group/missing")
    continue
  fi
  tasks=$(section "$sby_file" tasks | awk '{ print $1 }')
  [ -z "$tasks" ] && tasks=default
  for task in $tasks; do
    names+=("$group/$task")
    rm -rf "$out/${group}_$task" "$out/${group}_$task".{log,time}
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    if [ "$task" = default ]; then
      run_proof "$group" "" "$out/${group}_$task" &
    else
      run_proof "$group" "$task" "$out/${group}_$task" &
    fi
  done
  names+=("$group/sim")
done

# Simulations start once every proof has, since the longest proofs set the
# run time.
for group in "${groups[@]}"; do
  [ -f "$here/$group/$group.sby" ] || continue
  rm -rf "$out/${group}_sim" "$out/${group}_sim".{log,rc}
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_sim "$group" "$out/${group}_sim" &
done
wait

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
passed=0
failed=0
for name in "${names[@]}"; do
  group=${name%%/*}
  task=${name#*/}
  work="$out/${group}_$task"
  if [ "$task" = missing ]; then
    printf '%-28s %-5s %s\n' "$group" FAIL "no $group.sby"
    failed=$((failed + 1))
    continue
  fi

  if [ "$task" = sim ]; then
    rc=1
    secs=0
    [ -f "$work.rc" ] && read -r rc secs <"$work.rc"
    if [ "$rc" -eq 0 ] && grep -q 'cycles without an assertion failure' "$work.log"; then
      status=PASS
    else
      status=FAIL
    fi
    printf '%-28s %-5s %-18s %-22s %5ss\n' "$name" "$status" verilator "$sim_cycles cycles" "$secs"
  else
    result=$(awk '{ print $1 }' "$work/status" 2>/dev/null)
    secs=$(cat "$work.time" 2>/dev/null || echo 0)
    mode=$(option "$work/config.sby" mode 2>/dev/null)
    depth=$(option "$work/config.sby" depth 2>/dev/null)
    engine=$(section "$work/config.sby" engines 2>/dev/null | head -n 1)
    case "$mode" in
      prove)
        bound=unbounded
        case "$engine" in
          smtbmc*) bound="unbounded, k=${depth:-20}" ;;
        esac
        ;;
      bmc) bound="bounded, depth ${depth:-20}" ;;
      cover) bound="cover, depth ${depth:-20}" ;;
      *) bound="mode ${mode:-unknown}" ;;
    esac
    status=FAIL
    [ "$result" = PASS ] && status=PASS
    printf '%-28s %-5s %-18s %-22s %5ss' "$name" "$status" "${engine:-none}" "$bound" "$secs"
    [ "$status" = FAIL ] && printf '  (%s)' "${result:-no status}"
    printf '\n'
  fi

  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    grep -hE 'failed assertion|Unreached|Error|ERROR' "$work.log" "$work/logfile.txt" 2>/dev/null |
      awk '!seen[$0]++' | head -n 8 | sed 's/^/    /'
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
