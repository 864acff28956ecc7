#!/usr/bin/env bash
# Mutant line draw

set -euo pipefail
cd "$(git rev-parse --show-toplevel)"

count=${1:-30}
shift || true
files=("$@")
((${#files[@]} > 0)) || files=(rtl/core rtl/common rtl/fp)
table=dv/mutants/table.tsv
operators=(equal not_equal compare logic step constant invert condition reset index)

# Seed the shuffle so that a draw from the same tree is the same draw
random_source() {
  openssl enc -aes-256-ctr -pass pass:yarram-mutants -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# List candidate lines of the committed RTL, or of the given files, as file, line, kind, reset
# flag and text
candidates() {
  local file
  for file in $(git ls-tree -r --name-only HEAD -- "${files[@]}" | grep '\.sv$'); do
    git show "HEAD:$file" | awk -v file="$file" -f dv/mutants/classify.awk
  done
}

# Pick the smallest unit testbench that compiles the file, else the top-level test
test_for() {
  local best=top best_size=1000000 unit size
  for unit in $(git ls-tree -r --name-only HEAD dv/unit | grep '/unit\.mk$' | cut -d/ -f3); do
    git show "HEAD:dv/unit/$unit/tb.f" 2>/dev/null | grep -q -x -F "$1" || continue
    size=$(git show "HEAD:dv/unit/$unit/tb.f" | grep -c '^rtl/\(core\|common\|fp\)/')
    if ((size < best_size)); then
      best=$unit
      best_size=$size
    fi
  done
  echo "test-$best"
}

# Start the table once
if [[ ! -f $table ]]; then
  {
    echo "# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.sh plants in a"
    echo "# copy of the repository to show that the named test catches it. The design never holds them."
    printf 'id\tfile\tline\tunit\tkind\tfault\told\tnew\ttest\n'
  } >"$table"
fi

next_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
echo "draw: $(grep -c '^M[0-9]' "$table" || true) rows in the table, adding $count"
((count > 0)) || exit 0
drawn=$(mktemp)
trap 'rm -f "$drawn"' EXIT

# Draw from lines not yet in the table, so that the whole table is half control and half data
have_control=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ && $5 == "control"' "$table" | wc -l)
have_rows=$(grep -c '^M[0-9]' "$table" || true)
want_control=$(((have_rows + count + 1) / 2 - have_control))
((want_control >= 0)) || want_control=0
((want_control <= count)) || want_control=$count
want_data=$((count - want_control))
while IFS=$'\t' read -r file line kind reset text; do
  if grep -q -P "^M\\d+\\t\\Q$file\\E\\t$line\\t" "$table"; then
    continue
  fi
  if [[ $kind == control ]] && ((want_control == 0)); then
    continue
  fi
  if [[ $kind == data ]] && ((want_data == 0)); then
    continue
  fi

  # Try the operators in turn from the rotation point and keep the first that applies
  fault=$(TEXT=$text RESET=$reset START=$((next_id % ${#operators[@]})) PARITY=$(((next_id + 1) % 2)) \
    perl dv/mutants/fault.pl "${operators[@]}")
  if [[ -z $fault ]]; then
    continue
  fi

  next_id=$((next_id + 1))
  id=$(printf 'M%02d' "$next_id")
  module=$(basename "$file" .sv)
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$module" "$kind" \
    "${fault%%$'\t'*}" "$text" "${fault#*$'\t'}" >>"$drawn"
  if [[ $kind == control ]]; then
    want_control=$((want_control - 1))
  else
    want_data=$((want_data - 1))
  fi
  echo "draw: $id $kind ${fault%%$'\t'*} at $file:$line"
  if ((want_control + want_data == 0)); then
    break
  fi
done < <(candidates | shuf --random-source=<(random_source))

# Add the tests last so that each file is looked up once
declare -A tests
while IFS=$'\t' read -r id file rest; do
  [[ -n ${tests[$file]:-} ]] || tests[$file]=$(test_for "$file")
  printf '%s\t%s\t%s\t%s\n' "$id" "$file" "$rest" "${tests[$file]}" >>"$table"
done <"$drawn"
echo "draw: $(grep -c '^M[0-9]' "$table") rows in $table"
