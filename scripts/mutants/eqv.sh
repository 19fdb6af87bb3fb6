#!/usr/bin/env bash
# ============================================================================
# eqv.sh : wrapper mutant against the RTL on free clocks
# ============================================================================
# Usage: eqv.sh ID TASK, with TASK induction, cover, pdr or bmc of
# dv/mutants/cist_wrapper_eqv.sby
set -eu
cd "$(dirname "$0")/../.."

id=$1
task=${2:-induction}
work=build/mutants/$id-eqv
file=$(grep -v '^#' dv/mutants/mutants.tsv | awk -F'\t' -v id="$id" '$1 == id { print $3 }')
sources=(dv/mutants/cist_wrapper_eqv.sv rtl/wrapper/cist_wrapper.sv rtl/wrapper/cist_wrapper_tap.sv
         rtl/wrapper/cist_wrapper_cdc.sv rtl/common/cist_sync.sv rtl/common/cist_async_fifo.sv)

# Mutant copy, every module renamed so that both copies elaborate together
rm -rf "$work/mutant"
mkdir -p "$work/mutant"
applied=
for source in "${sources[@]}"; do
  copy=$work/mutant/$(basename "$source" .sv)_mutant.sv
  cp "$source" "$copy"
  if [ "$source" = "$file" ]; then
    applied=$(scripts/mutants/run.sh apply "$id" "$copy")
  fi
  sed -E -i 's/\b(cist_wrapper_eqv|cist_wrapper_cdc|cist_wrapper_tap|cist_wrapper|cist_sync|cist_async_fifo)\b/\1_mutant/g' "$copy"
done

if [ -z "$applied" ]; then
  echo "$id: no wrapper line to mutate"
  exit 1
fi
echo "$id applied on $file:$applied"

EQV_MUTANT=$work/mutant sby -f -d "$work/$task" dv/mutants/cist_wrapper_eqv.sby "$task"
