#!/usr/bin/env bash
# Sequential UDP ordering check
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/udp_order}
if [ -z "${FLOW_HOME:-}" ]; then
  echo "bal_udp_order: FLOW_HOME is not set"
  exit 1
fi
cells=$(ls "$FLOW_HOME"/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_*.v)
bench=$root/dv/gls/bal_udp_order_tb.sv
mkdir -p "$out"

# Count mismatches in one simulator's log
mismatches() {
  sed -n 's/^udp order: [0-9]* cycles compared, \([0-9]*\) mismatches$/\1/p' "$1"
}

# Run the bench in Icarus
echo "== icarus"
icarus=
if iverilog -g2012 -o "$out/icarus.vvp" "$bench" $cells > "$out/iverilog.log" 2>&1 &&
   vvp -n "$out/icarus.vvp" > "$out/icarus.log" 2>&1; then
  icarus=$(mismatches "$out/icarus.log")
fi
echo "icarus: ${icarus:-did not run, see $out/iverilog.log and $out/icarus.log} mismatching cycles"

# Run the bench in Verilator
echo "== verilator"
verilator_count=
rm -rf "$out/obj"
if verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --top-module bal_udp_order_tb \
     --Mdir "$out/obj" "$bench" $cells > "$out/verilator.log" 2>&1 &&
   "$out/obj/Vbal_udp_order_tb" > "$out/verilator_sim.log" 2>&1; then
  verilator_count=$(mismatches "$out/verilator_sim.log")
fi
echo "verilator: ${verilator_count:-did not run, see $out/verilator.log and $out/verilator_sim.log} mismatching cycles"

# Pass on a clean Icarus run, and report Verilator's count as it is
if [ -z "$icarus" ] || [ -z "$verilator_count" ]; then
  echo "bal_udp_order: FAIL, a simulator did not run"
  exit 1
fi
if [ "$icarus" -ne 0 ]; then
  echo "bal_udp_order: FAIL, Icarus shows the second flop out of order"
  exit 1
fi
if [ "$verilator_count" -ne 0 ]; then
  echo "bal_udp_order: PASS, Verilator $(verilator --version | cut -d' ' -f2) mis-orders DFFASRHQNx1 in $verilator_count cycles"
else
  echo "bal_udp_order: PASS, Verilator orders DFFASRHQNx1 correctly"
fi
