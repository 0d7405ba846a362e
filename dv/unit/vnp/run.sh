#!/usr/bin/env bash
# Variable node lane unit test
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
out=${out:-$root/build/unit/vnp_$build}
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Collect sources, failing the test when a unit is missing
if [ ! -f "$root/rtl/core/bal_vnp.sv" ]; then
  echo "bal_vnp RTL not found under rtl/core"
  echo "0 passed, 1 failed"
  exit 1
fi
shopt -s nullglob
packages=("$root"/rtl/core/*_pkg.sv)
checkers=()
[ -f "$root/rtl/check/bal_vnp_chk.sv" ] && checkers+=("$root/rtl/check/bal_vnp_chk.sv")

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
coverage_file "unit_vnp_$build.dat"

echo "== verilator, BUILD=$build NM=$nm"
# Name the sources relative to the project root, so ccache (OBJCACHE=ccache)
# reuses the objects of a build in another copy of the tree. The simulation
# takes seconds, so the C++ is compiled without optimization.
cd "$root"
verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique "${cover[@]}" \
  -j "$jobs" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --Mdir "$out/obj" --top-module bal_vnp_tb -GNM=$nm \
  -y "rtl/core" -y "rtl/common" -y "rtl/macros" \
  "rtl/pkg/bal_pkg.sv" "${packages[@]#"$root"/}" "rtl/core/bal_vnp.sv" "${checkers[@]#"$root"/}" \
  "dv/model/bal_model_dpi_pkg.sv" "dv/unit/vnp/bal_vnp_tb.sv" \
  "$out/model/libbal_model.a" -LDFLAGS -lm > "$out/verilator.log" 2>&1 || {
  tail -40 "$out/verilator.log"
  echo "BUILD FAILED: vnp testbench, see $out/verilator.log"
  echo "0 passed, 1 failed"
  # Exit status 3 tells a bench that did not build from a failing one
  exit 3
}

bash dv/scripts/bal_tidy.sh "$out/obj"
echo "== simulation, SEED=$seed"
set +e
"$out/obj/Vbal_vnp_tb" +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 "${cover_file[@]}" 2>&1 | tee "$out/sim.log"
status=${PIPESTATUS[0]}
set -e
if ! grep -q "^[0-9]* passed, [0-9]* failed" "$out/sim.log"; then
  echo "0 passed, 1 failed"
  exit 1
fi
exit "$status"
