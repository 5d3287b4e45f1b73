#!/usr/bin/env python3
# Lock detector reset thresholds

import argparse
import math
import re
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent
HEADER = ROOT / "include" / "mrl_regs.h"

# Reset profile and the two levels the thresholds stand for
DUMP_SECONDS = 1e-3
WINDOW = 20
DECLARE_DBHZ = 35.0
LOSE_DBHZ = DECLARE_DBHZ - 6.0
ONE = 1 << 15

# Draws of the power ratio, in chunks to bound the memory
DRAWS = 10_000_000
CHUNK = 1_000_000
SEED = 20261220


def snr(dbhz):
    return 0.0 if dbhz is None else 10.0 ** (dbhz / 10.0) * DUMP_SECONDS


def phase_ratio_mean(dbhz):
    """Mean of (I^2 - Q^2) / (I^2 + Q^2) for a locked carrier, in closed form."""
    gamma = snr(dbhz)
    return 1.0 - (1.0 - math.exp(-gamma)) / gamma


def power_ratio_mean(dbhz):
    """Mean of the narrow-band to wide-band power ratio of a dump pair, by seeded draws."""
    rng = np.random.default_rng(SEED)
    amplitude = math.sqrt(2.0 * snr(dbhz))
    total = 0.0
    for _ in range(DRAWS // CHUNK):
        i1 = amplitude + rng.standard_normal(CHUNK)
        q1 = rng.standard_normal(CHUNK)
        i2 = amplitude + rng.standard_normal(CHUNK)
        q2 = rng.standard_normal(CHUNK)
        a1, b1 = np.abs(i1), np.sign(i1) * q1
        a2, b2 = np.abs(i2), np.sign(i2) * q2
        narrow = (a1 + a2) ** 2 + (b1 + b2) ** 2
        wide = i1 * i1 + q1 * q1 + i2 * i2 + q2 * q2
        total += float(np.sum(narrow / wide))
    return total / DRAWS


def q15(value):
    return int(math.floor(value * ONE + 0.5))


def header_value(defines, name):
    if name not in defines:
        sys.exit(f"lock_thresholds: FAILED, {name} is missing from {HEADER.relative_to(ROOT)}")
    return defines[name]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true", help="compare with the reset values of the header")
    args = parser.parse_args()

    # Derive the four thresholds
    print(f"lock_thresholds: {DUMP_SECONDS * 1e3:.0f} ms dumps, windows of {WINDOW}, "
          f"declare at {DECLARE_DBHZ:.0f} dB-Hz, lose at {LOSE_DBHZ:.0f} dB-Hz")
    lock_threshold = q15(phase_ratio_mean(DECLARE_DBHZ))
    lock_lose = q15(phase_ratio_mean(LOSE_DBHZ))
    print(f"lock_thresholds: phase lock ratio {lock_threshold} to declare, {lock_lose} to lose")
    cn0_threshold = q15(power_ratio_mean(DECLARE_DBHZ))
    cn0_lose = q15(power_ratio_mean(LOSE_DBHZ))
    print(f"lock_thresholds: power ratio {cn0_threshold} to declare, {cn0_lose} to lose ({DRAWS} draws)")
    print(f"lock_thresholds: noise alone gives a power ratio of {q15(power_ratio_mean(None))}")
    words = {
        "MRL_LOOP_LOCK_CONFIG_RESET": (lock_threshold << 16) | WINDOW,
        "MRL_LOOP_CN0_CONFIG_RESET": (cn0_threshold << 16) | WINDOW,
        "MRL_LOOP_LOSE_CONFIG_RESET": (cn0_lose << 16) | lock_lose,
    }
    for name, value in words.items():
        print(f"lock_thresholds: {name} 0x{value:08X}")
    if not args.check:
        return 0

    # Compare with the header
    defines = {}
    for line in HEADER.read_text().splitlines():
        match = re.fullmatch(r"#define (MRL_\w+) (0x[0-9A-Fa-f]+|\d+)u", line.strip())
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    failed = 0
    for name, value in words.items():
        found = header_value(defines, name)
        if found != value:
            print(f"FAIL lock_thresholds.{name}: header 0x{found:08X}, derived 0x{value:08X}")
            failed += 1
    if failed:
        return 1
    print("lock_thresholds: header reset values match the derivation")
    return 0


if __name__ == "__main__":
    sys.exit(main())
