#!/usr/bin/env bash
# ============================================================================
# run.sh : run each mutant against its unit test
# ============================================================================
# Usage: run.sh [ID...], or run.sh one ID for a single row in its own copy,
# or run.sh apply ID FILE to apply a row to a copy of its file
set -u
cd "$(dirname "$0")/../.."

TABLE=dv/mutants/mutants.tsv
WORK=build/mutants
JOBS=${MUTANT_JOBS:-6}
LIMIT=${MUTANT_TIMEOUT:-300}
TESTS=${MUTANT_TESTS:-unit-seq-fm unit-cluster unit-core-slice unit-regfile unit-lib-fetch unit-ring-head}

VL_LINT="verilator --lint-only --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps"

# ============================================================================
# Helpers
# ============================================================================

rows() {
  grep -v '^#' "$TABLE" | tail -n +2
}

field() {
  local id=$1 column=$2
  rows | awk -F'\t' -v id="$id" -v col="$column" '$1 == id { print $col }'
}

# File list and top of each unit testbench, for the build check
bench() {
  case $1 in
    unit-seq-fm)     echo "dv/unit/seq_fm/seq_fm.f tb_seq_fm" ;;
    unit-cluster)    echo "dv/unit/cluster/cist_cluster_tb.f cist_cluster_tb" ;;
    unit-core-slice) echo "dv/unit/core_slice/cist_core_slice_tb.f cist_core_slice_tb" ;;
    unit-regfile)    echo "dv/unit/regfile/cist_regfile_tb.f cist_regfile_tb" ;;
    unit-lib-fetch)  echo "dv/unit/lib_fetch/cist_lib_fetch_tb.f cist_lib_fetch_tb" ;;
    unit-ring-head)  echo "dv/unit/lib_fetch/cist_lib_fetch_tb.f cist_ring_head_tb" ;;
    unit-wrapper)    echo "dv/unit/wrapper/files.f cist_wrapper_tb" ;;
    unit-lbist-own)  echo "dv/lbist/unit/own/own.f cist_lbist_own_tb" ;;
    lbist-top)       echo "dv/lbist/mutant.f cist_lbist_top" ;;
    *)               return 1 ;;
  esac
}

# Replace the old text on its drawn line, or on the nearest line that still
# holds it if edits above have moved it
apply() {
  python3 - "$@" <<'EOF'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as source:
    lines = source.read().split("\n")
hits = [n for n, text in enumerate(lines) if text.strip() == old]
if not hits:
    sys.exit(1)
hit = min(hits, key=lambda n: abs(n + 1 - line))
indent = lines[hit][:len(lines[hit]) - len(lines[hit].lstrip())]
lines[hit] = indent + new
with open(path, "w") as source:
    source.write("\n".join(lines))
print(hit + 1)
EOF
}

# A killed mutant can print millions of errors, so long logs keep only their
# head and tail
trim_logs() {
  local log lines
  for log in "$1"/build/logs/*.log; do
    [ -f "$log" ] || continue
    lines=$(wc -l <"$log")
    if [ "$lines" -gt 2000 ]; then
      { head -n 1000 "$log"; echo "[$((lines - 1500)) lines cut]"; tail -n 500 "$log"; } >"$log.cut"
      mv "$log.cut" "$log"
    fi
  done
}

snapshot() {
  rm -rf "$WORK/src"
  mkdir -p "$WORK/src"
  git ls-files -z --cached --others --exclude-standard | while IFS= read -r -d '' path; do
    [ -e "$path" ] && printf '%s\0' "$path"
  done | xargs -0 cp --parents -t "$WORK/src"
}

# ============================================================================
# One mutant
# ============================================================================

run_one() {
  local id=$1
  local dir=$WORK/$id
  local file line old new test start status applied

  file=$(field "$id" 3)
  line=$(field "$id" 4)
  old=$(field "$id" 6)
  new=$(field "$id" 7)
  test=$(field "$id" 8)
  start=$SECONDS
  rm -rf "$dir"
  cp -a "$WORK/src" "$dir"

  if [ -z "$file" ]; then
    status="no such row"
  elif [ -e "$WORK/base-$test.failed" ]; then
    status="error: $test fails unmutated"
  elif ! applied=$(apply "$dir/$file" "$line" "$old" "$new"); then
    status="gone"
  else
    read -r list top < <(bench "$test")
    if ! (cd "$dir" && $VL_LINT -f "$list" --top-module "$top") >"$dir/build.log" 2>&1; then
      status="does not build"
    else
      # A wall-clock time-out is no kill, unlike the testbench watchdog
      CHECK_TIMEOUT=$LIMIT timeout $((LIMIT + 60)) \
        make --no-print-directory -C "$dir" "$test" >"$dir/test.log" 2>&1
      if grep -q "^PASS $test " "$dir/test.log"; then
        status="survived"
      elif grep -q "(exit 124," "$dir/test.log"; then
        status="error: time-out"
      elif grep -q "^FAIL $test " "$dir/test.log"; then
        status="killed"
      else
        status="error: no test result"
      fi
      trim_logs "$dir"
    fi
  fi

  printf '%s\t%s\t%s\t%s\n' "$id" "$status" "$((SECONDS - start))" "${applied:-}" >"$WORK/$id.result"
  echo "mutant $id on $file:${applied:-$line}: $status"

  # A survivor passes only with a proof of equivalence or a waiver
  case $status in
    killed) return 0 ;;
    survived) [[ $(field "$id" 9) =~ ^(equivalent|waived): ]] ;;
    *) return 1 ;;
  esac
}

if [ "${1:-}" = one ]; then
  run_one "$2"
  exit
fi

if [ "${1:-}" = apply ]; then
  apply "$3" "$(field "$2" 4)" "$(field "$2" 6)" "$(field "$2" 7)"
  exit
fi

# ============================================================================
# Every mutant
# ============================================================================

[ -f "$TABLE" ] || { echo "no mutant table at $TABLE"; exit 1; }
mkdir -p "$WORK"
start=$SECONDS

if [ $# -gt 0 ]; then
  ids="$*"
else
  ids=$(rows | awk -F'\t' -v tests=" $TESTS " 'index(tests, " " $8 " ") { print $1 }')
fi

# Unmutated copy first, so a failing test is never taken for a kill
snapshot
rm -f "$WORK"/base-*.failed
for test in $(for id in $ids; do field "$id" 8; done | sort -u); do
  rm -rf "$WORK/base"
  cp -a "$WORK/src" "$WORK/base"
  if ! make --no-print-directory -C "$WORK/base" "$test" >"$WORK/base-$test.log" 2>&1; then
    touch "$WORK/base-$test.failed"
    echo "unmutated $test fails, its mutants cannot be judged"
  fi
done

printf '%s\n' $ids | xargs -P "$JOBS" -I{} scripts/check.sh mutant-{} scripts/mutants/run.sh one {} >/dev/null
failed=$?

# ============================================================================
# Results
# ============================================================================

killed=0
survived=0
noted=0
other=0
printf '%-4s %-10s %-8s %-16s %-6s %s\n' id unit class test time result
for id in $ids; do
  IFS=$'\t' read -r _ status seconds _ <"$WORK/$id.result"
  note=$(field "$id" 9)
  case $status in
    killed) killed=$((killed + 1)) ;;
    survived)
      survived=$((survived + 1))
      [ "$note" = "-" ] || { noted=$((noted + 1)); status="survived, ${note%%:*}"; } ;;
    *) other=$((other + 1)) ;;
  esac
  printf '%-4s %-10s %-8s %-16s %5ss %s\n' "$id" "$(field "$id" 2)" "$(field "$id" 5)" \
    "$(field "$id" 8)" "$seconds" "$status"
done
waivers=$(rows | awk -F'\t' '$9 ~ /^waived:/' | wc -l)
if [ "$waivers" -gt 2 ]; then
  echo "$waivers rows are waived, more than the two allowed"
  failed=1
fi
echo "mutants: $killed killed, $survived survived ($noted proved equivalent or waived), $other without a verdict, in $((SECONDS - start)) s"
[ "$failed" -eq 0 ]
