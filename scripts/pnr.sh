#!/usr/bin/env bash
# Unit layout through the OpenROAD flow
set -uo pipefail

unit=${1:?usage: pnr.sh UNIT OUT_DIR}
out=$(mkdir -p "${2:?usage: pnr.sh UNIT OUT_DIR}" && cd "$2" && pwd)
root=$(cd "$(dirname "$0")/.." && pwd)
cores=${NUM_CORES:-$(nproc)}
log=$out/flow.log
times=$out/stage_times.txt
export TMPDIR=/tmp

# Run the flow one stage at a time so a failure names its stage
echo "pnr: $unit on IHP SG13G2 in $out with $cores cores (log $log)"
: >"$times"
failed=""
for stage in synth floorplan place cts grt route finish; do
  echo "pnr: $stage started at $(date -u +%H:%M:%S)"
  start=$(date +%s)
  case $stage in
    finish) export MRL_STAGE=final ;;
    *) export MRL_STAGE=$stage ;;
  esac
  if make -C "$out" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
      UNIT="$unit" WORK_HOME="$out" NUM_CORES="$cores" "$stage" >>"$log" 2>&1; then
    seconds=$(($(date +%s) - start))
    echo "$stage $seconds" >>"$times"
    echo "pnr: $stage done in $seconds s"
  else
    seconds=$(($(date +%s) - start))
    echo "$stage failed $seconds" >>"$times"
    echo "pnr: $stage FAILED after $seconds s, last errors from $log:"
    grep -E '\[ERROR|^Error|Error:' "$log" | tail -10
    failed=$stage
    break
  fi
done

# Report whatever the stages left behind
echo "pnr: reading the reports"
python3 "$root/scripts/pnr_report.py" --unit "$unit" --work "$out" --times "$times"
report=$?

if [ -n "$failed" ]; then
  echo "pnr: $unit stopped in $failed"
  exit 1
fi
exit $report
