#!/usr/bin/env bash
# ============================================================================
# mutant_eqv.sh : prove a surviving mutant equal to the RTL
# ============================================================================
# Usage: tools/mutant_eqv.sh ID WRAPPER FILE...
# Reads FILE... from the unmutated copy build/mutants/base and the mutant copy
# build/mutants/ID that scripts/mutants/run.sh leaves, each under the same
# flat-port WRAPPER, references the first and synthesizes the second, and
# checks them from a reset of clk_i.
set -eu
id=$1
wrapper=$2
top=$(basename "$wrapper" .sv)
shift 2
cd "$(git rev-parse --show-toplevel)"

lib_dir=${FLOW_HOME:?}/platforms/asap7/lib/NLDM
libs=(asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
      asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
      asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
      asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
      asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
      fakeregfile_64x64.lib)
boxes=(--blackbox fakeregfile_64x64 --blackbox fakeregfile_128x64)
resets=${EQV_RESETS:-rst_ni sys_rst_ni}

# The job runs in its own folder with its inputs one folder below
work=build/mutants/$id-eqv
rm -rf "$work"
mkdir -p "$work/in" "$work/out"

gatesyn ref --top "$top" "${boxes[@]}" -o "$work/in/gold.v" \
  "${@/#/build/mutants/base/}" "$wrapper" >"$work/out/ref.log" 2>&1
gatesyn --top "$top" $(printf -- "--lib $lib_dir/%s " "${libs[@]}") "${boxes[@]}" \
  -o "$work/in/gate.v" "${@/#/build/mutants/$id/}" "$wrapper" >"$work/out/synth.log" 2>&1

{
  echo "input_paths:"
  echo "  - ['in/gold.v']"
  echo "  - ['in/gate.v']"
  echo "verilog_design1_top: $top"
  echo "verilog_design2_top: $top"
  echo "liberty_files: [$(printf "'$lib_dir/%s', " "${libs[@]}" | sed 's/, $//')]"
  echo "coarse_cells: true"
  echo "mode: reset"
  echo "clock: [clk_i]"
  echo "reset: {$(for r in $resets; do printf '%s: 0, ' "$r"; done | sed 's/, $//')}"
  echo "reset_cycles: 2"
  echo "budget_wall_s: 1200"
  echo "log_file: out/check.log"
  echo "trace_vcd: out/difference.vcd"
} >"$work/job.yaml"

cd "$work"
eqcheck --config job.yaml >out/run.log 2>&1 && status=0 || status=$?
grep "Verdict" out/run.log
exit "$status"
