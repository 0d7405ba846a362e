#!/usr/bin/env bash
# Build and run the decoder core testbench
set -u

build_name=${1:-large}
seed=${2:-1}
test=${3:-all}
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${4:-$root/build/core_unit}
mkdir -p "$build"
build=$(cd "$build" && pwd)

case "$build_name" in
  large) build_param=1 ;;
  small) build_param=0 ;;
  *) echo "core: unknown build $build_name"; exit 2 ;;
esac

sources=(
  "$root/rtl/pkg/bal_pkg.sv"
  "$root/rtl/core/bal_core_pkg.sv"
  "$root/rtl/core/bal_slot_pkg.sv"
  "$root/rtl/common/bal_fifo.sv"
  "$root/rtl/common/bal_ram_1r1w.sv"
  "$root"/rtl/macros/*.sv
  "$root/rtl/common/bal_ram_sp.sv"
)
for file in "$root"/rtl/cnp/*_pkg.sv; do
  [ -f "$file" ] && sources+=("$file")
done
for file in "$root"/rtl/cnp/*.sv "$root"/rtl/core/*.sv; do
  case "$file" in
    *_pkg.sv) ;;
    *) sources+=("$file") ;;
  esac
done
for file in bal_fifo_chk bal_first_edge bal_vnp_chk bal_cnp_chk bal_cnp_context_chk bal_core_chk bal_iter_ctrl_chk bal_loader_chk bal_output_chk; do
  if [ -f "$root/rtl/check/$file.sv" ]; then
    sources+=("$root/rtl/check/$file.sv")
  fi
done
sources+=("$root/dv/unit/core/bal_core_tb.sv")

models=("$root/dv/unit/core/bal_core_dpi.c")
for file in "$root"/dv/model/bal_model_*.c; do
  case "$file" in
    *_test.c) ;;
    *) models+=("$file") ;;
  esac
done

dir="$build/core_$build_name"
model_dir="$build/core_${build_name}_model"
mkdir -p "$model_dir"
echo "core: compiling the reference model"
vltstd="$(verilator --getenv VERILATOR_ROOT)/include/vltstd"
objects=()
for file in "${models[@]}"; do
  object="$model_dir/$(basename "${file%.c}").o"
  if ! gcc -O2 -std=gnu11 -I"$root/dv/model" -I"$vltstd" -c "$file" -o "$object"; then
    echo "core: model build failed"
    echo "0 passed, 1 failed"
    exit 1
  fi
  objects+=("$object")
done

# Compile the check node and variable node column wrappers once each as
# hierarchical blocks, because the flat large build converts every instance
hier=(--hierarchical)

# Trace to an FST file when asked, off by default for speed
# The hierarchical build re-enters Verilator endlessly with tracing on, so a traced build is flat
trace=()
if [ -n "${CORE_TRACE:-}" ]; then
  trace=(--trace-fst --trace-structs +define+BAL_CORE_DUMP)
  hier=()
fi

# Instrument for line, branch and cover property coverage with COVERAGE=1,
# writing each test's data to its own file. The check node and variable node
# lines are counted in their unit benches instead.
source "$root/dv/scripts/bal_coverage.sh"
coverage_init "$build/coverage" split
coverage_file "core_$test.dat" bench

# Name the sources relative to the project root and keep one C++ file per
# model part, so ccache (OBJCACHE=ccache) reuses every object that a change
# elsewhere leaves alone, whichever copy of the tree builds it
build_bench() {
  # Start from an empty folder, because Verilator leaves an unchanged makefile
  # with its old time, and its hierarchical rules then convert the design again
  # and again when the model objects are newer
  rm -rf "$dir"
  mkdir -p "$dir"
  (cd "$root" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -j "${JOBS:-2}" --build-jobs "${JOBS:-2}" --output-groups 0 \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    dv/verilator/bal_sim.vlt --x-assign unique --x-initial unique "${hier[@]#"$root"/}" "${trace[@]}" "${cover[@]}" \
    --top-module bal_core_tb -GBUILD_SEL="$build_param" -Mdir "$dir" -o sim \
    -LDFLAGS -lm "${sources[@]#"$root"/}" dv/tb/bal_tb_coverage.cpp "${objects[@]}") > "$dir.build.log" 2>&1
}

# Build a second time after a failure. Verilator 5.052 gives a hierarchical
# block's conversion rule two targets, so a parallel make can convert one
# block twice at once into the same folder and break its compile.
if [ -z "${CORE_NO_BUILD:-}" ] || [ ! -x "$dir/sim" ]; then
  echo "core: building the $build_name testbench in $dir"
  if ! build_bench && ! { echo "core: build failed, building once more"; build_bench; }; then
    grep -m 20 '%Error' "$dir.build.log" || tail -20 "$dir.build.log"
    echo "BUILD FAILED: core testbench for the $build_name build, see $dir.build.log"
    echo "0 passed, 1 failed"
    # Exit status 3 tells a bench that did not build from a failing one
    exit 3
  fi
  bash "$root/dv/scripts/bal_tidy.sh" "$dir"
fi

echo "core: running $test on the $build_name build, seed $seed"
# CORE_SIM_ARGS passes plusargs to the simulation, such as +max_cycles=N
# shellcheck disable=SC2086
"$dir/sim" +seed="$seed" +test="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 "${cover_file[@]}" ${CORE_SIM_ARGS:-} | tee "$dir.$test.log"
status=${PIPESTATUS[0]}
if ! grep -qE '^[0-9]+ passed, [0-9]+ failed' "$dir.$test.log"; then
  echo "core: no result line (exit $status)"
  exit 1
fi
exit "$status"
