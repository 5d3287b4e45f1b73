#!/usr/bin/env python3
"""Print the cell count of every module in a Yosys statistics report of mrl_fft."""

import re
import sys


def read_counts(path):
    counts = {}
    module = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            header = re.match(r"^=== (.+) ===$", line.strip())
            if header:
                module = header.group(1)
                continue
            cells = re.match(r"^\s*(\d+)\s+\S+\s+cells$", line)
            if module and cells and module not in counts:
                counts[module] = int(cells.group(1))

            # Take the top line of the hierarchy, which counts every submodule
            total = re.match(r"^\s*(\d+)\s+\S+\s+mrl_fft$", line)
            if module == "design hierarchy" and total and "design" not in counts:
                counts["design"] = int(total.group(1))
    return counts


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: synth_cells.py SYNTH_STAT")
    try:
        counts = read_counts(sys.argv[1])
    except OSError as error:
        sys.exit(f"fft: FAILED, cannot read the statistics: {error}")

    # Refuse a report without the totals, rather than print a partial count
    if "design" not in counts or "mrl_fft" not in counts:
        sys.exit(f"fft: FAILED, no design or mrl_fft total in {sys.argv[1]}")

    twiddle = 0
    for module, cells in counts.items():
        if module in ("design", "design hierarchy"):
            continue
        print(f"fft: {cells:8d} cells in {module}")
        if module.startswith("mrl_fft_twiddle_mult"):
            twiddle += cells
    print(f"fft: {twiddle:8d} cells in the twiddle multipliers")
    print(f"fft: {counts['design']:8d} cells in mrl_fft with every submodule")


if __name__ == "__main__":
    main()
