#!/usr/bin/env bash
# Run every SymbiYosys job under formal/ and fail unless each one passes
set -u
out=${1:-build/formal}
mkdir -p "$out"
export TMPDIR=/tmp
jobs_max=${FORMAL_JOBS:-$(nproc)}
passed=0
failed=0

shopt -s nullglob
jobs=(formal/*/*.sby)
if [ ${#jobs[@]} -eq 0 ]; then
  echo "formal: FAILED, no proof jobs found"
  exit 1
fi

# Build the equivalence miter of each surviving mutant in formal/mutants/proofs.tsv
if ! ids=$(python3 formal/mutants/miter.py list); then
  echo "FAIL formal.mutants: the proof table could not be read"
  failed=$((failed + 1))
  ids=""
fi
for id in $ids; do
  echo "formal: building the miter of mutant $id"
  rm -rf "$out/mutant_$id"
  if python3 formal/mutants/miter.py prepare --id "$id" --out "$out" >"$out/mutant_$id.prepare.log" 2>&1; then
    jobs+=("$out/mutant_$id.sby")
  else
    echo "FAIL formal.mutant_$id: $(tail -1 "$out/mutant_$id.prepare.log")"
    failed=$((failed + 1))
  fi
done

# Run one job and leave its result line beside its folder
run_job() {
  local job=$1 name start
  name=$(basename "$job" .sby)
  start=$SECONDS
  if sby -f -d "$out/$name" "$job" >"$out/$name.log" 2>&1 && grep -q "DONE (PASS" "$out/$name.log"; then
    echo "PASS formal.$name ($((SECONDS - start)) s)" | tee "$out/$name.result"
  else
    echo "FAIL formal.$name: $(grep -E 'DONE|ERROR|FAIL' "$out/$name.log" | tail -1)" | tee "$out/$name.result"
  fi
}

# Start the jobs FORMAL_JOBS at a time and print each result as it ends
echo "formal: running ${#jobs[@]} jobs, $jobs_max at a time"
for job in "${jobs[@]}"; do
  rm -f "$out/$(basename "$job" .sby).result"
done
for job in "${jobs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  echo "formal: running $job"
  run_job "$job" &
done
wait

# Count a job that left no result line as failed
for job in "${jobs[@]}"; do
  name=$(basename "$job" .sby)
  if grep -q "^PASS " "$out/$name.result" 2>/dev/null; then
    passed=$((passed + 1))
  else
    [ -s "$out/$name.result" ] || echo "FAIL formal.$name: no result"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
