#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run the test list and summarize
# ============================================================================
# Usage: dv/run_tests.sh LIST_FILE
# Each line of LIST_FILE is "name command..."; blank lines and # comments are
# skipped. A test passes when its command exits 0 and its last summary line
# reports no failure. Tests named in dv/known_failures.txt are run and
# reported, but their failure does not fail the run.
set -u
top=$(cd "$(dirname "$0")/.." && pwd)
list=${1:?test list}
logs=${BUILD_ROOT:-$top/build}/logs
jobs=${JOBS:-$(nproc)}
mkdir -p "$logs"
known=$(grep -v '^#' "$top/dv/known_failures.txt" 2>/dev/null | awk '{print $1}')

run_one() {
  local name=$1; shift
  local log=$logs/$name.log
  local start=$SECONDS
  ( cd "$top" && timeout "${TEST_TIMEOUT:-1800}" bash -c "$*" ) >"$log" 2>&1
  echo "$? $((SECONDS - start))" >"$log.rc"
}

names=()
while read -r name cmd; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  names+=("$name")
  while (( $(jobs -rp | wc -l) >= jobs )); do wait -n; done
  run_one "$name" "$cmd" &
done <"$list"
wait

passed=0; failed=0; known_failed=0
for name in "${names[@]}"; do
  read -r rc secs <"$logs/$name.log.rc"
  summary=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$logs/$name.log" | tail -n 1)
  status=PASS
  if [[ $rc -ne 0 ]]; then
    status=FAIL
  elif [[ -z "$summary" ]]; then
    status=FAIL; summary="no summary line"
  elif [[ ! "$summary" =~ [[:space:]]0\ failed ]]; then
    status=FAIL
  fi
  if [[ $status == FAIL ]] && grep -qx "$name" <<<"$known"; then
    status=KNOWN; known_failed=$((known_failed + 1))
  elif [[ $status == FAIL ]]; then
    failed=$((failed + 1))
  else
    passed=$((passed + 1))
    grep -qx "$name" <<<"$known" && status="PASS (listed as known failure)"
  fi
  printf '%-28s %-6s %5ss  %s\n' "$name" "$status" "$secs" "$summary"
  [[ $status == FAIL ]] && tail -n 20 "$logs/$name.log" | sed 's/^/    /'
done
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
