#!/usr/bin/env bash
# Build and run the host interface unit testbench
set -u

build=${1:?usage: run.sh BUILD_DIR [SEED]}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../../.." && pwd)
jobs=${JOBS:-$(nproc 2>/dev/null || echo 2)}
mkdir -p "$build"
build=$(cd "$build" && pwd)

sources=(
  "$root/rtl/pkg/bal_pkg.sv"
  "$root/rtl/host/bal_host_pkg.sv"
  "$root/rtl/host/bal_regs_pkg.sv"
  "$root/rtl/common/bal_fifo.sv"
  "$root/rtl/common/bal_ram_1r1w.sv"
  "$root"/rtl/macros/*.sv
  "$root/rtl/host/bal_code_stage.sv"
  "$root/rtl/host/bal_ladder_table.sv"
  "$root/rtl/host/bal_regs.sv"
  "$root/rtl/host/bal_regs_tables.sv"
  "$root/rtl/host/bal_ring_fetch.sv"
  "$root/rtl/host/bal_job_dispatch.sv"
  "$root/rtl/host/bal_job_usage.sv"
  "$root/rtl/host/bal_job_record.sv"
  "$root/rtl/host/bal_job_table.sv"
  "$root/rtl/host/bal_recovery.sv"
  "$root/rtl/host/bal_recovery_entry.sv"
  "$root/rtl/host/bal_recovery_release.sv"
  "$root/rtl/host/bal_recovery_request.sv"
  "$root/rtl/host/bal_recovery_response.sv"
  "$root/rtl/host/bal_recovery_select.sv"
  "$root/rtl/host/bal_recovery_timeout.sv"
  "$root/rtl/host/bal_cpl_writer.sv"
  "$root/rtl/host/bal_stats.sv"
  "$root/rtl/top/bal_code_table.sv"
  "$root/rtl/check/bal_check_pkg.sv"
  "$root/rtl/check/bal_fifo_chk.sv"
  "$root/rtl/check/bal_cpl_writer_chk.sv"
  "$root/rtl/check/bal_regs_chk.sv"
  "$root/rtl/check/bal_stats_chk.sv"
  "$root/rtl/check/bal_job_queue_model.sv"
  "$root/rtl/check/bal_job_ladder_chk.sv"
  "$root/rtl/check/bal_job_record_chk.sv"
  "$root/rtl/check/bal_job_sequencer_chk.sv"
  "$root/rtl/check/bal_job_invariant_chk.sv"
  "$root/rtl/check/bal_job_table_chk.sv"
  "$root/rtl/check/bal_recovery_chk.sv"
  "$root/dv/unit/host/bal_host_tb.sv"
)

# Instrument for line, branch and cover property coverage with COVERAGE=1
source "$root/dv/scripts/bal_coverage.sh"
coverage_init "$build/coverage"

passed=0
failed=0
build_failed=0
for build_param in ${BUILDS:-1 0}; do
  coverage_file "unit_host_b$build_param.dat"
  dir="$build/host_unit_b$build_param"
  # Name the sources relative to the project root and keep one C++ file per
  # model part, so ccache (OBJCACHE=ccache) reuses every object that a change
  # elsewhere leaves alone
  # Skip Verilator's gate optimization, which took two thirds of this bench's
  # conversion time, while a whole run without it was no slower
  echo "host: building testbench with BUILD=$build_param in $dir"
  if ! (cd "$root" && verilator --binary --timing --assert --timescale 1ns/1ps -fno-gate "${cover[@]}" -Wno-fatal -Wno-lint -Wno-style -j "$jobs" --output-groups 0 \
      -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --top-module bal_host_tb -GBUILD="$build_param" -Mdir "$dir" -o sim \
      "${sources[@]#"$root"/}") > "$dir.build.log" 2>&1; then
    grep -m 20 '%Error' "$dir.build.log" || tail -20 "$dir.build.log"
    echo "BUILD FAILED: host testbench with BUILD=$build_param, see $dir.build.log"
    build_failed=1
    failed=$((failed + 1))
    continue
  fi
  bash "$root/dv/scripts/bal_tidy.sh" "$dir"
  echo "host: running BUILD=$build_param, seed $seed"
  "$dir/sim" +seed="$seed" "${cover_file[@]}" | tee "$dir.log"
  status=${PIPESTATUS[0]}
  result=$(grep -E '^RESULT: [0-9]+ passed, [0-9]+ failed' "$dir.log" | tail -1)
  if [ -z "$result" ]; then
    echo "host: no result line from BUILD=$build_param (exit $status)"
    failed=$((failed + 1))
    continue
  fi
  run_passed=$(echo "$result" | sed -E 's/RESULT: ([0-9]+) passed.*/\1/')
  run_failed=$(echo "$result" | sed -E 's/.* ([0-9]+) failed/\1/')
  if [ "$status" -ne 0 ] && [ "$run_failed" -eq 0 ]; then
    run_failed=1
  fi
  if grep -q "Assertion failed" "$dir.log" && [ "$run_failed" -eq 0 ]; then
    run_failed=1
  fi
  passed=$((passed + run_passed))
  failed=$((failed + run_failed))
done

echo "$passed passed, $failed failed"
# Exit status 3 tells a bench that did not build from a failing one
[ "$build_failed" -eq 0 ] || exit 3
[ "$failed" -eq 0 ]
