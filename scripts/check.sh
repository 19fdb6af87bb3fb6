#!/usr/bin/env bash
# ============================================================================
# check.sh : run one check, log it and record its result
# ============================================================================
# Usage: check.sh NAME COMMAND...
# The check passes only when the command exits 0, its log holds no Verilator
# error and, if it names a result line "PASS NAME" or "FAIL NAME", that line
# says PASS.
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
# Verilator prints a failed assertion as %Error and exits 0 while the count
# stays below +verilator+error+limit
if grep -q "%Error" "$log"; then
  result=FAIL
fi
echo "$result" >build/results/$name
echo "$result $name (exit $rc, log $log)"
[ "$result" = PASS ]
