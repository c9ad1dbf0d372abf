#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each drawn fault to a copy and run its test
# ============================================================================
# Usage: dv/mutants/run.sh [ID...]
# The faults in dv/mutants/mutants.tsv are deliberate test bugs. Each is
# applied to a copy of rtl/ and never to the product. A fault is killed when
# its test fails; a build error or a wall-clock time-out is not a kill. A
# survivor with dv/mutants/<id>.eqy counts once eqy proves it equivalent.
set -uo pipefail
top=$(cd "$(dirname "$0")/../.." && pwd)
table=$top/dv/mutants/mutants.tsv
root=${BUILD_ROOT:-$top/build}/mutants
jobs=${JOBS:-$(nproc)}
mkdir -p "$root"

# A test named a+b runs the listed tests a and b in turn.
command_of() {
  local part cmd commands=()
  for part in ${1//+/ }; do
    cmd=$(awk -v t="$part" '$1 == t { $1 = ""; print }' "$top/dv/tests.list")
    [[ -n "$cmd" ]] || return 1
    commands+=("($cmd)")
  done
  local IFS='&'
  echo "${commands[*]}" | sed 's/)&(/) \&\& (/g'
}

# The mutated module is linted on its own, with every other module found by
# name, so an unrelated file list or top level cannot hide or fake an error.
lint() {
  local rtl=$1 file=$2 module
  module=$(grep -m1 -oP '^\s*module\s+\K\w+' "$rtl/$file")
  verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -I"$rtl/common" \
    $(for dir in "$rtl"/*/; do echo "-y $dir"; done) \
    "$rtl"/pkg/frc_pkg.sv "$rtl"/pkg/frc_mem_pkg.sv "$rtl"/pkg/frc_reg_pkg.sv \
    $(ls "$rtl"/*/*_pkg.sv | grep -v '/pkg/frc_') \
    --top-module "$module" "$rtl/$file"
}

# A survivor with its own eqy file is proved equal to the unchanged design.
equivalent() {
  local id=$1 work=$2
  ln -s "$top/rtl" "$work/gold"
  ( cd "$work" && TMPDIR=/tmp eqy -f -j 4 -d eqy "$top/dv/mutants/$id.eqy" ) >"$work/eqy.log" 2>&1
}

# A failed check as the unit tests report it, or a failed assertion
failed_check='(^|[^A-Za-z_])FAIL([^A-Za-z_]|$)|Assertion failed'

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local work=$root/$id
  rm -rf "$work"; mkdir -p "$work"
  cp -r "$top/rtl" "$work/rtl"
  if ! python3 - "$work/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
# A line moved by later edits is found again, nearest to its old number.
found = [n for n, text in enumerate(lines, 1) if text.strip() == old]
if not found:
    sys.exit("line gone")
number = min(found, key=lambda n: abs(n - number))
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then echo "$id GONE"; return; fi
  if ! lint "$work/rtl" "${file#rtl/}" >"$work/build.log" 2>&1; then
    echo "$id NOBUILD"; return
  fi
  local cmd
  cmd=$(command_of "$test") || { echo "$id NOTEST $test"; return; }
  ( cd "$top" && RTL_ROOT=$work/rtl BUILD_ROOT=$work/build FRC_STOP_ON_FAIL=1 exec timeout -k 30 "${MUTANT_TIMEOUT:-900}" \
      bash -c "$cmd" ) >"$work/test.log" 2>&1 &
  local pid=$! stopped=0 rc

  # The test is stopped at its first failed check or assertion, because a
  # fail is already a kill. The signal to timeout reaches its whole process
  # group, builds and simulations included.
  while kill -0 "$pid" 2>/dev/null; do
    if grep -qE "$failed_check" "$work/test.log"; then
      stopped=1
      kill -TERM "$pid" 2>/dev/null
      break
    fi
    sleep 2
  done
  wait "$pid"
  rc=$?
  # A kill counts only when the same test passes on the unchanged design.
  while [[ ! -f $root/base_$test.rc ]]; do sleep 5; done
  if [[ $(cat "$root/base_$test.rc") -ne 0 ]]; then echo "$id BASEFAIL"; return; fi
  # A test build stopped by a new warning, or a failed compile, is a build
  # error too.
  if grep -qE 'Exiting due to|%Error: Command Failed' "$work/test.log"; then echo "$id NOBUILD"
  elif [[ $stopped -eq 1 ]]; then echo "$id KILLED"
  elif [[ $rc -eq 124 || $rc -eq 137 ]]; then echo "$id TIMEOUT"
  elif [[ $rc -ne 0 ]]; then echo "$id KILLED"
  elif [[ -f $top/dv/mutants/$id.eqy ]] && equivalent "$id" "$work"; then echo "$id EQUIVALENT"
  else echo "$id SURVIVED"; fi
}

base_one() {
  local test=$1 cmd
  cmd=$(command_of "$test") || cmd=false
  ( cd "$top" && BUILD_ROOT=$root/base_$test bash -c "$cmd" ) >"$root/base_$test.log" 2>&1
  echo $? >"$root/base_$test.rc"
}

# A make test result counts as the base when every part of the test passed
# there and no source has changed since. Python caches written by later
# checkers are not sources.
base_from_tests() {
  local test=$1 part logs=${BUILD_ROOT:-$top/build}/logs
  for part in ${test//+/ }; do
    [[ -f $logs/$part.status && -f $logs/$part.log.rc ]] || return 1
    [[ $(cat "$logs/$part.status") == PASS* ]] || return 1
    [[ -z $(find "$top/rtl" "$top/dv" "$top/sw" "$top/Makefile" -newer "$logs/$part.log.rc" \
      -type f -not -path '*/__pycache__/*' -print -quit) ]] || return 1
  done
  echo "passed in make test: ${test//+/ }" >"$root/base_$test.log"
  echo 0 >"$root/base_$test.rc"
}

# With MUTANT_BASE_WAIT set, a make test runs beside the mutants. Each base
# waits in the background for its tests' results there, so that no mutant
# waits for the top-level tests, and runs on its own only when make test
# ended without a passing result for it.
base_after_tests() {
  local test=$1 part logs=${BUILD_ROOT:-$top/build}/logs
  for part in ${test//+/ }; do
    until [[ -f $logs/$part.status || -f $logs/test.done ]]; do sleep 10; done
  done
  base_from_tests "$test" || base_one "$test"
}

ids=("$@")
results=$root/results.txt
: >"$results"
start=$SECONDS
rows=$(awk -F'\t' '$1 ~ /^M/' "$table" | while IFS=$'\t' read -r id rest; do
  if (( ${#ids[@]} == 0 )) || printf '%s\n' "${ids[@]}" | grep -qx "$id"; then
    printf '%s\t%s\n' "$id" "$rest"
  fi
done)
rm -f "$root"/base_*.rc
for test in $(cut -f8 <<<"$rows" | sort -u); do
  if [[ -n ${MUTANT_BASE_WAIT:-} ]]; then
    base_after_tests "$test" &
    disown
    continue
  fi
  base_from_tests "$test" && continue
  while (( $(jobs -rp | wc -l) >= jobs )); do wait -n; done
  base_one "$test" &
done
while IFS=$'\t' read -r id unit kind file line old new test; do
  [[ -n "$id" ]] || continue
  while (( $(jobs -rp | wc -l) >= jobs )); do wait -n; done
  run_one "$id" "$file" "$line" "$old" "$new" "$test" >>"$results" &
done <<<"$rows"
wait

sort "$results"
killed=$(grep -cE ' (KILLED|EQUIVALENT)' "$results")
waived=$(grep -v '^#' "$top/dv/mutants/waivers.txt" 2>/dev/null | awk 'NF {print $1}')
unwaived=0
while read -r id status _; do
  [[ $status == KILLED || $status == EQUIVALENT ]] && continue
  grep -qx "$id" <<<"$waived" || unwaived=$((unwaived + 1))
done <"$results"
echo "run time: $((SECONDS - start)) s"
echo "mutants: $killed passed, $unwaived failed"
[[ $unwaived -eq 0 ]]
