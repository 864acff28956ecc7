#!/usr/bin/env bash
# Long random soak on seeds that CI does not run
set -u
cd "$(dirname "$0")/../.."

SEEDS=${SOAK_SEEDS:-20}
BUILD=${SOAK_BUILD:-build/soak}
CASES=$BUILD/cases
rm -rf "$CASES"
mkdir -p "$CASES"

# Write one case per generator and seed from the committed case, with its seed line replaced
vary() {
  local base=$1 name=$2 seed=$3 extra=$4
  sed -e "s/^seed .*/seed $seed/" -e "/^random /s/\$/$extra/" "dv/tests/cases/$base.cmd" > "$CASES/${name}_s$seed.cmd"
}

echo "soak: writing $SEEDS seeds of each generator"
arrival_seeds=()
for ((i = 1; i <= SEEDS; i++)); do
  vary random_mix random_mix $((5100 + i)) ""
  vary random_stress random_stress $((5200 + i)) ""
  vary random_errors random_errors $((5300 + i)) " forks=25"
  arrival_seeds+=($((5400 + i)))
done
python3 dv/scripts/spill_mix_cases.py --out "$CASES" --arrival-seeds "${arrival_seeds[@]}" > /dev/null || {
  echo "soak: FAIL, the spill mix generator failed"; exit 1; }

# Run them on every core, each result printed as it ends
COVERAGE=0 TOP_BUILD=$BUILD/top JOBS=${JOBS:-$(nproc)} bash dv/scripts/run_top.sh "$CASES"/*.cmd | tee "$BUILD/run.log"
status=${PIPESTATUS[0]}

# Sum seeds, completed commands and failures per generator
echo "soak: generator, seeds, commands completed, failures"
for generator in random_mix random_stress random_errors spill_mix_arrivals; do
  runs=0 completed=0 failed=0
  for file in "$CASES/${generator}"_s*.cmd; do
    name=$(basename "$file" .cmd)
    runs=$((runs + 1))
    count=$(awk '$1 == "completions" { print $2 }' "$BUILD/top/run/$name/summary.txt" 2>/dev/null)
    completed=$((completed + ${count:-0}))
    grep -q "^PASS  $name " "$BUILD/run.log" || failed=$((failed + 1))
  done
  echo "soak: $generator $runs $completed $failed"
done
[ "$status" = 0 ] && echo "soak: PASS" || echo "soak: FAIL"
exit "$status"
