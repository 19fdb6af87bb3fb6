#!/usr/bin/env bash
# ============================================================================
# eqv_lbist.sh : logic BIST mutant against the RTL
# ============================================================================
# Usage: eqv_lbist.sh ID TASK. Clock controller and stream port rows run a
# task of dv/mutants/cist_lbist_top_eqv.sby (pdr, pdr_small or bmc) on the
# whole subsystem, because the outputs of those units differ right after
# reset and only the ports show whether that is ever seen.
set -eu
cd "$(dirname "$0")/../.."

id=$1
task=${2:-pdr}
work=build/mutants/$id-eqv
file=$(grep -v '^#' dv/mutants/mutants.tsv | awk -F'\t' -v id="$id" '$1 == id { print $3 }')

rm -rf "$work/src"
mkdir -p "$work/src"

# ----------------------------------------------------------------------------
# Clock controller and stream port rows
# ----------------------------------------------------------------------------
case $file in
  rtl/lbist/cist_lbist_occ.sv | rtl/lbist/cist_lbist_stream.sv) ;;
  *)
    echo "$id: not a row of the logic BIST clock controller or stream port"
    exit 1
    ;;
esac

unit=$(basename "$file" .sv)
copy=$work/src/cist_lbist_unit_mutant.sv
top=$work/src/cist_lbist_top_mutant.sv

cp "$file" "$copy"
applied=$(scripts/mutants/run.sh apply "$id" "$copy")
sed -E -i "s/\\b$unit\\b/${unit}_mutant/g" "$copy"
echo "$id applied on $file:$applied"

# The top copy differs from the RTL top only in its name and the mutated unit
cp rtl/lbist/cist_lbist_top.sv "$top"
sed -E -i "s/\\bcist_lbist_top\\b/cist_lbist_top_mutant/g; s/\\b$unit\\b/${unit}_mutant/g" "$top"
if ! grep -q "^ *${unit}_mutant\\b" "$top"; then
  echo "$id: no instance of $unit in the top copy"
  exit 1
fi

EQV_MUTANT=$work/src sby -f -d "$work/$task" dv/mutants/cist_lbist_top_eqv.sby "$task"
