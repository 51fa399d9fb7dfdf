#!/usr/bin/env bash
# Runs one SymbiYosys job of dv/formal and writes its result file.
set -uo pipefail

if (($# != 2)); then
  echo "usage: $0 JOB OUT_DIR" >&2
  exit 2
fi
name=$1
out=$2
here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
limit=${FORMAL_TIMEOUT:-1200}

mode=$(sed -n 's/^mode *//p' "$here/$name.sby")
depth=$(sed -n 's/^depth *//p' "$here/$name.sby")
engine=$(sed -n '/^\[engines\]/{n;p;}' "$here/$name.sby")
label="formal $name (${mode:-no mode}, ${engine:-no engine}${depth:+, depth $depth})"

mkdir -p "$out"
start=$SECONDS
(cd "$here" && timeout --kill-after=10 "$limit" sby -f -d "$out/$name" "$name.sby") \
  >"$out/$name.log" 2>&1 </dev/null
status=$?
elapsed=$((SECONDS - start))

# RESULT
# Only a closed proof, a clean bounded check or every cover reached passes. A
# counterexample fails, and an undecided, timed-out or broken run is an error.
case $status in
  0) verdict=PASS reason="" ;;
  2) verdict=FAIL reason=": counterexample" ;;
  124 | 137) verdict=ERROR reason=": timed out after $limit s" ;;
  *) verdict=ERROR reason=": exit status $status" ;;
esac

# PDR can find a counterexample whose trace then fails to convert
if [[ $verdict == ERROR ]] && grep -q 'returned FAIL' "$out/$name.log"; then
  verdict=FAIL reason=": counterexample, its trace was not written"
fi

echo "$verdict $label (${elapsed} s)" >"$out/$name.result"
echo "$verdict $label (${elapsed} s)$reason"
if [[ $verdict != PASS ]]; then
  grep -E 'failed assertion|unreached cover|ERROR' "$out/$name.log" | head -n 5 | sed 's/^/    /'
  echo "    log in $out/$name.log"
fi
