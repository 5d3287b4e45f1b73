#!/usr/bin/env bash
# Gate-level simulation of the synthesized netlist
set -euo pipefail

out=$(mkdir -p "$1" && cd "$1" && pwd)
netlist=$2
root=$(cd "$(dirname "$0")/.." && pwd)
bench=$root/dv/gate/mrl_gate_tb.v
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
srams=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
tests="first_access channel_start epoch_record pps_edge reset_outputs"
start=$(date +%s)

# Turn the register header into Verilog parameters
sed -n -E \
  -e 's/^#define (MRL_[A-Z0-9_]+) 0x([0-9A-Fa-f]+)u$/localparam [31:0] \1 = 32'"'"'h\2;/p' \
  -e 's/^#define (MRL_[A-Z0-9_]+) ([0-9]+)u$/localparam [31:0] \1 = 32'"'"'d\2;/p' \
  -e 's/^#define (MRL_[A-Z0-9_]+) \(1u << (MRL_[A-Z0-9_]+)\)$/localparam [31:0] \1 = 32'"'"'d1 << \2;/p' \
  "$root/include/mrl_regs.h" >"$out/mrl_regs.vh"
echo "gate: $(wc -l <"$out/mrl_regs.vh") register constants from include/mrl_regs.h"

if [ "$netlist" = rtl ]; then
  # Build the same bench on the RTL with Verilator
  echo "gate: Verilator build of the RTL and the bench in $out/rtl (log $out/build.log)"
  if ! (cd "$root" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -CFLAGS -O1 -j 2 -I"$out" -Mdir "$out/rtl" -f rtl/mrl_top.f "$bench" \
    --top-module mrl_gate_tb) >"$out/build.log" 2>&1; then
    echo "gate: FAILED, Verilator build, see $out/build.log"
    grep -m 20 -E '%Error' "$out/build.log" || true
    exit 1
  fi
  run=("$out/rtl/Vmrl_gate_tb")
else
  # Compile the netlist with the cell and SRAM models
  if [ ! -s "$netlist" ]; then
    echo "gate: FAILED, no netlist at $netlist (run make synth first)"
    exit 1
  fi
  echo "gate: Icarus compile of $netlist (log $out/build.log)"
  if ! iverilog -gno-specify -DFUNCTIONAL -I"$out" -s mrl_gate_tb -o "$out/gate.vvp" \
    "$bench" "$netlist" "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" "$srams"/RM_IHPSG13_*.v \
    >"$out/build.log" 2>&1; then
    echo "gate: FAILED, Icarus compile, see $out/build.log"
    grep -v 'sorry: ifnone' "$out/build.log" | head -20
    exit 1
  fi
  echo "gate: compiled after $(($(date +%s) - start)) s"
  run=(vvp -n "$out/gate.vvp")
fi

# Run the bench and require every verdict
echo "gate: simulating (log $out/sim.log)"
status=0
"${run[@]}" 2>&1 | tee "$out/sim.log" || status=$?
if [ "$status" -ne 0 ]; then
  echo "gate: FAILED, simulator exit status $status"
  exit 1
fi
missing=0
for test in $tests; do
  grep -qx "PASS gate.$test" "$out/sim.log" || { echo "gate: no PASS line for gate.$test"; missing=1; }
done
if grep -q '^FAIL' "$out/sim.log" || [ "$missing" -ne 0 ]; then
  echo "gate: FAILED after $(($(date +%s) - start)) s"
  exit 1
fi
echo "gate: passed after $(($(date +%s) - start)) s"
