#!/usr/bin/env bash
# ============================================================================
# summary.sh : judge every check that CI expects by its recorded result
# ============================================================================
# The expected checks are those that `make list-checks` prints. Each must
# have passed in build/results/NAME: a check without a result counts as
# failed and is named. A failing check, or one without a result, that
# dv/known_issues.lst names is reported as a known issue and does not count
# as failed. A known issue that passes counts as passed. A result of a check
# outside the list counts as well.
set -u
pass=0
fail=0
known=0
missing=0
known_list=$(grep -v '^#' dv/known_issues.lst 2>/dev/null | awk '{print $1}')
is_known() {
  grep -qxF -- "$1" <<<"$known_list"
}

if ! expected=$(MAKEFLAGS= make --no-print-directory -s list-checks) || [ -z "$expected" ]; then
  echo "failed: list-checks, the checks that CI expects could not be listed"
  fail=1
  expected=
fi
recorded=$(cd build/results 2>/dev/null && ls)

for name in $expected $(grep -vxF -f <(printf '%s\n' $expected) <<<"$recorded"); do
  if [ -e "build/results/$name" ]; then
    if [ "$(cat "build/results/$name")" = PASS ]; then
      pass=$((pass + 1))
    elif is_known "$name"; then
      known=$((known + 1))
      echo "known issue, failing: $name"
    else
      fail=$((fail + 1))
      echo "failed: $name"
    fi
  else
    missing=$((missing + 1))
    if is_known "$name"; then
      known=$((known + 1))
      echo "known issue, no result: $name"
    else
      fail=$((fail + 1))
      echo "failed, no result: $name"
    fi
  fi
done
echo "checks expected: $(wc -w <<<"$expected"), without a result: $missing"
echo "known issues failing: $known"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
