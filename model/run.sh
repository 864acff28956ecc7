#!/usr/bin/env bash
# Protocol model runs
set -u
cd "$(dirname "$0")/.."

BUILD=build/model
LIMIT=${LIMIT:-300}
MODELS="page_share bt_cache"
BROKEN_RULES="page_share:KEEP_COMMITTED_COW
page_share:DRAINING_ABORT_KEEPS_PAGES
bt_cache:HOLD_WALKED_WRITEBACKS
bt_cache:FREE_WAITS_FOR_WRITEBACKS
bt_cache:WRITE_AROUND
bt_cache:KEEP_FAILED_WRITEBACKS"

mode=fixed
if [ "${1:-}" = broken ] || [ "${BROKEN:-0}" = 1 ]; then
  mode=broken
fi

if ! command -v rumur > /dev/null; then
  echo "FAIL model: rumur is not installed (apt-get install rumur)"
  exit 1
fi
mkdir -p "$BUILD"

# Generate and compile one verifier
build() {
  local source=$1 name=$2
  rumur --quiet --output "$BUILD/$name.c" "$source" &&
    cc -O2 -mcx16 -o "$BUILD/$name" "$BUILD/$name.c" -lpthread
}

# Run one verifier under the time limit, leaving its log beside it
run() {
  timeout "$LIMIT" "$BUILD/$1" > "$BUILD/$1.log" 2>&1
}

# Pick the state count and the first error out of a log
summary() {
  local log=$1
  grep -E '^[[:space:]]+[0-9]+ states' "$log" | tail -1 | sed -e 's/^[[:space:]]*//' -e 's/\.$//'
}

first_error() {
  grep -A2 'error trace for the error' "$1" | sed -n 3p | sed 's/^[[:space:]]*//'
}

status=0

if [ "$mode" = fixed ]; then
  for model in $MODELS; do
    echo "model: building $model"
    if ! build "model/$model.m" "$model"; then
      echo "FAIL $model: build failed"
      status=1
      continue
    fi
    echo "model: running $model (limit ${LIMIT}s)"
    run "$model"
    rc=$?
    if [ $rc -eq 124 ]; then
      echo "FAIL $model: no result within ${LIMIT}s"
      status=1
    elif [ $rc -ne 0 ] || ! grep -q 'No error found' "$BUILD/$model.log"; then
      echo "FAIL $model: $(first_error "$BUILD/$model.log") (see $BUILD/$model.log)"
      grep 'not hit' "$BUILD/$model.log"
      status=1
    else
      echo "PASS $model: $(summary "$BUILD/$model.log")"
    fi
  done
else
  for entry in $BROKEN_RULES; do
    model=${entry%%:*}
    rule=${entry#*:}
    name="$model-$rule"
    echo "model: building $model with $rule false"
    if ! grep -q "^  $rule: true;" "model/$model.m"; then
      echo "FAIL $name: constant $rule not found in model/$model.m"
      status=1
      continue
    fi
    sed "s/^  $rule: true;/  $rule: false;/" "model/$model.m" > "$BUILD/$name.m"
    if ! build "$BUILD/$name.m" "$name"; then
      echo "FAIL $name: build failed"
      status=1
      continue
    fi
    echo "model: running $name (limit ${LIMIT}s)"
    run "$name"
    rc=$?
    error=$(first_error "$BUILD/$name.log")
    if [ $rc -eq 124 ]; then
      echo "FAIL $name: no result within ${LIMIT}s"
      status=1
    elif [ -z "$error" ]; then
      echo "FAIL $name: the rejected rule gave no counterexample"
      status=1
    else
      echo "PASS $name: counterexample \"$error\" after $(summary "$BUILD/$name.log"), trace in $BUILD/$name.log"
    fi
  done
fi

if [ $status -eq 0 ]; then
  echo "model: PASS"
else
  echo "model: FAIL"
fi
exit $status
