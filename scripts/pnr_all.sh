#!/usr/bin/env bash
# Layout of every unit, several at once
set -uo pipefail

out=$(mkdir -p "${1:?usage: pnr_all.sh OUT_DIR UNIT...}" && cd "$1" && pwd)
shift
units=("$@")
root=$(cd "$(dirname "$0")/.." && pwd)
total_cores=$(nproc)

# Share the cores between the runs unless the caller set both figures
jobs=${PNR_JOBS:-}
if [ -z "$jobs" ]; then
  jobs=$(( total_cores / 2 ))
  [ "$jobs" -gt 4 ] && jobs=4
  [ "$jobs" -lt 1 ] && jobs=1
fi
cores=${NUM_CORES:-}
if [ -z "$cores" ]; then
  cores=$(( total_cores / jobs ))
  [ "$cores" -lt 1 ] && cores=1
fi
if [ "${#units[@]}" -eq 0 ]; then
  echo "pnr: no unit named"
  exit 1
fi

echo "pnr: ${#units[@]} units, $jobs at a time with $cores cores each, logs in $out/<unit>.log"
start=$(date +%s)

# Start each unit as a slot frees up
declare -A pid_unit=()
declare -A unit_rc=()
for unit in "${units[@]}"; do
  while [ "${#pid_unit[@]}" -ge "$jobs" ]; do
    wait -n -p done_pid
    rc=$?
    unit_rc[${pid_unit[$done_pid]}]=$rc
    echo "pnr: ${pid_unit[$done_pid]} ended with exit code $rc after $(( $(date +%s) - start )) s"
    unset "pid_unit[$done_pid]"
  done
  echo "pnr: $unit started at $(date -u +%H:%M:%S)"
  NUM_CORES=$cores "$root/scripts/pnr.sh" "$unit" "$out/$unit" >"$out/$unit.log" 2>&1 &
  pid_unit[$!]=$unit
done
while [ "${#pid_unit[@]}" -gt 0 ]; do
  wait -n -p done_pid
  rc=$?
  unit_rc[${pid_unit[$done_pid]}]=$rc
  echo "pnr: ${pid_unit[$done_pid]} ended with exit code $rc after $(( $(date +%s) - start )) s"
  unset "pid_unit[$done_pid]"
done

# Print each unit's report, then one line per unit
failed=0
for unit in "${units[@]}"; do
  echo ""
  echo "pnr: ==== $unit ===="
  sed -n '/^pnr_report: /,$p' "$out/$unit.log"
done
echo ""
printf '%-12s %-6s %s\n' unit result verdict | tee "$out/summary.txt"
for unit in "${units[@]}"; do
  rc=${unit_rc[$unit]}
  verdict=$(grep -E '^pnr_report: (FAILED|every target met)' "$out/$unit.log" | tail -1 | sed 's/^pnr_report: //')
  stopped=$(grep -E '^pnr: .* stopped in ' "$out/$unit.log" | tail -1 | sed 's/^pnr: //')
  [ -n "$stopped" ] && verdict="$stopped; $verdict"
  [ -z "$verdict" ] && verdict="no report, see $out/$unit.log"
  if [ "$rc" -eq 0 ]; then
    result=pass
  else
    result=FAIL
    failed=$(( failed + 1 ))
  fi
  printf '%-12s %-6s %s\n' "$unit" "$result" "$verdict" | tee -a "$out/summary.txt"
done
echo ""
echo "pnr: $(( ${#units[@]} - failed )) of ${#units[@]} units met every target in $(( $(date +%s) - start )) s"
[ "$failed" -eq 0 ]
