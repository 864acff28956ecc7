#!/usr/bin/env bash
# Equivalence proof of a surviving mutant

set -uo pipefail
cd "$(git rev-parse --show-toplevel)"

id=$1
table=dv/mutants/table.tsv
dir=dv/mutants/equiv/$id
work=build/mutants/equiv/$id
IFS=$'\t' read -r _ file line unit _ _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z ${file:-} || ! -f $dir/prove.ys ]]; then
  echo "prove: $id has no row or no proof script"
  exit 1
fi
rm -rf "$work"
mkdir -p "$work"

# Plant the mutant in a copy of its file and rename the module
at=$(OLD=$old awk -v line="$line" '
  { text = $0; sub(/^[ \t]+/, "", text) }
  text == ENVIRON["OLD"] { found[++count] = NR; if (NR == line) drawn = 1 }
  END { if (drawn) print line; else if (count == 1) print found[1] }' "$file")
if [[ -z $at ]]; then
  echo "prove: $id old text is not on one line of $file"
  exit 1
fi
NEW=$new awk -v at="$at" -v unit="$unit" '
  NR == at { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
  $0 == "module " unit { $0 = "module " unit "_mutant" }
  { print }' "$file" >"$work/gate.sv"
if ! grep -q -x "module ${unit}_mutant" "$work/gate.sv"; then
  echo "prove: $id module $unit not found in $file"
  exit 1
fi

# Fill in the script and run it
files=$(grep -v '^+' "$dir/files.f" | tr '\n' ' ')
blackbox=$(grep '^rtl/macros/' "$dir/files.f" | xargs -r -n1 basename | sed 's/\.sv$//; s/^/--blackboxed-module /' | tr '\n' ' ')
sed -e "s|@UNIT@|$unit|g" -e "s|@BLACKBOX@|$blackbox|g" -e "s|@FILES@|$files|g" -e "s|@GOLD@|$file|g" -e "s|@GATE@|$work/gate.sv|g" \
  -e "s|@WRAP@|$dir/wrap.sv|g" -e "s|@DIR@|$dir|g" "$dir/prove.ys" >"$work/prove.ys"
echo "prove: $id, $unit line $at, log in $work/yosys.log"
if TMPDIR=/tmp yosys -q -l "$work/yosys.log" "$work/prove.ys" >/dev/null 2>&1 &&
  grep -q '^  Of those cells [0-9]* are proven and 0 are unproven\.$' "$work/yosys.log" &&
  grep -q '^  Equivalence successfully proven!$' "$work/yosys.log"; then
  echo "prove: $id is equivalent"
  exit 0
fi
grep -m3 -E 'ERROR|Unproven' "$work/yosys.log"
echo "prove: $id is not proved"
exit 1
