#!/usr/bin/env bash
set -uo pipefail

expect="TEST PASSED"
if [[ ${1:-} == --expect ]]; then
  expect=$2
  shift 2
fi
if (($# < 3)); then
  echo "usage: $0 [--expect LINE] LABEL STEM COMMAND [ARGS...]" >&2
  exit 2
fi
label=$1
stem=$2
shift 2
limit=${TEST_TIMEOUT:-600}

mkdir -p "$(dirname "$stem")"
start=$SECONDS
timeout --kill-after=10 "$limit" "$@" >"$stem.log" 2>&1 </dev/null
status=$?
elapsed=$((SECONDS - start))

# PASS RULE
# The expected line must stand alone in the log. An empty --expect leaves the
# exit status to decide, as for lint and elaboration.
reason=""
if ((status == 124)); then
  reason="timed out after $limit s"
elif ((status != 0)); then
  reason="exit status $status"
elif [[ -n $expect ]] && ! awk -v want="$expect" '
    { gsub(/^[ \t]+|[ \t\r]+$/, "") }
    $0 == want { found = 1 }
    END { exit !found }' "$stem.log"; then
  reason="no '$expect' line"
fi

# RESULT
# The result keeps the run time, from which the run order is chosen.
if [[ -z $reason ]]; then
  echo "PASS $label (${elapsed} s)" >"$stem.result"
  echo "PASS $label (${elapsed} s)"
else
  echo "FAIL $label (${elapsed} s)" >"$stem.result"
  echo "FAIL $label: $reason, log in $stem.log"
  tail -n 10 "$stem.log" | sed 's/^/    /'
fi
