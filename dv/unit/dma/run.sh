#!/usr/bin/env bash
# Build and run the DMA unit testbench
set -u

build=${1:?usage: run.sh BUILD_DIR [SEED]}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../../.." && pwd)
jobs=${JOBS:-$(nproc 2>/dev/null || echo 2)}
mkdir -p "$build"
build=$(cd "$build" && pwd)

sources=(
  "$root/rtl/pkg/bal_pkg.sv"
  "$root/rtl/dma/bal_dma_pkg.sv"
  "$root/rtl/common/bal_fifo.sv"
  "$root/rtl/common/bal_ram_1r1w.sv"
  "$root"/rtl/macros/*.sv
  "$root/rtl/dma/bal_dma_arbiter.sv"
  "$root/rtl/dma/bal_dma_funnel.sv"
  "$root/rtl/dma/bal_dma_rd_split.sv"
  "$root/rtl/dma/bal_dma_rd_align.sv"
  "$root/rtl/dma/bal_dma_rd.sv"
  "$root/rtl/dma/bal_dma_wr_align.sv"
  "$root/rtl/dma/bal_dma_wr.sv"
  "$root/rtl/dma/bal_dma.sv"
  "$root/rtl/check/bal_fifo_chk.sv"
  "$root/rtl/check/bal_dma_chk.sv"
  "$root/rtl/check/bal_dma_rd_chk.sv"
  "$root/rtl/check/bal_first_edge.sv"
  "$root/dv/unit/dma/bal_dma_tb.sv"
)

# Instrument for line, branch and cover property coverage with COVERAGE=1
source "$root/dv/scripts/bal_coverage.sh"
coverage_init "$build/coverage"

passed=0
failed=0
build_failed=0
for clients in ${CLIENTS:-4 3}; do
  coverage_file "unit_dma_c$clients.dat"
  dir="$build/dma_unit_c$clients"
  echo "dma: building testbench with $clients clients in $dir"
  # Name the sources relative to the project root and keep one C++ file per
  # model part, so ccache (OBJCACHE=ccache) reuses every object that a change
  # elsewhere leaves alone.
  # Lint warnings are off because the RTL is linted on its own and the bench
  # drives with blocking assignments on the falling edge.
  if ! (cd "$root" && verilator --binary --timing --timescale 1ns/1ps --assert "${cover[@]}" -Wno-lint -Wno-style -j "$jobs" --output-groups 0 \
      -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
      --top-module bal_dma_tb -GCLIENTS="$clients" -Mdir "$dir" -o sim \
      "${sources[@]#"$root"/}") > "$dir.build.log" 2>&1; then
    grep -m 20 '%Error' "$dir.build.log" || tail -20 "$dir.build.log"
    echo "BUILD FAILED: dma testbench with $clients clients, see $dir.build.log"
    build_failed=1
    failed=$((failed + 1))
    continue
  fi
  bash "$root/dv/scripts/bal_tidy.sh" "$dir"
  echo "dma: running with $clients clients, seed $seed"
  "$dir/sim" +seed="$seed" "${cover_file[@]}" | tee "$dir.log"
  status=${PIPESTATUS[0]}
  result=$(grep -E '^RESULT: [0-9]+ passed, [0-9]+ failed' "$dir.log" | tail -1)
  if [ -z "$result" ]; then
    echo "dma: no result line from the $clients-client run (exit $status)"
    failed=$((failed + 1))
    continue
  fi
  run_passed=$(echo "$result" | sed -E 's/RESULT: ([0-9]+) passed.*/\1/')
  run_failed=$(echo "$result" | sed -E 's/.* ([0-9]+) failed/\1/')
  if [ "$status" -ne 0 ] && [ "$run_failed" -eq 0 ]; then
    run_failed=1
  fi
  passed=$((passed + run_passed))
  failed=$((failed + run_failed))
done

echo "$passed passed, $failed failed"
# Exit status 3 tells a bench that did not build from a failing one
[ "$build_failed" -eq 0 ] || exit 3
[ "$failed" -eq 0 ]
