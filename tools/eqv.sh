#!/usr/bin/env bash
# ============================================================================
# eqv.sh : eqcheck proof of a unit netlist against its RTL
# ============================================================================
# Usage: tools/eqv.sh unit=NAME netlist=FILE work=DIR file_list=FILE
#                     libs='LIB..' macro_libs='LIB..' clocks='PORT..'
#                     [params='NAME=VALUE..'] [stages=DIR] [budget=SECONDS]
#                     [threads=N]
set -eu -o pipefail

declare -A setting=([params]= [macro_libs]= [stages]= [budget]=3600 [threads]=1)
for word in "$@"; do
  key=${word%%=*}
  case $key in
    unit | netlist | work | file_list | libs | macro_libs | clocks | params | stages | budget | threads)
      setting[$key]=${word#*=} ;;
    *)
      echo "eqv.sh: unknown setting '$word'" >&2
      exit 4 ;;
  esac
done
for key in unit netlist work file_list libs clocks; do
  if [[ -z ${setting[$key]:-} ]]; then
    echo "eqv.sh: setting '$key' is empty" >&2
    exit 4
  fi
done

unit=${setting[unit]}
work=${setting[work]}
if [[ ! -s ${setting[netlist]} ]]; then
  echo "$unit: no netlist at ${setting[netlist]}" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Inputs, one folder below the job
# ----------------------------------------------------------------------------

rm -rf "$work"
mkdir -p "$work/in" "$work/out"

# Reference at the unit's parameters. The macros come from their Liberty
# files, so that both designs hold them as the same pin-level boxes.
commands=()
if [[ -n ${setting[macro_libs]} ]]; then
  commands+=("read_liberty ${setting[macro_libs]}")
fi
commands+=("read_rtl -top $unit")
for param in ${setting[params]}; do
  commands+=("read_rtl -parameter $param")
done
files=$(awk '$1 == "-f" { while ((getline line < $2) > 0) print line; next } { print }' \
  "${setting[file_list]}" | sed 's/#.*//; s,//.*,,' | xargs)
commands+=("read_rtl {$files}" "write_reference -findings $work/in/ref.found $work/in/ref.v")
if ! gatesyn -e "${commands[@]}" >"$work/out/ref.log" 2>&1; then
  tail -n 20 "$work/out/ref.log" >&2
  echo "$unit: the reference could not be written" >&2
  exit 4
fi

# Copies, not links, because eqcheck refuses a path through a symbolic link
cp -L "${setting[netlist]}" "$work/in/net.v"
hints=
if [[ -n ${setting[stages]} && -d ${setting[stages]} ]]; then
  cp -rL "${setting[stages]}" "$work/in/stages"
  hints="hints: ['in/stages']"
fi

quote_list() {
  local item out=
  for item in "$@"; do
    out+="'$item', "
  done
  echo "[${out%, }]"
}

# ----------------------------------------------------------------------------
# Job
# ----------------------------------------------------------------------------

read -r -a libs <<<"${setting[libs]} ${setting[macro_libs]}"
read -r -a clocks <<<"${setting[clocks]}"

# A unit with two clocks needs the control rule off, which leaves glitches
# and crossings unchecked by this proof.
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: $unit"
  echo "verilog_design2_top: $unit"
  echo "liberty_files: $(quote_list "${libs[@]}")"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: $(quote_list "${clocks[@]}")"
  if ((${#clocks[@]} > 1)); then
    echo "control_rule: off"
  fi
  if [[ -n $hints ]]; then
    echo "$hints"
  fi
  echo "threads: ${setting[threads]}"
  echo "budget_wall_s: ${setting[budget]}"
  echo "log_file: out/check.log"
  echo "report_json: out/report.json"
  echo "trace_vcd: out/difference.vcd"
} >"$work/job.yaml"

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------

cd "$work"
start=$(date +%s)
status=0
eqcheck --config job.yaml >out/run.log 2>&1 || status=$?
seconds=$(($(date +%s) - start))

verdict=$(grep -o 'Verdict: .*' out/run.log | tail -n 1 || true)
case $status in
  0) result=EQUIVALENT ;;
  1) result="NOT EQUIVALENT" ;;
  2) result="NO ANSWER (counts as a failure)" ;;
  *) result="NOT RUN, exit $status" ;;
esac
printf '%-22s %-34s %6d s  %s\n' "$unit" "$result" "$seconds" "${verdict:-see out/run.log}" | tee out/result.txt
if ((status != 0)); then
  tail -n 15 out/run.log >&2
fi
exit "$status"
