#!/usr/bin/env bash
# Run the unit, core and subsystem tests of one build
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-large}
seed=${SEED:-1}
test=${TEST:-all}
out=${OUT:-build}
jobs=${JOBS:-$(nproc 2>/dev/null || echo 2)}
export JOBS=$jobs
case $out in
  /*) ;;
  *) out=$root/$out ;;
esac
case $build in
  large) clients=4; build_param=1 ;;
  small) clients=3; build_param=0 ;;
  *) echo "run_tests: BUILD must be large or small"; exit 2 ;;
esac

units="gf_check model cnp vnp llr_gen dma host encoder"
core_tests="nominal codeword dc12_z128 dc16_z96 shortened parity mixed limit abort abort_waiting soft throughput"
top_tests=$(sed -e 's/#.*//' "$root/dv/tb/tests.txt" | xargs)

# Known issues, one line per build and test with its reason. A listed test
# runs and reports but does not fail the run. BAL_SKIP_KNOWN=1 skips it.
known_file=${BAL_KNOWN_ISSUES:-$root/dv/tests/known_issues.txt}
known_reason() {
  [ -f "$known_file" ] || return 1
  awk -v build="$build" -v name="$1" '
    /^[ \t]*(#|$)/ { next }
    $1 == build && $2 == name { $1 = ""; $2 = ""; sub(/^ +/, ""); print; found = 1; exit }
    END { exit !found }' "$known_file"
}

logs=$out/test/$build
mkdir -p "$logs"

# Pick the tests to run
selected_units=""
selected_core=""
selected_top=""
add_test() {
  case " $units " in
    *" $1 "*) selected_units="$selected_units $1"; return ;;
  esac
  case $1 in
    core) selected_core="$selected_core $core_tests"; return ;;
    core_*)
      case " $core_tests " in
        *" ${1#core_} "*) selected_core="$selected_core ${1#core_}"; return ;;
      esac ;;
    top) selected_top="$selected_top $top_tests"; return ;;
  esac
  case " $top_tests " in
    *" $1 "*) selected_top="$selected_top $1"; return ;;
  esac
  echo "run_tests: no test named $1 (units:$units core, core_<name>, top or a name in dv/tb/tests.txt)"
  exit 2
}
if [ "$test" = all ]; then
  selected_units=$units
  selected_core=$core_tests
  selected_top=$top_tests
else
  for name in $(echo "$test" | tr ',' ' '); do
    add_test "$name"
  done
fi

# Leave listed tests out when asked to
skip_known() {
  local group=$1 prefix=$2 kept="" name reason
  shift 2
  for name in "$@"; do
    if [ "${BAL_SKIP_KNOWN:-0}" = 1 ] && reason=$(known_reason "$prefix$name"); then
      echo "test: $prefix$name skipped, known issue: $reason"
    else
      kept="$kept $name"
    fi
  done
  echo "$group $kept" > "$logs/.selected_$group"
}
skip_known units "" $selected_units
skip_known core core_ $selected_core
skip_known top "" $selected_top
selected_units=$(cut -d' ' -f2- "$logs/.selected_units")
selected_core=$(cut -d' ' -f2- "$logs/.selected_core")
selected_top=$(cut -d' ' -f2- "$logs/.selected_top")

# List the coverage data files that the chosen tests must write
if [ "${COVERAGE:-}" = 1 ]; then
  COVERAGE_DIR=${COVERAGE_DIR:-$out/coverage/$build}
  mkdir -p "$COVERAGE_DIR"
  COVERAGE_DIR=$(cd "$COVERAGE_DIR" && pwd)
  export COVERAGE COVERAGE_DIR
  for name in $selected_units; do
    case $name in
      cnp | vnp | llr_gen | encoder) echo "unit_${name}_$build.dat" ;;
      dma) echo "unit_dma_c$clients.dat" ;;
      host) echo "unit_host_b$build_param.dat" ;;
    esac
  done > "$COVERAGE_DIR/expected.txt"
  for name in $selected_core; do
    echo "core_$name.dat"
  done >> "$COVERAGE_DIR/expected.txt"
  for name in $selected_top; do
    echo "tb_$name.dat"
  done >> "$COVERAGE_DIR/expected.txt"
  echo "test: coverage on, data in $COVERAGE_DIR"
fi

# Start one unit suite, judged by its exit status
unit_command() {
  case $1 in
    gf_check) echo "python3 dv/scripts/bal_gf_check.py" ;;
    model) echo "gcc -O2 -Wall -Idv/model -o '$logs/bal_model_test' dv/model/bal_model_*.c -lm && '$logs/bal_model_test'" ;;
    cnp | vnp | llr_gen) echo "bash dv/unit/$1/run.sh BUILD=$build SEED=$seed '$out/unit/${1}_$build'" ;;
    dma) echo "CLIENTS=$clients bash dv/unit/dma/run.sh '$out/unit/dma' $seed" ;;
    host) echo "BUILDS=$build_param bash dv/unit/host/run.sh '$out/unit/host' $seed" ;;
    encoder) echo "bash dv/unit/encoder/run.sh $build $seed '$out/unit/encoder_$build'" ;;
  esac
}
run_unit() {
  local name=$1 begin
  begin=$(date +%s)
  if (cd "$root" && bash -c "$(unit_command "$name")") > "$logs/$name.log" 2>&1; then
    echo "PASS $name ($(($(date +%s) - begin)) s)" > "$logs/$name.result"
  else
    echo "FAIL $name ($(($(date +%s) - begin)) s)" > "$logs/$name.result"
  fi
}

# Build the core bench with its first test, then run the other tests on the
# same binary side by side
run_core_test() {
  local name=$1 no_build=$2 begin
  begin=$(date +%s)
  if (cd "$root" && CORE_NO_BUILD=$no_build bash dv/unit/core/run.sh "$build" "$seed" "$name" \
      "$out/unit/core_$build") > "$logs/core_$name.log" 2>&1; then
    echo "PASS core_$name ($(($(date +%s) - begin)) s)" > "$logs/core_$name.result"
  else
    echo "FAIL core_$name ($(($(date +%s) - begin)) s)" > "$logs/core_$name.result"
  fi
}
run_core() {
  local name first="" order=""
  rm -f "$out/unit/core_$build/core_$build/sim"

  # Start the longest tests first
  for name in nominal throughput parity mixed abort limit dc12_z128 dc16_z96 shortened codeword $core_tests; do
    case " $selected_core " in
      *" $name "*) case " $order " in *" $name "*) ;; *) order="$order $name" ;; esac ;;
    esac
  done
  for name in $order; do
    if [ -z "$first" ]; then
      first=$name
      run_core_test "$name" ""
    elif [ -x "$out/unit/core_$build/core_$build/sim" ]; then
      wait_slot
      run_core_test "$name" 1 &
    else
      run_core_test "$name" ""
    fi
  done
  wait
}

# Build the subsystem bench once and run the chosen tests on it
run_top() {
  (cd "$root" && JOBS=$jobs bash dv/tb/run.sh BUILD="$build" TEST="$(echo $selected_top | tr ' ' ',')" \
    SEED="$seed" OUT="$out/tb") > "$logs/top.log" 2>&1
  for name in $selected_top; do
    if grep -q "^PASS $name " "$logs/top.log"; then
      grep -m1 "^PASS $name " "$logs/top.log" > "$logs/$name.result"
    else
      echo "FAIL $name ($(grep -m1 -E "^FAIL $name |build failed" "$logs/top.log" || echo "no result"))" \
        > "$logs/$name.result"
    fi
  done
}

# Run the suites side by side, at most one job per core
echo "test: build $build, seed $seed, $jobs jobs"
rm -f "$logs"/*.result
pids=()
wait_slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n 2>/dev/null || true
  done
}
if [ -n "${selected_top// /}" ]; then
  echo "test: subsystem bench started:$selected_top"
  run_top &
fi
if [ -n "${selected_core// /}" ]; then
  wait_slot
  echo "test: core bench started:$selected_core"
  run_core &
fi
for name in $selected_units; do
  wait_slot
  echo "test: $name started"
  run_unit "$name" &
done
wait

# Report every test, listed ones apart
passed=0
failed=0
known=0
failed_names=""
core_names=""
for name in $selected_core; do
  core_names="$core_names core_$name"
done
for name in $selected_units $core_names $selected_top; do
  result=$(cat "$logs/$name.result" 2>/dev/null || echo "FAIL $name (no result)")
  log=$logs/$name.log
  [ -f "$log" ] || log=$logs/top.log
  if reason=$(known_reason "$name"); then
    case $result in
      PASS*) passed=$((passed + 1))
             echo "test: $result, listed as a known issue but passed ($reason)" ;;
      *) known=$((known + 1))
         echo "test: $result, known issue: $reason" ;;
    esac
  else
    case $result in
      PASS*) passed=$((passed + 1))
             echo "test: $result" ;;
      *) failed=$((failed + 1))
         failed_names="$failed_names $name"
         echo "test: $result, last lines of $log:"
         tail -12 "$log" | sed 's/^/    /' ;;
    esac
  fi
done

echo "test: failed:${failed_names:- none}, known issues failing: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
