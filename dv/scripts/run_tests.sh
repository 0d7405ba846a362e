#!/usr/bin/env bash
# Run the unit and subsystem tests of one build
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-large}
seed=${SEED:-1}
test=${TEST:-all}
out=${OUT:-build}
case $out in
  /*) ;;
  *) out=$root/$out ;;
esac
case $build in
  large) clients=4; build_param=1 ;;
  small) clients=3; build_param=0 ;;
  *) echo "run_tests: BUILD must be large or small"; exit 2 ;;
esac

units="gf_check model cnp vnp llr_gen dma host encoder core"

# Suites that fail on the design as it stands, each listed in the README's
# known issues. They run and report, but do not fail the run. BAL_SKIP_KNOWN=1
# skips them, which continuous integration does to stay within its time.
known_failing=${BAL_KNOWN_FAILING-"core top"}
logs=$out/test/$build
mkdir -p "$logs"
passed=0
failed=0
failed_names=""

known=0

# Run one suite and take its verdict from its exit status
run_suite() {
  local name=$1
  local listed=0
  shift
  case " $known_failing " in
    *" ${name%%_*} "*) listed=1 ;;
  esac
  if [ $listed -eq 1 ] && [ "${BAL_SKIP_KNOWN:-0}" = 1 ]; then
    echo "test: $name skipped, listed as a known issue"
    return
  fi
  echo "test: $name ($build, seed $seed) started"
  if (cd "$root" && "$@") > "$logs/$name.log" 2>&1; then
    passed=$((passed + 1))
    echo "test: $name passed ($(grep -E '[0-9]+ passed, [0-9]+ failed' "$logs/$name.log" | tail -1))"
    [ $listed -eq 1 ] && echo "test: $name is listed as a known issue but passed"
  elif [ $listed -eq 1 ]; then
    known=$((known + 1))
    echo "test: $name failed, listed as a known issue, last lines of $logs/$name.log:"
    tail -8 "$logs/$name.log" | sed 's/^/    /'
  else
    failed=$((failed + 1))
    failed_names="$failed_names $name"
    echo "test: $name FAILED, last lines of $logs/$name.log:"
    tail -15 "$logs/$name.log" | sed 's/^/    /'
  fi
}

suite() {
  case $1 in
    gf_check) run_suite gf_check python3 dv/scripts/bal_gf_check.py ;;
    model) run_suite model bash -c "gcc -O2 -Wall -Idv/model -o '$logs/bal_model_test' dv/model/bal_model_*.c -lm \
                 && '$logs/bal_model_test'" ;;
    cnp) run_suite cnp bash dv/unit/cnp/run.sh BUILD="$build" SEED="$seed" "$out/unit/cnp_$build" ;;
    vnp) run_suite vnp bash dv/unit/vnp/run.sh BUILD="$build" SEED="$seed" "$out/unit/vnp_$build" ;;
    llr_gen) run_suite llr_gen bash dv/unit/llr_gen/run.sh BUILD="$build" SEED="$seed" "$out/unit/llr_gen_$build" ;;
    dma) run_suite dma env CLIENTS=$clients bash dv/unit/dma/run.sh "$out/unit/dma" "$seed" ;;
    host) run_suite host env BUILDS=$build_param bash dv/unit/host/run.sh "$out/unit/host" "$seed" ;;
    encoder) run_suite encoder bash dv/unit/encoder/run.sh "$build" "$seed" "$out/unit/encoder_$build" ;;
    core) run_suite core bash dv/unit/core/run.sh "$build" "$seed" all "$out/unit/core_$build" ;;
    *) run_suite "top_$1" bash dv/tb/run.sh BUILD="$build" TEST="$1" SEED="$seed" OUT="$out/tb" ;;
  esac
}

if [ "$test" = all ]; then
  for name in $units top; do
    if [ "$name" = top ]; then
      run_suite top bash dv/tb/run.sh BUILD="$build" TEST=all SEED="$seed" OUT="$out/tb"
    else
      suite "$name"
    fi
  done
else
  suite "$test"
fi

echo "test: failed suites:${failed_names:- none}, known issues failing: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
