#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run the test list and summarize
# ============================================================================
# Usage: dv/run_tests.sh LIST_FILE
# Each line of LIST_FILE is "name command..."; blank lines and # comments are
# skipped. A test passes when its command exits 0 and its last summary line
# reports no failure. Tests named in dv/known_failures.txt are run and
# reported, but their failure does not fail the run. JOBS tests run at once
# (default nproc) and the results are printed in list order. With
# COVERAGE_DIR set, every Verilator build leaves coverage data there.
set -u
top=$(cd "$(dirname "$0")/.." && pwd)
list=${1:?test list}
logs=${BUILD_ROOT:-$top/build}/logs
jobs=${JOBS:-$(nproc)}
mkdir -p "$logs"
logs=$(cd "$logs" && pwd)
known=$(grep -v '^#' "$top/dv/known_failures.txt" 2>/dev/null | awk '{print $1}')

if [[ -n "${COVERAGE_DIR:-}" ]]; then
  mkdir -p "$COVERAGE_DIR"
  export COVERAGE_DIR=$(cd "$COVERAGE_DIR" && pwd)
  export PATH=$top/dv/coverage/bin:$PATH
fi

# Sets status, secs and summary of a finished test.
verdict() {
  local name=$1 rc=1
  secs=0
  if [[ -f $logs/$name.log.rc ]]; then
    read -r rc secs <"$logs/$name.log.rc"
  fi
  summary=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$logs/$name.log" 2>/dev/null | tail -n 1)
  status=PASS
  if [[ $rc -ne 0 ]]; then
    status=FAIL
  elif [[ -z "$summary" ]]; then
    status=FAIL; summary="no summary line"
  elif [[ ! "$summary" =~ [[:space:]]0\ failed ]]; then
    status=FAIL
  fi
  if [[ $status == FAIL ]] && grep -qx "$name" <<<"$known"; then
    status=KNOWN
  elif [[ $status == PASS ]] && grep -qx "$name" <<<"$known"; then
    status="PASS (listed as known failure)"
  fi
}

# The status is written as soon as the test ends, because the mutants take
# their unchanged-design results from it while the other tests still run.
run_one() {
  local name=$1; shift
  local log=$logs/$name.log
  local start=$SECONDS status secs summary
  if [[ -n "${COVERAGE_DIR:-}" ]]; then
    rm -f "$COVERAGE_DIR/$name".*.dat
    export COVERAGE_NAME=$name
  fi
  ( cd "$top" && timeout "${TEST_TIMEOUT:-1800}" bash -c "$*" ) >"$log" 2>&1
  echo "$? $((SECONDS - start))" >"$log.rc.new"
  mv "$log.rc.new" "$log.rc"
  verdict "$name"
  echo "$status" >"$log.status.new"
  mv "$log.status.new" "$logs/$name.status"
}

# ----------------------------------------------------------------------------
# Read the list
# ----------------------------------------------------------------------------
names=()
declare -A command seen
while read -r name cmd; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  if [[ -n "${seen[$name]:-}" ]]; then
    echo "$list: test $name is listed twice" >&2
    exit 2
  fi
  seen[$name]=1
  names+=("$name")
  command[$name]=$cmd
done <"$list"

# ----------------------------------------------------------------------------
# Start order
# ----------------------------------------------------------------------------
# A test without a previous time starts first, in list order, because it may
# be a long one. The others follow from the longest down, so that no long
# test is left to run alone at the end.
order=$(
  index=0
  for name in "${names[@]}"; do
    secs=999999
    [[ -f $logs/$name.log.rc ]] && read -r _ secs <"$logs/$name.log.rc"
    printf '%s %s %s\n' "${secs:-999999}" "$index" "$name"
    index=$((index + 1))
  done | sort -k1,1nr -k2,2n | awk '{print $3}'
)
for name in "${names[@]}"; do
  rm -f "$logs/$name.log.rc" "$logs/$name.status"
done

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
for name in $order; do
  while (( $(jobs -rp | wc -l) >= jobs )); do wait -n; done
  run_one "$name" "${command[$name]}" &
done
wait

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
passed=0; failed=0; known_failed=0
for name in "${names[@]}"; do
  verdict "$name"
  case $status in
    KNOWN) known_failed=$((known_failed + 1)) ;;
    FAIL) failed=$((failed + 1)) ;;
    *) passed=$((passed + 1)) ;;
  esac
  echo "$status" >"$logs/$name.status"
  printf '%-28s %-6s %5ss  %s\n' "$name" "$status" "$secs" "$summary"
  if [[ $status == FAIL ]]; then
    tail -n 20 "$logs/$name.log" | sed 's/^/    /'
  fi
  if [[ $status == FAIL || $status == KNOWN ]]; then
    echo "    log: $logs/$name.log"
  fi
done
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
