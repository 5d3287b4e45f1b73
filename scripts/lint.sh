#!/usr/bin/env bash
# Lint a build with Verilator -Wall and slang
set -euo pipefail
list=$1
top=$2
waivers=syn/lint_waivers.vlt

python3 scripts/check_regs.py
python3 scripts/check_tts_regs.py
python3 scripts/lock_thresholds.py --check

echo "lint: verilator -Wall on $list (top $top)"
verilator --lint-only -Wall --timing "$waivers" -f "$list" --top-module "$top"

echo "lint: slang on $list (top $top)"
slang --top "$top" -f "$list" -Werror=default

echo "lint: Verible format check of every file in $list"
unformatted=0
while read -r file; do
  case $file in
    *.sv)
      if ! verible-verilog-format --verify "$file" >/dev/null 2>&1; then
        echo "lint: $file differs from verible-verilog-format output"
        unformatted=1
      fi
      ;;
  esac
done <"$list"
[ "$unformatted" -eq 0 ] || exit 1

echo "lint: $list clean"
