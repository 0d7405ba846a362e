#!/usr/bin/env bash
# Build and run the encoder unit testbench
set -u

build_name=${1:-large}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../../.." && pwd)
jobs=${JOBS:-$(nproc 2>/dev/null || echo 2)}
build=${3:-$root/build/enc_unit}
mkdir -p "$build"
build=$(cd "$build" && pwd)

case "$build_name" in
  large) build_param=1 ;;
  small) build_param=0 ;;
  *) echo "encoder: unknown build $build_name"; exit 2 ;;
esac

sources=(
  "$root/rtl/pkg/bal_pkg.sv"
  "$root/rtl/enc/bal_encoder_pkg.sv"
  "$root/rtl/common/bal_fifo.sv"
  "$root/rtl/common/bal_ram_1r1w.sv"
  "$root"/rtl/macros/*.sv
  "$root/rtl/enc/bal_encoder_setup.sv"
  "$root/rtl/enc/bal_encoder_unpack.sv"
  "$root/rtl/enc/bal_encoder_accum.sv"
  "$root/rtl/enc/bal_encoder_accum_row.sv"
  "$root/rtl/enc/bal_encoder_chain.sv"
  "$root/rtl/enc/bal_encoder_control.sv"
  "$root/rtl/enc/bal_encoder_output.sv"
  "$root/rtl/enc/bal_encoder.sv"
  "$root/rtl/check/bal_fifo_chk.sv"
  "$root/rtl/check/bal_encoder_chk.sv"
  "$root/rtl/check/bal_encoder_control_chk.sv"
  "$root/dv/unit/encoder/bal_encoder_tb.sv"
)

models=()
for file in "$root"/dv/model/bal_model_*.c; do
  case "$file" in
    *_test.c) ;;
    *) models+=("$file") ;;
  esac
done

dir="$build/encoder_$build_name"
mkdir -p "$dir"
echo "encoder: compiling the reference model"
vltstd="$(verilator --getenv VERILATOR_ROOT)/include/vltstd"
objects=()
for file in "${models[@]}" "$root/dv/unit/encoder/bal_encoder_dpi.c"; do
  object="$dir/$(basename "${file%.c}").o"
  if ! gcc -O2 -std=gnu11 -I"$root/dv/model" -I"$vltstd" -c "$file" -o "$object"; then
    echo "encoder: model build failed"
    echo "0 passed, 1 failed"
    exit 1
  fi
  objects+=("$object")
done

# Instrument for line, branch and cover property coverage with COVERAGE=1
source "$root/dv/scripts/bal_coverage.sh"
coverage_init "$dir/coverage"
coverage_file "unit_encoder_$build_name.dat"

# Name the sources relative to the project root, so ccache (OBJCACHE=ccache)
# reuses the objects of a build in another copy of the tree. The simulation
# takes seconds, so the C++ is compiled without optimization.
echo "encoder: building testbench for the $build_name build in $dir"
if ! (cd "$root" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$jobs" \
    --x-assign unique --x-initial unique "${cover[@]}" \
    --top-module bal_encoder_tb -GBUILD="$build_param" -Mdir "$dir" -o sim \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -LDFLAGS -lm \
    "${sources[@]#"$root"/}" "${objects[@]}") > "$dir.build.log" 2>&1; then
  grep -m 20 '%Error' "$dir.build.log" || tail -20 "$dir.build.log"
  echo "BUILD FAILED: encoder testbench for the $build_name build, see $dir.build.log"
  echo "0 passed, 1 failed"
  # Exit status 3 tells a bench that did not build from a failing one
  exit 3
fi

bash "$root/dv/scripts/bal_tidy.sh" "$dir"
echo "encoder: running seed $seed"
"$dir/sim" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 "${cover_file[@]}" | tee "$dir.log"
status=${PIPESTATUS[0]}
result=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$dir.log" | tail -1)
if [ -z "$result" ]; then
  echo "encoder: no result line (exit $status)"
  echo "0 passed, 1 failed"
  exit 1
fi
if [ "$status" -ne 0 ]; then
  echo "encoder: simulator exit $status"
  exit 1
fi
failed=$(echo "$result" | sed -E 's/.* ([0-9]+) failed/\1/')
[ "$failed" -eq 0 ]
