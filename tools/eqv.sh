#!/usr/bin/env bash
# ============================================================================
# eqv.sh : eqcheck proof of a unit netlist against its RTL
# ============================================================================
# Usage: tools/eqv.sh unit=NAME netlist=FILE work=DIR file_list=FILE
#                     libs='LIB..' macro_libs='LIB..' clocks='PORT..'
#                     [params='NAME=VALUE..'] [stages=DIR] [budget=SECONDS]
#                     [threads=N] [boxes='MODEL..'] [golden_x=free|dont_care]
set -eu -o pipefail

declare -A setting=([params]= [macro_libs]= [stages]= [budget]=3600 [threads]=1 [boxes]= [golden_x]=free)
for word in "$@"; do
  key=${word%%=*}
  case $key in
    unit | netlist | work | file_list | libs | macro_libs | clocks | params | stages | budget | threads | \
      boxes | golden_x)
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

# Library cells that the RTL instantiates by name can be kept as boxes too.
# Each model file holds the module of the same name, which is read only for
# its ports.
box_names=()
for model in ${setting[boxes]}; do
  box_names+=("$(basename "${model%.*}")")
  commands+=("read_rtl -blackbox ${box_names[-1]}")
done
files=$(awk '$1 == "-f" { while ((getline line < $2) > 0) print line; next } { print }' \
  "${setting[file_list]}" | sed 's/#.*//; s,//.*,,' | xargs)
files+=" ${setting[boxes]}"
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

# ----------------------------------------------------------------------------
# Boxed library cells
# ----------------------------------------------------------------------------

# eqcheck refuses a box that shadows a library cell, so each library that
# holds a boxed cell is copied without it. The synthesis stages name the cell
# too, and get the box declarations, or eqcheck leaves them out as hints.
read -r -a libs <<<"${setting[libs]} ${setting[macro_libs]}"

if ((${#box_names[@]} > 0)); then
  mkdir -p "$work/in/lib"
  for index in "${!libs[@]}"; do
    lib=${libs[$index]}
    if ! zcat -f "$lib" | grep -E "^\s*cell\s*\(\s*\"?($(IFS='|'; echo "${box_names[*]}"))\"?\s*\)" >/dev/null; then
      continue
    fi
    copy=$work/in/lib/$(basename "${lib%.gz}")
    zcat -f "$lib" | awk -v names="${box_names[*]}" '
      BEGIN { count = split(names, list, " "); for (i = 1; i <= count; i++) drop[list[i]] = 1 }
      !skip && /^[ \t]*cell[ \t]*\(/ {
        name = $0
        sub(/^[ \t]*cell[ \t]*\([ \t]*"?/, "", name)
        sub(/"?[ \t]*\).*$/, "", name)
        if (name in drop) { skip = 1; depth = 0 }
      }
      skip {
        opened = gsub(/\{/, "{"); closed = gsub(/\}/, "}")
        depth += opened - closed
        if (depth <= 0 && opened + closed > 0) skip = 0
        next
      }
      { print }' >"$copy"
    libs[$index]=in/lib/$(basename "$copy")
  done

  if [[ -n $hints ]]; then
    declarations=$(grep -v 'generated-by' "$work/in/ref.v.boxes")
    awk -F'\t' '$1 == "stage" { print $3 }' "$work/in/stages/ladder.txt" | while read -r stage; do
      printf '%s\n' "$declarations" >>"$work/in/stages/$stage"
    done
  fi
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
  echo "golden_x: ${setting[golden_x]}"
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
