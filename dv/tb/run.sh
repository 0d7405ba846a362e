#!/usr/bin/env bash
# Build and run the subsystem testbench

set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
BUILD=${BUILD:-large}
TEST=${TEST:-all}
SEED=${SEED:-1}
OUT=${OUT:-build/tb}
JOBS=${JOBS:-$(nproc 2>/dev/null || echo 2)}
TIMEOUT=${BAL_TB_TIMEOUT:-3600}
ARGS=${BAL_TB_ARGS:-}

# Instrument for line, branch and cover property coverage with COVERAGE=1.
# The check node and variable node lines are counted in their unit benches
# instead, because their counters cost this bench most of its overhead.
COVERAGE=${COVERAGE:-}
COVER_OPTS=""
if [ "$COVERAGE" = 1 ]; then
  COVER_OPTS="--coverage-line --coverage-user $ROOT/dv/verilator/bal_coverage.vlt $ROOT/dv/verilator/bal_coverage_split.vlt"
fi

# The generated C++ is large, so it is compiled at -O1 to keep build time reasonable
OPT="OPT_FAST=${BAL_TB_OPT:--O1} OPT_SLOW=-O0 OPT_GLOBAL=-O1"

ALL_TESTS=$(sed -e 's/#.*//' "$ROOT/dv/tb/tests.txt")

for arg in "$@"; do
  case $arg in
    BUILD=*) BUILD=${arg#BUILD=} ;;
    TEST=*) TEST=${arg#TEST=} ;;
    SEED=*) SEED=${arg#SEED=} ;;
    OUT=*) OUT=${arg#OUT=} ;;
    JOBS=*) JOBS=${arg#JOBS=} ;;
    *) echo "run.sh: unknown argument $arg" >&2; exit 2 ;;
  esac
done

case $BUILD in
  large) DEFINES="" ;;
  small) DEFINES="-DBAL_TB_SMALL" ;;
  *) echo "run.sh: BUILD must be large or small" >&2; exit 2 ;;
esac

if [ "$TEST" = all ]; then
  TESTS=$ALL_TESTS
else
  TESTS=$(echo "$TEST" | tr ',' ' ')
fi

case $OUT in
  /*) ;;
  *) OUT=$ROOT/$OUT ;;
esac
WORK=$OUT/$BUILD
mkdir -p "$WORK"
COVERAGE_DIR=${COVERAGE_DIR:-$WORK/coverage}
if [ "$COVERAGE" = 1 ]; then
  mkdir -p "$COVERAGE_DIR"
  COVERAGE_DIR=$(cd "$COVERAGE_DIR" && pwd)
fi

# Collect sources from the file lists, or packages first when there are none
if [ ! -f "$ROOT/rtl/top/bal_top.sv" ]; then
  echo "run.sh: rtl/top/bal_top.sv does not exist, nothing to test"
  echo "0 passed, 1 failed"
  exit 1
fi
if [ -f "$ROOT/rtl/bal.f" ]; then
  RTL=$(cd "$ROOT" && sed -e 's/#.*//' rtl/bal.f $([ -f rtl/bal_check.f ] && echo rtl/bal_check.f) |
    awk 'NF { print ($1 ~ /^\// ? $1 : "'"$ROOT"'/" $1) }')
else
  RTL=$(find "$ROOT/rtl/pkg" -name '*.sv' | sort)
  RTL="$RTL $(find "$ROOT/rtl" -name '*_pkg.sv' -not -path '*/rtl/pkg/*' | sort)"
  RTL="$RTL $(find "$ROOT/rtl" -name '*.sv' -not -name '*_pkg.sv' | sort)"
fi
TB="$ROOT/dv/tb/bal_tb_pkg.sv $ROOT/dv/tb/bal_tb_axil.sv $ROOT/dv/tb/bal_tb_env.sv $ROOT/dv/tb/bal_tb_tests.sv
$ROOT/dv/tb/bal_tb_recover.sv $ROOT/dv/tb/bal_tb_axi_mem.sv $ROOT/dv/tb/bal_tb_flash.sv $ROOT/dv/tb/bal_tb.sv"
CSRC="$ROOT/dv/tb/bal_tb_dpi.c $ROOT/dv/tb/bal_tb_recover_dpi.c $(find "$ROOT/dv/model" -name '*.c' -not -name '*_test.c' | sort)"

# Build the model and the DPI glue as C, since Verilator compiles its sources as C++
build_bench() {
  local vroot src
  vroot=$(verilator --getenv VERILATOR_ROOT)
  mkdir -p "$WORK/c"
  rm -f "$WORK/c/"*.o
  for src in $CSRC; do
    if ! gcc -std=gnu11 -O2 -g -Wall -c -I"$ROOT/include" -I"$ROOT/dv/model" -I"$vroot/include" \
        -I"$vroot/include/vltstd" "$src" -o "$WORK/c/$(basename "$src" .c).o"; then
      echo "== C build failed for $src"
      return 1
    fi
  done

  # Compile each repeated unit once and share it between its instances, the
  # check nodes and variable node columns as hierarchical blocks. Start from an
  # empty folder, because Verilator leaves an unchanged makefile with its old
  # time, and its hierarchical rules then convert the design again and again.
  rm -rf "$WORK/obj"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
      "$ROOT/dv/verilator/bal_sim.vlt" --hierarchical \
      --timescale 1ps/1ps --top-module bal_tb -j "$JOBS" --build-jobs "$JOBS" \
      --x-assign unique --x-initial unique $DEFINES $COVER_OPTS -MAKEFLAGS "$OPT" \
      --Mdir "$WORK/obj" -o Vbal_tb $RTL $TB "$ROOT/dv/tb/bal_tb_coverage.cpp" "$WORK"/c/*.o >"$WORK/build.log" 2>&1; then
    grep -E '%Error' "$WORK/build.log" | head -40
    echo "== build failed, see $WORK/build.log"
    return 1
  fi
}

# Reuse the last build when no source or option has changed. Runs in one
# folder share the bench under a shared lock, and a rebuild takes the lock
# alone, so it waits until no other run is simulating.
STAMP=$( (echo "$DEFINES $OPT $COVER_OPTS"; cat $RTL $TB $CSRC "$ROOT/dv/tb/bal_tb_coverage.cpp" "$ROOT"/include/*.h "$ROOT"/dv/fer/*.h "$ROOT"/dv/verilator/*.vlt) | sha1sum)
up_to_date() {
  [ -x "$WORK/obj/Vbal_tb" ] && [ "$(cat "$WORK/stamp" 2>/dev/null)" = "$STAMP" ]
}
exec 9>"$WORK/bench.lock"
flock -s 9
if ! up_to_date; then
  flock -u 9
  flock -x 9
fi
if up_to_date; then
  echo "== $BUILD testbench in $WORK is up to date"
else
  echo "== building $BUILD testbench in $WORK with $JOBS jobs"
  START=$(date +%s)
  rm -f "$WORK/stamp"
  # Build a second time after a failure. Verilator 5.052 gives a hierarchical
  # block's conversion rule two targets, so a parallel make can convert one
  # block twice at once into the same folder and break its compile.
  if ! build_bench && ! { echo "== build failed, building once more"; build_bench; }; then
    echo "0 passed, 1 failed"
    exit 1
  fi
  bash "$ROOT/dv/scripts/bal_tidy.sh" "$WORK/obj"
  echo "$STAMP" > "$WORK/stamp"
  echo "== built in $(($(date +%s) - START)) s"
fi
flock -s 9

# Give this run its own folder for the test logs and results
RUN_DIR=$(mktemp -d "$WORK/run_$(date +%Y%m%d_%H%M%S)_XXXX")
echo "== logs in $RUN_DIR"

# Run one test, leaving its log and a result line. With a second argument the
# simulation output is also shown as it runs.
run_one() {
  local name=$1
  local show=${2:-}
  local log=$RUN_DIR/$name.log
  local begin code took
  begin=$(date +%s)

  # Write the coverage data of each test to its own file. The bench writes it
  # itself, so the simulator's own write at the end goes nowhere.
  local cover=""
  if [ "$COVERAGE" = 1 ]; then
    cover="+COVERAGE_FILE=$COVERAGE_DIR/tb_$name.dat +verilator+coverage+file+/dev/null"
    rm -f "$COVERAGE_DIR/tb_$name.dat"
  fi
  if [ -n "$show" ]; then
    (cd "$ROOT" && timeout "$TIMEOUT" "$WORK/obj/Vbal_tb" +TEST="$name" +SEED="$SEED" \
      +CASES="$ROOT/dv/tests/cases" +verilator+seed+"$SEED" +verilator+rand+reset+2 +verilator+error+limit+1000 \
      $cover $ARGS) 2>&1 | tee "$log" >&2
    code=${PIPESTATUS[0]}
  else
    (cd "$ROOT" && timeout "$TIMEOUT" "$WORK/obj/Vbal_tb" +TEST="$name" +SEED="$SEED" \
      +CASES="$ROOT/dv/tests/cases" +verilator+seed+"$SEED" +verilator+rand+reset+2 +verilator+error+limit+1000 \
      $cover $ARGS) >"$log" 2>&1
    code=$?
  fi
  took=$(($(date +%s) - begin))

  # Keep the testbench's cover point counts beside the coverage data
  if [ "$COVERAGE" = 1 ]; then
    sed -n 's/^cover //p' "$log" > "$COVERAGE_DIR/tb_$name.cover"
  fi
  if [ $code -eq 0 ] && grep -q "^TEST $name PASSED" "$log" && ! grep -q "Assertion failed" "$log"; then
    echo "PASS $name (${took} s)"
  else
    echo "FAIL $name (exit $code, ${took} s): $(grep -m1 -E 'ERROR|Assertion failed|TEST .* FAILED' "$log")"
  fi
  [ -n "$show" ] || grep -E '^(throughput_hard|iteration_time|fer_rtl):' "$log" || true
}
export -f run_one
export WORK RUN_DIR SEED ROOT TIMEOUT ARGS COVERAGE COVERAGE_DIR

# Show a lone test's output as it runs. Print each result as it comes and keep
# a copy. Writing the copy through /dev/stderr would reopen the caller's log
# at offset zero and overwrite its lines.
SHOW=""
[ "$(echo $TESTS | wc -w)" -eq 1 ] && SHOW=1
export SHOW
echo "== running $(echo $TESTS | wc -w) tests, seed $SEED"
printf '%s\n' $TESTS | xargs -P "$JOBS" -I{} bash -c 'run_one {} "$SHOW"' | tee "$RUN_DIR/results.txt"
RESULTS=$(cat "$RUN_DIR/results.txt")

PASSED=$(printf '%s\n' "$RESULTS" | grep -c '^PASS')
FAILED=$(printf '%s\n' "$RESULTS" | grep -c '^FAIL')
echo "$PASSED passed, $FAILED failed"
[ "$FAILED" -eq 0 ] && [ "$PASSED" -gt 0 ]
