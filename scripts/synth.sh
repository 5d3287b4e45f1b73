#!/usr/bin/env bash
# Design synthesis and slow corner timing (config file and top module as optional arguments)
set -euo pipefail

out=$(mkdir -p "$1" && cd "$1" && pwd)
root=$(cd "$(dirname "$0")/.." && pwd)
config=${2:-$root/syn/config.mk}
top=${3:-mrl_top}
flow=$out/flow
netlist=$flow/results/ihp-sg13g2/$top/base/1_2_yosys.v
export MRL_TOP=$top
export MRL_SDC=${MRL_SDC:-$(dirname "$config")/constraint.sdc}
cores=${NUM_CORES:-$(nproc)}
export TMPDIR=/tmp
export PLATFORM_DIR=$FLOW_HOME/platforms/ihp-sg13g2
start=$(date +%s)

# Synthesize with the OpenROAD flow, which skips this step while its inputs are unchanged
echo "synth: yosys through the OpenROAD flow in $flow (log $out/flow.log)"
mkdir -p "$flow"
if ! make -C "$flow" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" \
    WORK_HOME="$flow" NUM_CORES="$cores" synth > "$out/flow.log" 2>&1; then
  echo "synth: FAILED, see $out/flow.log"
  grep -E 'ERROR|Error' "$out/flow.log" | head -20
  exit 1
fi
cp "$flow/reports/ihp-sg13g2/$top/base/synth_stat.txt" "$out/synth_stat.txt"
echo "synth: netlist $netlist after $(( $(date +%s) - start )) s"

# Time the netlist as mapped
echo "synth: OpenSTA at the slow corner, no wires and ideal clock"
mkdir -p "$out/sta"
MRL_NETLIST=$netlist MRL_REPORTS=$out/sta sta -no_splash -exit "$root/syn/sta.tcl" > "$out/sta.log" 2>&1 \
  || { echo "synth: FAILED, see $out/sta.log"; exit 1; }
grep '^sta:' "$out/sta.log"
cat "$out/sta/summary.rpt"
[ -f "$out/sta/windows.rpt" ] && cat "$out/sta/windows.rpt"

# Time it again after buffering
echo "synth: OpenROAD repair_design and the same checks"
mkdir -p "$out/repair"
MRL_NETLIST=$netlist MRL_REPORTS=$out/repair openroad -no_splash -exit "$root/syn/repair.tcl" > "$out/repair.log" 2>&1 \
  || { echo "synth: FAILED, see $out/repair.log"; exit 1; }
grep '^repair:' "$out/repair.log"
cat "$out/repair/summary.rpt"
[ -f "$out/repair/windows.rpt" ] && cat "$out/repair/windows.rpt"

# Name the verdict
failing=$(awk '/^setup_endpoints_failing/ {print $2}' "$out/repair/summary.rpt")
if [ "$failing" -gt 0 ]; then
  echo "synth: setup NOT met at $failing endpoints after buffering, see $out/repair/tight_endpoints.rpt"
else
  echo "synth: setup met after buffering"
fi

# Fail on a stamp window that is missed or not found in either timing
windows_failing=0
for step in sta repair; do
  count=$(awk '/^window_bounds_failing/ {print $2}' "$out/$step/summary.rpt")
  windows_failing=$(( windows_failing + ${count:-0} ))
done
if [ "$windows_failing" -gt 0 ]; then
  echo "synth: stamp windows NOT met, $windows_failing bounds missed or missing, see windows.rpt"
elif [ -f "$out/repair/windows.rpt" ]; then
  echo "synth: stamp windows met"
fi

echo "synth: done in $(( $(date +%s) - start )) s, reports in $out"
[ "$windows_failing" -eq 0 ] || exit 1
