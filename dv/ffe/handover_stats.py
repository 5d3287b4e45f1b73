#!/usr/bin/env python3
# Handover rate with 95% intervals, from the logs of ffe.handover_rate and ffe.handover_stats

import math
import re
import sys

Z_95 = 1.959964
TARGET = "make test-ffe-stats"


def wilson(passed, count):
    """Wilson score interval of a binomial proportion at 95%."""
    rate = passed / count
    scale = 1.0 + Z_95 * Z_95 / count
    centre = (rate + Z_95 * Z_95 / (2 * count)) / scale
    half = Z_95 * math.sqrt(rate * (1.0 - rate) / count + Z_95 * Z_95 / (4 * count * count)) / scale
    return centre - half, centre + half


def mcnemar(only_first, only_second):
    """Exact two-sided p-value of the discordant pairs of two paired tests."""
    total = only_first + only_second
    if total == 0:
        return 1.0
    tail = sum(math.comb(total, k) for k in range(min(only_first, only_second) + 1)) / 2.0**total
    return min(1.0, 2.0 * tail)


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        sys.exit(f"FAIL ffe.stats_report: cannot read {path}: {error}")


def find(pattern, text, what):
    found = re.search(pattern, text, re.M)
    if not found:
        sys.exit(f"FAIL ffe.stats_report: no {what} in the log")
    return found


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: handover_stats.py <handover_rate log> <handover_stats log>")
    fixed = read(sys.argv[1])
    fresh = read(sys.argv[2])
    print("ffe: summing the handover figures")

    fixed_figure = find(r"^- figure: 42 dB-Hz, (\d+) of (\d+) within 20 Hz", fixed,
                        "fixed-seed figure")
    fixed_verdict = find(r"^(PASS|FAIL) ffe\.handover_rate.*$", fixed, "handover_rate result")
    seed = find(r"^- seed (\d+), (\d+) trials", fresh, "seed line")
    shipped = find(r"^- figure: shipped estimate, 42 dB-Hz, (\d+) of (\d+) within 20 Hz", fresh,
                   "shipped-estimate figure")
    product = find(r"^- figure: summed products, 42 dB-Hz, (\d+) of (\d+) within 20 Hz", fresh,
                   "summed-product figure")
    discordant = find(r"^- figure: (\d+) trials within 20 Hz only with the shipped estimate, "
                      r"(\d+) only with the summed products", fresh, "discordant count")
    fresh_verdict = find(r"^(PASS|FAIL) ffe\.handover_stats.*$", fresh, "handover_stats result")

    rows = [
        ("fixed seed, shipped estimate (ffe.handover_rate)", fixed_figure),
        (f"seed {seed.group(1)}, shipped estimate (ffe.handover_stats)", shipped),
        (f"seed {seed.group(1)}, summed products (model)", product),
    ]
    for label, figure in rows:
        passed, count = int(figure.group(1)), int(figure.group(2))
        if count == 0:
            sys.exit(f"FAIL ffe.stats_report: no trials in {label}")
        low, high = wilson(passed, count)
        print(f"- figure: {label}: {passed} of {count} within 20 Hz at 42 dB-Hz, "
              f"{100.0 * passed / count:.1f}%, 95% Wilson interval {100.0 * low:.1f}% to "
              f"{100.0 * high:.1f}% ({TARGET})")
    only_shipped, only_product = int(discordant.group(1)), int(discordant.group(2))
    print(f"- figure: {only_shipped} trials only with the shipped estimate, {only_product} only with "
          f"the summed products, exact McNemar p = {mcnemar(only_shipped, only_product):.3f}")
    print(fixed_verdict.group(0))
    print(fresh_verdict.group(0))
    return 0 if fresh_verdict.group(1) == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
