#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each drawn fault to a copy and run its test
# ============================================================================
# Usage: dv/mutants/run.sh [ID...]
# The faults in dv/mutants/mutants.tsv are deliberate test bugs. Each is
# applied to a copy of rtl/ and never to the product. A fault is killed when
# its test fails; a build error or a wall-clock time-out is not a kill.
set -uo pipefail
top=$(cd "$(dirname "$0")/../.." && pwd)
table=$top/dv/mutants/mutants.tsv
root=${BUILD_ROOT:-$top/build}/mutants
jobs=${JOBS:-$(nproc)}
mkdir -p "$root"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local work=$root/$id
  rm -rf "$work"; mkdir -p "$work"
  cp -r "$top/rtl" "$work/rtl"
  if ! python3 - "$work/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit("line no longer matches the table")
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then echo "$id GONE"; return; fi
  if ! verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --top-module frc_top \
       -F "$work/rtl/frc_tv.f" >"$work/build.log" 2>&1; then
    echo "$id NOBUILD"; return
  fi
  local cmd
  cmd=$(awk -v t="$test" '$1 == t { $1 = ""; print }' "$top/dv/tests.list")
  [[ -n "$cmd" ]] || { echo "$id NOTEST $test"; return; }
  ( cd "$top" && RTL_ROOT=$work/rtl BUILD_ROOT=$work/build timeout "${MUTANT_TIMEOUT:-900}" \
      bash -c "$cmd" ) >"$work/test.log" 2>&1
  local rc=$?
  if [[ $rc -eq 124 ]]; then echo "$id TIMEOUT"
  elif [[ $rc -ne 0 ]]; then echo "$id KILLED"
  else echo "$id SURVIVED"; fi
}

ids=("$@")
results=$root/results.txt
: >"$results"
while IFS=$'\t' read -r id unit kind file line old new test; do
  [[ "$id" == id ]] && continue
  if (( ${#ids[@]} )) && ! printf '%s\n' "${ids[@]}" | grep -qx "$id"; then continue; fi
  while (( $(jobs -rp | wc -l) >= jobs )); do wait -n; done
  run_one "$id" "$file" "$line" "$old" "$new" "$test" >>"$results" &
done <"$table"
wait

sort "$results"
killed=$(grep -c ' KILLED' "$results")
other=$(grep -vc ' KILLED' "$results")
waived=$(grep -v '^#' "$top/dv/mutants/waivers.txt" 2>/dev/null | awk 'NF {print $1}')
unwaived=0
while read -r id status _; do
  [[ $status == KILLED ]] && continue
  grep -qx "$id" <<<"$waived" || unwaived=$((unwaived + 1))
done <"$results"
echo "mutants: $killed passed, $unwaived failed"
[[ $unwaived -eq 0 ]]
