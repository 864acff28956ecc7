#!/usr/bin/env bash
# Summary of one synthesis run
set -euo pipefail

out=$1
log=$out/synth.log

# Refuse a run that did not finish
for file in results.rpt units.rpt unit_paths.rpt macros.rpt; do
  if [[ ! -f $out/$file || ($file != macros.rpt && ! -s $out/$file) ]]; then
    echo "synth: $out/$file missing, the run did not finish"
    exit 1
  fi
done
estimate=$(grep -o 'FLOW-040\] .*' "$log" | tail -1 || true)
if [[ -z $estimate ]]; then
  echo "synth: no timing estimate in $log"
  exit 1
fi

# Print the totals
echo "synth: ${estimate#FLOW-040] }"
awk '/^(cells|registers|area|worst slack|total negative slack) / {print "synth: " $0}' "$out/results.rpt"
echo "synth: macro instances: $(wc -l < "$out/macros.rpt")"
awk '{count[$1]++} END {for (kind in count) printf "synth:   %-20s %d\n", kind, count[kind]}' "$out/macros.rpt" | sort

# Print the worst endpoint of each unit with its logic depth
echo "synth: worst endpoint of each unit (slack ps, cells on the path, start, end)"
awk '
  /^Endpoint / {end = $2; sub(/,$/, "", end); levels = 0; start = ""}
  /^Startpoint / {start = $2; sub(/,$/, "", start)}
  / -> / && !/\/CLK -> / {levels++}
  /slack \((met|violated)\)/ {printf "%s %d %s %s\n", end, levels, start, $1}
' "$out/unit_paths.rpt" > "$out/unit_levels.txt"
while read -r unit slack endpoint; do
  levels=$(awk -v e="$endpoint" '$1 == e {print $2 " " $3; exit}' "$out/unit_levels.txt")
  if [[ -z $levels ]]; then
    echo "synth: no path found for $endpoint in $out/unit_paths.rpt"
    exit 1
  fi
  printf "synth:   %-22s %9s  %s  %s\n" "$unit" "$slack" "$levels" "$endpoint"
done < "$out/units.rpt"

# Pass only where the estimate meets the clock
if [[ $estimate == *"is met"* ]]; then
  echo "synth: PASS"
else
  echo "synth: FAIL"
  exit 1
fi
