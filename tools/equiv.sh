#!/usr/bin/env bash
# Equivalence of one netlist to the RTL
set -euo pipefail

top=$1
file_list=$2
netlist=$3
stages=$4
work=$5
defines=${6:-}
threads=${7:-2}
parameters=${8:-}

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  libs+=("$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | sort | head -1)")
done

# Split the file list into sources and the macros that stay boxes
sources=()
macros=()
while read -r line; do
  line=${line%%//*}
  line=$(echo "$line" | xargs)
  [[ -z $line || $line == +* ]] && continue
  if [[ $line == rtl/macros/* ]]; then
    macros+=("$(basename "${line%.sv}")")
  else
    sources+=("$line")
  fi
done < "$file_list"
for macro in $(printf '%s\n' "${macros[@]}" | sort -u); do
  libs+=("$lib_dir/$macro.lib")
done
define_args=()
for define in $defines; do
  define_args+=(-D "$define")
done
for parameter in $parameters; do
  define_args+=(-G "$parameter")
done

# Keep the inputs one folder below the real working folder
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

echo "equiv: $top, writing the reference"
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
TMPDIR=/tmp gatesyn ref --top "$top" "${lib_args[@]}" -I rtl/include --ignore-assertions \
  "${define_args[@]}" -o "$work/in/ref.v" --findings "$work/findings.txt" "${sources[@]}" \
  > "$work/ref.log" 2>&1 || { tail -20 "$work/ref.log"; echo "equiv: $top: FAIL (reference)"; exit 1; }

# Let an x of the reference take any value only where the findings call for it
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/findings.txt"; then
  golden_x=dont_care
  grep -E '^(x|undriven|full_case|parallel_case) ' "$work/findings.txt" | sed 's/^/equiv: finding /'
fi

quoted=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: $threads
budget_wall_s: 3600
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

echo "equiv: $top, proving $(basename "$netlist") (golden_x $golden_x)"
status=0
(cd "$work" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
tail -5 "$work/run.log"
if [[ $status -eq 0 ]]; then
  echo "equiv: $top: PASS"
else
  echo "equiv: $top: FAIL (exit $status)"
  exit 1
fi
