#!/usr/bin/env bash
# Top-level test runner
set -u
cd "$(dirname "$0")/../.."

BUILD=${TOP_BUILD:-build/dv/top}
ENGINE_F=${ENGINE_F:-rtl/yr_engine.f}
ENGINE_BUILDER=${ENGINE_BUILDER:-verilator}
CASES_DIR=dv/tests/cases
KNOWN=dv/tests/known_issues.txt
JOBS=${JOBS:-$(nproc)}
COVERAGE=${COVERAGE:-1}
CXXFLAGS="-std=c++17 -O2 -Wall -Idv/top -Isw"
HARNESS_CPP="dv/top/testbench.cpp dv/top/memory.cpp dv/top/lite_driver.cpp dv/top/ref_model.cpp
  dv/top/command_file.cpp dv/top/descriptor.cpp dv/top/operands.cpp dv/top/setup.cpp dv/top/random_case.cpp
  dv/top/error_checks.cpp dv/top/testbench_sched.cpp dv/top/service.cpp dv/top/testbench_port.cpp
  dv/top/tenant_counters.cpp dv/top/testbench_limits.cpp"
mkdir -p "$BUILD/run"

if [ $# -gt 0 ]; then
  cases=("$@")
else
  cases=("$CASES_DIR"/*.cmd)
fi

# Start the longest cases first, so that the run does not end on one of them
if [ -f "$CASES_DIR/../long_cases.txt" ]; then
  mapfile -t cases < <(printf '%s\n' "${cases[@]}" | awk '
    NR == FNR { if ($1 !~ /^#/ && NF) rank[$1] = NR; next }
    { name = $0; sub(/.*\//, "", name); sub(/\.cmd$/, "", name); print (name in rank ? rank[name] : 100000) "\t" FNR "\t" $0 }' \
    "$CASES_DIR/../long_cases.txt" - | sort -n -k1,1 -k2,2 | cut -f3-)
fi

# Run the unspilled twin of every spilled case as well, started ahead of the case, which waits
# for it at scoring
TWINS=$CASES_DIR/../twins.txt
declare -A twin_of
if [ -f "$TWINS" ]; then
  while read -r name twin _; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    twin_of[$name]=$twin
  done < "$TWINS"
fi
declare -A listed
for file in "${cases[@]}"; do
  listed[$(basename "$file" .cmd)]=1
done
ordered=()
declare -A placed
for file in "${cases[@]}"; do
  name=$(basename "$file" .cmd)
  [ -n "${placed[$name]:-}" ] && continue
  twin=${twin_of[$name]:-}
  if [ -n "$twin" ] && [ -z "${placed[$twin]:-}" ]; then
    [ -z "${listed[$twin]:-}" ] && echo "run_top: adding $twin, the unspilled twin of $name"
    ordered+=("$CASES_DIR/$twin.cmd")
    placed[$twin]=1
  fi
  ordered+=("$file")
  placed[$name]=1
done
cases=("${ordered[@]}")
RUN_STAMP="$$.$(date +%s%N)"
export RUN_STAMP TWINS

status=0
declare -A known
if [ -f "$KNOWN" ]; then
  while read -r name reason; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    known[$name]="$reason"
  done < "$KNOWN"
fi

# Report one result, turning a listed failure into XFAIL
report() {
  local name=$1 result=$2 detail=$3 took=${4:+ (${4} s)}
  if [ "$result" = PASS ]; then
    if [ -n "${known[$name]:-}" ]; then
      echo "XPASS $name$took (listed as a known issue: ${known[$name]})"
    else
      echo "PASS  $name$took${detail:+: $detail}"
    fi
  elif [ -n "${known[$name]:-}" ]; then
    echo "XFAIL $name$took: $detail (known issue: ${known[$name]})"
  else
    echo "FAIL  $name$took: $detail"
    status=1
  fi
}

# Build and run the stand-alone checks of the harness pieces, one result line each
stand_alone_checks() {
  if g++ $CXXFLAGS -o "$BUILD/memory_selftest" dv/top/memory_selftest.cpp dv/top/memory.cpp \
       > "$BUILD/selftest_build.log" 2>&1 &&
     g++ $CXXFLAGS -o "$BUILD/ref_model" dv/top/ref_main.cpp $HARNESS_CPP >> "$BUILD/selftest_build.log" 2>&1; then
    if "$BUILD/memory_selftest" > "$BUILD/memory_selftest.log" 2>&1; then
      echo "memory_selftest PASS"
    else
      echo "memory_selftest FAIL see $BUILD/memory_selftest.log"
    fi
    if "$BUILD/ref_model" "${cases[@]}" > "$BUILD/ref_model.log" 2>&1; then
      echo "ref_model_cases PASS"
    else
      echo "ref_model_cases FAIL $(grep -m1 'FAIL' "$BUILD/ref_model.log")"
    fi
  else
    echo "memory_selftest FAIL build failed, see $BUILD/selftest_build.log"
    echo "ref_model_cases FAIL build failed"
  fi
  if python3 dv/scripts/golden.py selftest --seed 1 > "$BUILD/golden_selftest.log" 2>&1; then
    echo "golden_selftest PASS"
  else
    echo "golden_selftest FAIL see $BUILD/golden_selftest.log"
  fi
}

# Start them beside the engine build, which they do not need
echo "run_top: building and running the memory model self-test and the reference model"
rm -f "$BUILD/checks.txt"
stand_alone_checks > "$BUILD/checks.txt" 2>&1 &
checks_pid=$!

# Time a step and keep its peak memory where GNU time is installed
timed() {
  local file=$1
  shift
  if [ -x /usr/bin/time ]; then
    /usr/bin/time -f "%e s wall, %U s user, %M kB peak" -o "$file" "$@"
  else
    "$@"
  fi
}
export -f timed

# Build the simulation model of the engine once, or reuse the one named by HARNESS
built=0
export HARNESS=${HARNESS:-}
if [ -n "$HARNESS" ]; then
  built=1
elif [ -f "$ENGINE_F" ] && [ -f rtl/core/yr_engine.sv ]; then
  # Bind the cover modules only with coverage, since they reach into units that a netlist can replace
  coverage_flags=()
  cover_files=()
  if [ "$COVERAGE" = 1 ]; then
    coverage_flags=(--coverage-line --coverage-user dv/top/coverage.vlt)
    cover_files=(dv/top/cover/*.sv)
  fi
  # Bind the order checker only to the RTL, since it reads the front end's decode
  if [ "$ENGINE_F" = rtl/yr_engine.f ]; then
    cover_files+=(dv/top/yr_order_checks.sv)
  fi
  echo "run_top: building the engine with the testbench${coverage_flags[*]:+, with coverage}"

  # Compile the model's slow code, which builds the model and registers the coverage points, at
  # -O0. At -O1 the coverage points made that code take most of the build.
  if timed "$BUILD/build_time.txt" $ENGINE_BUILDER --cc --exe --build -j "$JOBS" --assert -Wno-fatal -Wno-lint -Wno-style "${coverage_flags[@]}" \
       --x-initial unique --x-assign unique -O2 -CFLAGS "-std=c++17 -I$PWD/dv/top -I$PWD/sw" \
       -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
       -Irtl/include -f "$ENGINE_F" dv/top/yr_engine_checks.sv "${cover_files[@]}" --top-module yr_engine \
       -Mdir "$BUILD/obj" -o Vharness dv/top/main.cpp $HARNESS_CPP > "$BUILD/build.log" 2>&1; then
    built=1
    HARNESS=$BUILD/obj/Vharness
    [ -f "$BUILD/build_time.txt" ] && echo "run_top: engine built, $(cat "$BUILD/build_time.txt")"
  else
    echo "run_top: engine build failed, see $BUILD/build.log"
  fi
else
  echo "run_top: $ENGINE_F or rtl/core/yr_engine.sv is missing"
fi

# Run one case and score its TREE outputs, against its twin's where it has one
run_one() {
  local file=$1 name=$2 out=$3 seed start=$SECONDS twin twin_args=()
  seed=$(awk '$1 == "seed" { print $2; exit }' "$file")
  seed=${SEED:-${seed:-1}}
  if ! timed "$out/time.txt" "$HARNESS" +case="$file" +out="$out" +seed="$seed" +verilator+seed+"$seed" \
       +verilator+rand+reset+2 +verilator+coverage+file+"$out/coverage.dat" > "$out/sim.log" 2>&1; then
    echo "$name FAIL $((SECONDS - start)) $(grep -m1 'FAIL' "$out/sim.log" || tail -1 "$out/sim.log")"
    return
  fi
  twin=$(awk -v name="$name" '$1 == name { print $2; exit }' "$TWINS" 2>/dev/null)
  if [ -n "$twin" ]; then
    # Wait for the twin started ahead of this case in the same run
    until grep -qxF "$RUN_STAMP" "$BUILD/run/$twin/finished" 2>/dev/null; do
      sleep 5
    done
    twin_args=(--twin "$BUILD/run/$twin")
  fi
  local dumps
  dumps=$(awk '$1 == "tree_dumps" { print $2 }' "$out/summary.txt")
  if ! python3 dv/scripts/golden.py score "$out" --expect "$dumps" "${twin_args[@]}" > "$out/golden.log" 2>&1; then
    echo "$name FAIL $((SECONDS - start)) $(grep -m1 'FAIL' "$out/golden.log" || tail -1 "$out/golden.log")"
    return
  fi
  echo "$name PASS $((SECONDS - start)) $(grep -m1 'elements beyond' "$out/golden.log" | sed 's/^golden: //')"
}
export -f run_one

run_case() {
  local file=$1 name out
  name=$(basename "$file" .cmd)
  out="$BUILD/run/$name"
  rm -rf "$out"
  mkdir -p "$out"
  run_one "$file" "$name" "$out"
  echo "$RUN_STAMP" > "$out/finished"
}
export -f run_case
export BUILD

if [ "$built" = 1 ]; then
  echo "run_top: running ${#cases[@]} cases on $JOBS jobs"
  # Take the seed of every case from SEED where it is set, to measure a case over several seeds
  [ -n "${SEED:-}" ] && echo "run_top: seed $SEED in place of each case's seed line"
  run_start=$SECONDS
  case_seconds=0
  while read -r name result took detail; do
    report "$name" "$result" "$detail" "$took"
    [[ $took =~ ^[0-9]+$ ]] && case_seconds=$((case_seconds + took))
  done < <(printf '%s\n' "${cases[@]}" | xargs -P "$JOBS" -I{} bash -c 'run_case "$@"' _ {})
  echo "run_top: cases took $case_seconds s in all and $((SECONDS - run_start)) s of wall time"
else
  for file in "${cases[@]}"; do
    report "$(basename "$file" .cmd)" FAIL "the engine could not be built"
  done
fi

# Report the stand-alone checks; a missing line is a failure
wait "$checks_pid"
for name in memory_selftest ref_model_cases golden_selftest; do
  line=$(grep -m1 "^$name " "$BUILD/checks.txt")
  read -r _ result detail <<< "$line"
  if [ -n "$result" ]; then
    report "$name" "$result" "$detail"
  else
    report "$name" FAIL "no result, see $BUILD/checks.txt"
  fi
done

if [ "$status" = 0 ]; then
  echo "run_top: PASS"
else
  echo "run_top: FAIL"
fi
exit "$status"
