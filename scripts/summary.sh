#!/usr/bin/env bash
# ============================================================================
# summary.sh : count recorded check results
# ============================================================================
# A failing check named in dv/known_issues.lst is reported as a known issue
# and does not count as failed. A known issue that passes counts as passed.
set -u
pass=0
fail=0
known=0
for f in build/results/*; do
  [ -e "$f" ] || continue
  name=$(basename "$f")
  if [ "$(cat "$f")" = PASS ]; then
    pass=$((pass + 1))
  elif grep -qx "$name" <(grep -v '^#' dv/known_issues.lst 2>/dev/null | awk '{print $1}'); then
    known=$((known + 1))
    echo "known issue, failing: $name"
  else
    fail=$((fail + 1))
    echo "failed: $name"
  fi
done
echo "known issues failing: $known"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
