#!/usr/bin/env bash
# Mutant runs

set -uo pipefail
cd "$(git rev-parse --show-toplevel)"

table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.txt
work=build/mutants
jobs=${JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-1800}
top_limit=${MUTANT_TOP_TIMEOUT:-3600}
top_cases=${MUTANT_TOP_CASES:-serving_step decode_malformed decode_foreign slot_reuse several_tenants cq_flow_control random_stress random_mix fork_during_cow free_during_tree fork_beside_stream}
with_top=0
ids=()
for arg in "$@"; do
  case $arg in
    --top) with_top=1 ;;
    *) ids+=("$arg") ;;
  esac
done

# Copy the tracked files of the repository
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  git ls-files -z | tar --null --ignore-failed-read -T - -cf - 2>/dev/null | tar -xf - -C "$1"
}

# Run a test in a copy, one seed in the simulator
run_test() {
  local dir=$1 test=$2 unit=${2#test-}
  if [[ $test == test-top ]]; then
    # Run a short list of top-level cases, since every row rebuilds the engine, and build it
    # without coverage, which a planted fault does not need
    COVERAGE=0 timeout -k 10 "$top_limit" bash "$dir/dv/scripts/run_top.sh" $(printf 'dv/tests/cases/%s.cmd ' $top_cases)
  else
    timeout -k 10 "$limit" make -C "$dir" "$test-sim" "${unit}_SEEDS=1"
  fi
}

# Tell whether a run got as far as the test itself
reached_test() {
  local dir=$1 test=$2 log=${3:-$1/test.log} unit=${2#test-}
  if [[ $test == test-top ]]; then
    grep -q '^run_top: running' "$log"
  else
    grep -q -x -F -f "$work/base/first_line.$unit" "$dir/build/unit/$unit/sim4.log" 2>/dev/null
  fi
}

# Plant one mutant in its own copy, run its test and print the outcome
run_mutant() {
  local id=$1 file line unit kind fault old new test dir at where status
  IFS=$'\t' read -r _ file line unit kind fault old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  dir=$work/$id
  if grep -q -x -F "$test" "$work/base/not_run"; then
    echo "$id not_run $test $file:$line: the test does not run on the unmodified copy"
    return
  fi
  copy_tree "$dir"

  # Find the line, which may have moved since the draw, and replace it
  at=$(OLD=$old awk -v line="$line" '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == ENVIRON["OLD"] { found[++count] = NR; if (NR == line) drawn = 1 }
    END { if (drawn) print line; else if (count == 1) print found[1] }' "$dir/$file")
  where="$file:$line"
  if [[ -z $at ]]; then
    echo "$id gone $test $where: the old text is not on one line of the file"
    return
  fi
  if [[ $at != "$line" ]]; then
    where="$file:$at (drawn at line $line)"
  fi
  NEW=$new awk -v at="$at" 'NR == at { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$dir/$file" >"$dir/$file.mutant" && mv "$dir/$file.mutant" "$dir/$file"

  run_test "$dir" "$test" >"$dir/test.log" 2>&1
  case $? in
    124) status=timeout ;;
    0) status=survived ;;
    *) status=killed ;;
  esac
  if [[ $status != timeout ]] && ! reached_test "$dir" "$test"; then
    status=not_built
  fi
  echo "$id $status $test $where $kind $fault"
}
export -f copy_tree run_test reached_test run_mutant
export table work limit

# Select rows: given IDs, else unit-testbench rows, plus top-level rows on request
mkdir -p "$work"
copy_tree "$work/base"
units=$(cat "$work"/base/dv/unit/*/unit.mk | awk '$1 == "UNITS" { print "test-" $3 }')
selected=$(awk -F'\t' -v with_top="$with_top" -v units="$units" -v wanted="${ids[*]:-}" '
  BEGIN {
    split(units, list, "\n")
    for (i in list) known[list[i]] = 1
    split(wanted, list, " ")
    for (i in list) asked[list[i]] = 1
  }
  $1 ~ /^M[0-9]+$/ {
    if (wanted != "" ? ($1 in asked) : (($9 in known) || (with_top && $9 == "test-top"))) print $1 "\t" $9
  }' "$table")
if [[ -z $selected ]]; then
  echo "mutants: no rows selected"
  exit 1
fi
echo "mutants: $(wc -l <<<"$selected") rows selected, $jobs jobs"

# Run one test on the unmodified copy and note whether it reaches the testbench
base_test() {
  local test=$1 log=$work/base/$1.log
  echo "mutants: $test on the unmodified copy"
  if ! run_test "$work/base" "$test" >"$log" 2>&1; then
    tail -20 "$log"
    echo "mutants: FAIL, $test fails without a mutant"
    return 1
  fi
  if [[ $test != test-top ]]; then
    # Keep the first line the testbench printed, skipping any file:line diagnostics before it
    grep -v -m1 -E '^[^ ]+:[0-9]+:' "$work/base/build/unit/${test#test-}/sim4.log" >"$work/base/first_line.${test#test-}"
  fi
  if ! reached_test "$work/base" "$test" "$log"; then
    echo "mutants: $test does not get as far as running on the unmodified copy"
    echo "$test" >>"$work/base/not_run"
  fi
}
export -f base_test
export top_limit top_cases

# Start the equivalence proofs at once, because each takes longer than any test
proofs=()
for id in $(cut -f1 <<<"$selected"); do
  if [[ -d dv/mutants/equiv/$id ]]; then
    (bash dv/mutants/prove.sh "$id" >"$work/prove_$id.log" 2>&1; echo $? >"$work/prove_$id.rc") &
    proofs+=($!)
  fi
done

# Check that every test passes on the unmodified copy first, in parallel
touch "$work/base/not_run"
if ! cut -f2 <<<"$selected" | sort -u | xargs -P "$jobs" -I{} bash -c 'base_test "$1"' _ {}; then
  echo "mutants: FAIL, a test fails without a mutant"
  exit 1
fi

# Run the mutants in parallel
results=$work/results.txt
cut -f1 <<<"$selected" | xargs -P "$jobs" -I{} bash -c 'run_mutant "$1"' _ {} | tee "$results.unsorted"
sort "$results.unsorted" >"$results"

# Judge the results against the waivers, once the proofs are done
if ((${#proofs[@]} > 0)); then
  wait "${proofs[@]}"
fi
waived=$(grep -v '^#' "$waivers" 2>/dev/null | awk 'NF > 1 { print $1 }')
if (($(wc -w <<<"$waived") > 2)); then
  echo "mutants: FAIL, more than two waivers in $waivers"
  exit 1
fi
# Print the reason given for a row in a list file
reason() {
  awk -v id="$2" '$1 == id { $1 = ""; print substr($0, 2) }' "$1"
}

failed=0
proved=0
open=0
while read -r id status _; do
  if [[ $status != killed ]]; then
    if grep -q -x -F "$id" <<<"$waived"; then
      echo "mutants: $id $status is waived: $(reason "$waivers" "$id")"
    elif [[ $status == survived ]] && grep -q "^$id " dv/mutants/known_survivors.txt 2>/dev/null; then
      echo "mutants: $id survived, a known issue with no catching test yet: $(reason dv/mutants/known_survivors.txt "$id")"
      open=$((open + 1))
    elif [[ $status == survived && -d dv/mutants/equiv/$id && $(cat "$work/prove_$id.rc" 2>/dev/null) == 0 ]]; then
      echo "mutants: $id survived and is proved equivalent"
      proved=$((proved + 1))
    else
      failed=$((failed + 1))
    fi
  fi
done <"$results"
for status in killed survived not_built not_run timeout gone; do
  printf 'mutants: %s %d\n' "$status" "$(awk -v s="$status" '$2 == s' "$results" | wc -l)"
done
echo "mutants: proved equivalent $proved"
echo "mutants: known survivors $open"
if ((failed > 0)); then
  echo "mutants: FAIL, $failed mutants not killed and not waived"
  exit 1
fi
echo "mutants: PASS"
