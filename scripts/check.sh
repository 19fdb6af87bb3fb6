#!/usr/bin/env bash
# ============================================================================
# check.sh : run one check, log it and record its result
# ============================================================================
# Usage: check.sh NAME COMMAND...
# The check passes only when the command exits 0 and, if its log names a
# result line "PASS NAME" or "FAIL NAME", that line says PASS.
set -u
name=$1
shift
mkdir -p build/logs build/results
log=build/logs/$name.log
timeout "${CHECK_TIMEOUT:-900}" "$@" >"$log" 2>&1
rc=$?
result=PASS
[ $rc -eq 0 ] || result=FAIL
if grep -q "^FAIL " "$log"; then
  result=FAIL
fi
echo "$result" >build/results/$name
echo "$result $name (exit $rc, log $log)"
[ "$result" = PASS ]
