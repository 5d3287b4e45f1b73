#!/usr/bin/env bash
# Run the benches, collect their PASS/FAIL lines and print the totals
set -u
mkdir -p build/logs
known_list=doc/known_issues.rst
cores=$(nproc)
jobs_max=${TEST_JOBS:-$(( cores <= 2 ? cores : (cores + 2) / 3 ))}
build_jobs=${BUILD_JOBS:-$(( cores / jobs_max > 0 ? cores / jobs_max : 1 ))}
passed=0
failed=0
known=0
failed_names=()

# Start the longest benches first
longest_first=()
for bench in e2e ffe acq top loop corr fft; do
  [[ " $* " == *" $bench "* ]] && longest_first+=("$bench")
done
for bench in "$@"; do
  [[ " ${longest_first[*]} " == *" $bench "* ]] || longest_first+=("$bench")
done

# Start each bench in the background, TEST_JOBS at a time
echo "test: running ${longest_first[*]} with $jobs_max benches at a time and $build_jobs build jobs each"
declare -A pid_of
for bench in "${longest_first[@]}"; do
  (
    start=$(date +%s)
    make --no-print-directory "test-$bench" BUILD_JOBS="$build_jobs" >"build/logs/$bench.log" 2>&1
    status=$?
    echo "$status $(( $(date +%s) - start ))" >"build/logs/$bench.status"
  ) &
  pid_of[$bench]=$!
  echo "test: started bench $bench"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    sleep 2
  done
done

# Report each bench in order as it finishes
for bench in "$@"; do
  wait "${pid_of[$bench]}"
  log=build/logs/$bench.log
  read -r status seconds <"build/logs/$bench.status"
  echo "== bench $bench ($seconds s, exit $status, log $log)"
  grep -E '^(PASS|FAIL) ' "$log" | sed 's/^/   /'
  count=$(grep -cE '^(PASS|FAIL) ' "$log")

  # Treat a bench that crashed or printed no result as a failure
  if [ "$count" -eq 0 ] || { [ "$status" -ne 0 ] && ! grep -qE '^FAIL ' "$log"; }; then
    echo "FAIL $bench.run: exit $status with $count results" >>"$log"
    echo "   FAIL $bench.run: exit $status with $count results"
    tail -n 20 "$log" | sed 's/^/   | /'
  fi

  while read -r word name _; do
    name=${name%:}
    if [ "$word" = PASS ]; then
      passed=$((passed + 1))
    elif grep -qxE "[[:space:]]*\\* - \`\`${name//./\\.}\`\`[[:space:]]*" "$known_list" 2>/dev/null; then
      known=$((known + 1))
      echo "   known issue: $name"
    else
      failed=$((failed + 1))
      failed_names+=("$name")
    fi
  done < <(grep -E '^(PASS|FAIL) ' "$log")
done

echo
for name in "${failed_names[@]}"; do
  echo "unexpected failure: $name"
done
echo "$known failing tests are listed in the known issues and not counted below"
echo "$passed passed, $failed failed" | tee build/logs/test_summary.txt
[ "$failed" -eq 0 ]
