#!/usr/bin/env bash
# Check node processor unit test
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
jobs=${JOBS:-$(nproc 2>/dev/null || echo 2)}
build=${BUILD:-large}
seed=${SEED:-1}
out=""
for arg in "$@"; do
  case $arg in
    BUILD=*) build=${arg#BUILD=} ;;
    SEED=*) seed=${arg#SEED=} ;;
    *) out=$arg ;;
  esac
done

case $build in
  large) nm=16 ;;
  small) nm=12 ;;
  *) echo "run.sh: BUILD must be large or small"; exit 2 ;;
esac
out=${out:-$root/build/unit/cnp_$build}
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Collect sources, failing the test when a unit is missing
shopt -s nullglob
cnp_files=("$root"/rtl/cnp/*.sv)
if [ ${#cnp_files[@]} -eq 0 ]; then
  echo "bal_cnp RTL not found under rtl/cnp"
  echo "0 passed, 1 failed"
  exit 1
fi
checkers=()
for name in bal_cnp_chk bal_cnp_compact_chk bal_cnp_context_chk bal_cnp_presort_chk bal_cnp_switch_chk bal_ecn_chk; do
  [ -f "$root/rtl/check/$name.sv" ] && checkers+=("$root/rtl/check/$name.sv")
done

# Build the reference model with the C compiler
echo "== model library"
mkdir -p "$out/model"
objects=()
for source in "$root"/dv/model/bal_model_*.c; do
  case $source in *_test.c) continue ;; esac
  object="$out/model/$(basename "${source%.c}").o"
  gcc -std=c11 -O2 -fPIC -Wall -c "$source" -o "$object"
  objects+=("$object")
done
rm -f "$out/model/libbal_model.a"
ar rcs "$out/model/libbal_model.a" "${objects[@]}"

# Instrument for line, branch and cover property coverage with COVERAGE=1
source "$root/dv/scripts/bal_coverage.sh"
coverage_init "$out/coverage"
coverage_file "unit_cnp_$build.dat"

echo "== verilator, BUILD=$build NM=$nm"
# Name the sources relative to the project root, so ccache (OBJCACHE=ccache)
# reuses the objects of a build in another copy of the tree. The simulation
# takes seconds, so the C++ is compiled without optimization.
cd "$root"
verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique "${cover[@]}" \
  -j "$jobs" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --Mdir "$out/obj" --top-module bal_cnp_tb -GNM=$nm \
  "rtl/pkg/bal_pkg.sv" rtl/common/*.sv rtl/macros/*.sv "${cnp_files[@]#"$root"/}" "${checkers[@]#"$root"/}" \
  "dv/model/bal_model_dpi_pkg.sv" "dv/unit/cnp/bal_cnp_tb.sv" \
  "$out/model/libbal_model.a" -LDFLAGS -lm > "$out/verilator.log" 2>&1 || {
  tail -40 "$out/verilator.log"
  echo "BUILD FAILED: cnp testbench, see $out/verilator.log"
  echo "0 passed, 1 failed"
  # Exit status 3 tells a bench that did not build from a failing one
  exit 3
}

bash dv/scripts/bal_tidy.sh "$out/obj"
echo "== simulation, SEED=$seed"
set +e
"$out/obj/Vbal_cnp_tb" +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 "${cover_file[@]}" 2>&1 | tee "$out/sim.log"
status=${PIPESTATUS[0]}
set -e
if ! grep -q "^[0-9]* passed, [0-9]* failed" "$out/sim.log"; then
  echo "0 passed, 1 failed"
  exit 1
fi
exit "$status"
