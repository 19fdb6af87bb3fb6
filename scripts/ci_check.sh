#!/usr/bin/env bash
# ============================================================================
# ci_check.sh : check.sh as CI runs it
# ============================================================================
# Usage: ci_check.sh NAME COMMAND...
# Runs and records the check with check.sh. A failing check named in
# dv/known_issues.lst then exits 0, so that CI's make call fails only on what
# is not a known issue; scripts/summary.sh still reports it. This holds only
# in the tree that CI runs (CI_TOP): the mutant runner judges each unit test
# of its copies by its exit status.
set -u
scripts/check.sh "$@" && exit 0
rc=$?
if [ "${CI_TOP:-}" = "$(pwd -P)" ] \
   && grep -v '^#' dv/known_issues.lst 2>/dev/null | awk '{print $1}' | grep -qxF -- "$1"; then
  echo "known issue $1: its failure does not fail the make call"
  exit 0
fi
exit $rc
