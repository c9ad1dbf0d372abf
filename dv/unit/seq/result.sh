#!/usr/bin/env bash
# ============================================================================
# result.sh : final count of a sequencer unit test run
# ============================================================================
# Usage: result.sh <simulation log> <simulator exit status>
set -uo pipefail

log="$1"
status="$2"
line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "${log}" | tail -n 1)

# A run that stopped early or printed no count is one more failure.
if [ -z "${line}" ]; then
  passed=0
  failed=1
else
  passed=${line%% passed*}
  failed=${line#*, }
  failed=${failed%% failed}
  if [ "${status}" -ne 0 ]; then
    failed=$((failed + 1))
  fi
fi

echo "${passed} passed, ${failed} failed"
[ "${failed}" -eq 0 ]
