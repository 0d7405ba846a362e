#!/usr/bin/env bash
# Unit benches on synthesized netlists
set -euo pipefail

# Take the bench (vnp, cnp, host, encoder or core), build, results and output folders
bench=$1
build=$2
results=$3
out=$4
root=$(cd "$(dirname "$0")/../.." && pwd)
source "$root/dv/gls/bal_gls_flatten.sh"
macros=$(ls "$root"/rtl/macros/*.sv | tr '\n' ' ')
seed=${SEED:-1}
mkdir -p "$out"
out=$(cd "$out" && pwd)
results=$(cd "$results" && pwd)
cd "$root"

case $build in
  large) nm=16 build_value=1 ;;
  small) nm=12 build_value=0 ;;
  *) echo "bal_gls_bench: BUILD must be large or small"; exit 2 ;;
esac

# Pick the bench, the units that it takes as netlists and the RTL beside them
hier=()
dpi=()
cpp=()
case $bench in
  vnp)
    top=bal_vnp_tb
    parameters=(-GNM=$nm)
    units=(bal_vnp)
    sources=(rtl/pkg/bal_pkg.sv rtl/core/bal_core_pkg.sv rtl/core/bal_slot_pkg.sv
             dv/model/bal_model_dpi_pkg.sv dv/gls/bal_vnp_gls.sv dv/unit/vnp/bal_vnp_tb.sv)
    ;;
  cnp)
    top=bal_cnp_tb
    parameters=(-GNM=$nm)
    units=(bal_ecn_2x2 bal_ecn_1x2 bal_ecn_1x1)
    sources=(rtl/pkg/bal_pkg.sv rtl/common/*.sv rtl/macros/*.sv)
    for file in rtl/cnp/*.sv; do
      [ "$file" = rtl/cnp/bal_ecn.sv ] || sources+=("$file")
    done
    sources+=(rtl/check/bal_cnp_chk.sv rtl/check/bal_cnp_context_chk.sv rtl/check/bal_cnp_compact_chk.sv rtl/check/bal_cnp_presort_chk.sv
              rtl/check/bal_cnp_switch_chk.sv dv/model/bal_model_dpi_pkg.sv dv/gls/bal_ecn_gls.sv
              dv/unit/cnp/bal_cnp_tb.sv)
    # Build the 66 gate-level nodes as three hierarchical blocks, because the
    # flat build had not finished in 6.5 GB
    hier=(--hierarchical dv/gls/bal_gls.vlt)
    ;;
  host)
    top=bal_host_tb
    parameters=(-GBUILD=$build_value --timescale 1ns/1ps)
    units=(bal_regs bal_ring_fetch bal_cpl_writer)
    sources=(rtl/pkg/bal_pkg.sv rtl/host/bal_host_pkg.sv rtl/host/bal_regs_pkg.sv rtl/common/bal_fifo.sv
             rtl/common/bal_ram_1r1w.sv rtl/macros/*.sv rtl/host/bal_code_stage.sv rtl/host/bal_ladder_table.sv
             rtl/host/bal_regs_tables.sv rtl/host/bal_job_dispatch.sv rtl/host/bal_job_usage.sv
             rtl/host/bal_job_record.sv
             rtl/host/bal_job_table.sv rtl/host/bal_recovery.sv rtl/host/bal_recovery_entry.sv
             rtl/host/bal_recovery_release.sv rtl/host/bal_recovery_request.sv rtl/host/bal_recovery_response.sv
             rtl/host/bal_recovery_select.sv rtl/host/bal_recovery_timeout.sv rtl/host/bal_stats.sv
             rtl/top/bal_code_table.sv
             rtl/check/bal_check_pkg.sv rtl/check/bal_fifo_chk.sv rtl/check/bal_stats_chk.sv rtl/check/bal_job_queue_model.sv
             rtl/check/bal_job_ladder_chk.sv rtl/check/bal_job_record_chk.sv rtl/check/bal_job_sequencer_chk.sv
             rtl/check/bal_job_invariant_chk.sv
             rtl/check/bal_job_table_chk.sv
             rtl/check/bal_recovery_chk.sv dv/unit/host/bal_host_tb.sv)
    ;;
  encoder)
    top=bal_encoder_tb
    parameters=(-GBUILD=$build_value)
    units=(bal_encoder_setup bal_encoder_unpack bal_encoder_output bal_encoder_chain)
    sources=(rtl/pkg/bal_pkg.sv rtl/enc/bal_encoder_pkg.sv rtl/common/bal_fifo.sv rtl/common/bal_ram_1r1w.sv
             rtl/macros/*.sv rtl/enc/bal_encoder_accum.sv rtl/enc/bal_encoder_accum_row.sv rtl/enc/bal_encoder_control.sv rtl/enc/bal_encoder.sv
             rtl/check/bal_fifo_chk.sv
             dv/unit/encoder/bal_encoder_tb.sv)
    dpi=(dv/unit/encoder/bal_encoder_dpi.c)
    # Leave out bal_encoder_chk, because it probes nets inside the output
    # stage and the chain that the netlists no longer have
    ;;
  core)
    top=bal_core_tb
    parameters=(-GBUILD_SEL=$build_value)
    units=(bal_output bal_loader_fetch)
    sources=(rtl/pkg/bal_pkg.sv rtl/core/bal_core_pkg.sv rtl/core/bal_slot_pkg.sv rtl/common/bal_fifo.sv
             rtl/common/bal_ram_1r1w.sv rtl/macros/*.sv rtl/common/bal_ram_sp.sv)
    for file in rtl/cnp/*_pkg.sv; do
      [ -f "$file" ] && sources+=("$file")
    done
    for file in rtl/cnp/*.sv rtl/core/*.sv; do
      case $file in
        *_pkg.sv | rtl/core/bal_output.sv | rtl/core/bal_loader_fetch.sv) ;;
        *) sources+=("$file") ;;
      esac
    done
    sources+=(rtl/check/bal_fifo_chk.sv rtl/check/bal_vnp_chk.sv rtl/check/bal_cnp_chk.sv rtl/check/bal_cnp_context_chk.sv rtl/check/bal_core_chk.sv
              rtl/check/bal_iter_ctrl_chk.sv rtl/check/bal_loader_chk.sv rtl/check/bal_output_chk.sv rtl/check/bal_first_edge.sv
              dv/unit/core/bal_core_tb.sv)
    dpi=(dv/unit/core/bal_core_dpi.c)
    cpp=(dv/tb/bal_tb_coverage.cpp)
    hier=(--hierarchical dv/verilator/bal_sim.vlt)
    ;;
  *)
    echo "bal_gls_bench: no bench $bench"
    exit 2
    ;;
esac

# Use the platform's Verilog cell models only with GLS_CELL_MODELS=platform,
# because Verilator 5.052 lets one UDP flop with asynchronous set and reset
# (DFFASRHQNx1) sample another's new value at the same clock edge
# (bal_udp_order.sh shows it).
cell_models=${GLS_CELL_MODELS:-liberty}

# Flatten each netlist over the cells' Liberty functions, renamed where a
# shell stands in for the unit
netlists=()
for unit in "${units[@]}"; do
  netlist=$results/${unit}_$build/base/1_2_yosys.v
  if [ ! -f "$netlist" ]; then
    echo "bal_gls_bench: no netlist $netlist"
    exit 1
  fi
  module=$(sed -n 's/^module \([a-z_0-9]*\)(.*/\1/p' "$netlist")
  case $unit in
    bal_vnp | bal_ecn_*) name=${unit}_netlist ;;
    *) name=$module ;;
  esac
  if [ "$cell_models" = platform ]; then
    sed "s/^module $module(/module $name(/" "$netlist" > "$out/$unit.v"
    netlists+=("$out/$unit.v")
    continue
  fi
  gls_flatten_script "$netlist" "$module" "$name" "$out/$unit.v" keep "$macros"
  if ! yosys -q "${gls_script[@]}" > "$out/$unit.yosys.log" 2>&1; then
    echo "bal_gls_bench: $unit did not flatten, see $out/$unit.yosys.log"
    exit 3
  fi
  netlists+=("$out/$unit.v")
done
if [ "$cell_models" = platform ]; then
  netlists+=("$FLOW_HOME"/platforms/asap7/verilog/stdcell/*RVT*.v)
fi
echo "== $bench bench, BUILD=$build, netlists of ${units[*]} over $cell_models cell models"

# Build the reference model
mkdir -p "$out/model"
objects=()
vltstd="$(verilator --getenv VERILATOR_ROOT)/include/vltstd"
for source in "$root"/dv/model/bal_model_*.c "${dpi[@]/#/$root/}"; do
  case $source in *_test.c) continue ;; esac
  object="$out/model/$(basename "${source%.c}").o"
  gcc -std=gnu11 -O2 -fPIC -Wall -I"$root/dv/model" -I"$vltstd" -c "$source" -o "$object"
  objects+=("$object")
done
rm -f "$out/model/libbal_model.a"
ar rcs "$out/model/libbal_model.a" "${objects[@]}"

# Compile the bench around the netlists
# The host and core benches set parameters on units whose netlists no longer
# have them, hence -Wno-PINNOTFOUND.
compile_bench() {
  rm -rf "$out/obj"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
    --x-assign unique --x-initial unique -j 2 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    --Mdir "$out/obj" --top-module $top "${parameters[@]}" "${hier[@]}" \
    "${sources[@]}" "${netlists[@]}" "${cpp[@]}" \
    "$out/model/libbal_model.a" -LDFLAGS -lm > "$out/verilator.log" 2>&1
}

# Compile a second time after a failure, because Verilator 5.052 can convert
# one hierarchical block twice at once under a parallel make
echo "== verilator"
cd "$root"
if ! compile_bench && ! { echo "== verilator, second attempt"; compile_bench; }; then
  grep -m 20 '%Error' "$out/verilator.log" || tail -20 "$out/verilator.log"
  echo "BUILD FAILED: $bench bench on netlists, see $out/verilator.log"
  exit 3
fi

# Run from random initial state
echo "== simulation, SEED=$seed"
set +e
"$out/obj/V$top" +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 2>&1 | tee "$out/sim.log"
status=${PIPESTATUS[0]}
set -e

# Fail on a missing result line, a failed check or an assertion
result=$(grep -E "^(RESULT: )?[0-9]+ passed, [0-9]+ failed" "$out/sim.log" | tail -1)
if [ -z "$result" ]; then
  echo "bal_gls_bench: no result line from the $bench bench"
  exit 1
fi
if [ "$(echo "$result" | sed -E 's/.* ([0-9]+) failed.*/\1/')" -ne 0 ] && [ "$status" -eq 0 ]; then
  status=1
fi
if grep -q "Assertion failed" "$out/sim.log" && [ "$status" -eq 0 ]; then
  status=1
fi
exit "$status"
