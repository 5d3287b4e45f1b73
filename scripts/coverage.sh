#!/usr/bin/env bash
# RTL line and branch coverage
set -u
out=${1:-build/coverage}
cov_flags="--coverage-line --coverage-user"
base_flags='--binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style -CFLAGS "-O1"'
benches=(acq top corr fft loop ffe e2e)
status=0

# Start from an empty folder
rm -rf "$out"
mkdir -p "$out/dat" "$out/logs"
start_all=$(date +%s)

# Build and run one bench with coverage into its own folder
run_bench() {
  local bench=$1
  local upper=${bench^^}
  local log=$out/logs/$bench.log
  local extra=()
  case $bench in
    acq) extra=("ACQ_SIM_FLAGS=$base_flags $cov_flags") ;;
  esac
  make --no-print-directory "test-$bench" "${upper}_BUILD=$out/$bench" \
    "COVERAGE_FLAGS=$cov_flags" "COVERAGE_DIR=$out/dat" "${extra[@]}" >"$log" 2>&1
}

# Check whether Verilator still misses arms that return from a function
echo "coverage: building the return probe"
if ! verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style $cov_flags --top-module return_probe \
    -Mdir "$out/probe" dv/coverage/return_probe.sv >"$out/logs/probe.log" 2>&1 ||
  ! "$out/probe/Vreturn_probe" "+verilator+coverage+file+$out/probe/coverage.dat" >>"$out/logs/probe.log" 2>&1; then
  echo "FAIL coverage.probe: the return probe did not build or run"
  exit 1
fi

# Run the benches in parallel, COVERAGE_JOBS at a time
jobs_max=${COVERAGE_JOBS:-2}
echo "coverage: running ${benches[*]} into $out, $jobs_max at a time"
rm -f coverage.dat
pids=()
for bench in "${benches[@]}"; do
  (
    begin=$(date +%s)
    run_bench "$bench"
    rc=$?
    echo "coverage: bench $bench finished with exit $rc in $(( $(date +%s) - begin )) s"
    exit $rc
  ) &
  pids+=("$!:$bench")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    sleep 2
  done
done
for entry in "${pids[@]}"; do
  wait "${entry%%:*}"
  rc=$?
  bench=${entry#*:}
  log=$out/logs/$bench.log
  results=$(grep -cE '^(PASS|FAIL) ' "$log")
  unexpected=$(grep -E '^FAIL ' "$log" | awk '{sub(":$", "", $2); print $2}' | while read -r name; do
    grep -qxE "[[:space:]]*\\* - \`\`${name//./\\.}\`\`[[:space:]]*" doc/known_issues.rst || echo "$name"
  done)
  if [ "$results" -eq 0 ] || [ -n "$unexpected" ] || { [ "$rc" -ne 0 ] && ! grep -qE '^FAIL ' "$log"; }; then
    echo "FAIL coverage.$bench: bench failed under coverage (exit $rc), see $log"
    grep -E '^FAIL ' "$log" | sed 's/^/   /'
    status=1
  else
    echo "coverage: bench $bench ran $results tests, failures only where the known issues list them"
  fi
done

# Collect the acq data, written into the working folder because its bench has no file hook
if [ -f coverage.dat ]; then
  mv coverage.dat "$out/dat/acq.dat"
fi

# Check that every bench left data
for bench in "${benches[@]}"; do
  if ! ls "$out/dat/$bench"*.dat >/dev/null 2>&1; then
    echo "FAIL coverage.$bench: no coverage data written"
    status=1
  fi
done

# Merge the runs and write the lcov file and the annotated sources
echo "coverage: merging $(ls "$out"/dat/*.dat 2>/dev/null | wc -l) data files"
if ! verilator_coverage --write "$out/merged.dat" "$out"/dat/*.dat >"$out/logs/merge.log" 2>&1; then
  echo "FAIL coverage.merge: verilator_coverage could not merge the data"
  exit 1
fi
verilator_coverage --write-info "$out/coverage.info" "$out/merged.dat" >>"$out/logs/merge.log" 2>&1
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >>"$out/logs/merge.log" 2>&1

# Summarize the RTL figures against the 90 % target
python3 scripts/coverage_report.py --data "$out/merged.dat" --info "$out/coverage.info" \
  --exclude dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt \
  --known-issues doc/known_issues.rst \
  --probe "$out/probe/coverage.dat" --probe-source dv/coverage/return_probe.sv --target 90 --out "$out" \
  | tee "$out/logs/report.log"
report_rc=${PIPESTATUS[0]}

# Let a missed figure listed in the known issues stand without failing the run
while read -r name; do
  if grep -qxE "[[:space:]]*\\* - \`\`${name//./\\.}\`\`[[:space:]]*" doc/known_issues.rst; then
    echo "coverage: $name is a known issue"
  else
    status=1
  fi
done < <(grep -E '^FAIL ' "$out/logs/report.log" | awk '{sub(":$", "", $2); print $2}')
if [ "$report_rc" -ne 0 ] && ! grep -qE '^FAIL ' "$out/logs/report.log"; then
  echo "FAIL coverage.report: the report ended with exit $report_rc and no result"
  status=1
fi

echo "coverage: finished in $(( $(date +%s) - start_all )) s with exit $status"
exit $status
