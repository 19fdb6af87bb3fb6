#!/usr/bin/env bash
# ============================================================================
# eqv_lbist.sh : logic BIST register file mutant against the RTL
# ============================================================================
# Usage: eqv_lbist.sh ID TASK, with TASK pdr or bmc of
# dv/mutants/cist_lbist_regfile_eqv.sby
set -eu
cd "$(dirname "$0")/../.."

id=$1
task=${2:-pdr}
work=build/mutants/$id-eqv
file=$(grep -v '^#' dv/mutants/mutants.tsv | awk -F'\t' -v id="$id" '$1 == id { print $3 }')

if [ "$file" != rtl/lbist/cist_lbist_regfile.sv ]; then
  echo "$id: not a row of the logic BIST register file"
  exit 1
fi

# Mutant copy under its own module name, so both copies elaborate together
rm -rf "$work/src"
mkdir -p "$work/src"
copy=$work/src/cist_lbist_regfile_mutant.sv
cp "$file" "$copy"
applied=$(scripts/mutants/run.sh apply "$id" "$copy")
sed -E -i 's/\bcist_lbist_regfile\b/cist_lbist_regfile_mutant/' "$copy"
echo "$id applied on $file:$applied"

EQV_MUTANT=$work/src sby -f -d "$work/$task" dv/mutants/cist_lbist_regfile_eqv.sby "$task"
