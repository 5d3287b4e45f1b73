#!/usr/bin/env python3
# Resampler correlation loss check

import sys

import numpy as np

INPUTS = 16368
OUTPUTS = 2048
CHIPS = 1023
DELAYS = 512
SHORT_BUDGET_DB = 0.01


def ca_code(taps=(2, 6)):
    g1 = [1] * 10
    g2 = [1] * 10
    chips = []
    for _ in range(CHIPS):
        chips.append(g1[9] ^ g2[taps[0] - 1] ^ g2[taps[1] - 1])
        g1 = [g1[2] ^ g1[9]] + g1[:9]
        g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
    return 1.0 - 2.0 * np.array(chips, dtype=float)


def window_weights(kind):
    """Return (output index, weight) of every input, up to two outputs an input."""
    m = np.arange(INPUTS)
    if kind == "ideal":
        # Give input m the span m - 0.5 to m + 0.5 and split it at a window edge by its overlap
        span = CHIPS / 128.0
        start = np.floor((m - 0.5) / span).astype(int)
        share = np.clip((start + 1) * span - (m - 0.5), 0.0, 1.0)
        return [(start % OUTPUTS, share), ((start + 1) % OUTPUTS, 1.0 - share)]
    first = (128 * m) // CHIPS
    weight = np.ones(INPUTS)
    if kind == "scaled":
        weight[first % 128 == 127] = 8.0 / 7.0
    return [(first, weight)]


def replica(code, lag):
    k = (np.arange(OUTPUTS) - lag) % OUTPUTS
    return code[((2 * k + 1) * CHIPS) // 4096]


def loss_db(code, signal, kind):
    """Loss of the best lag against the matched filter at the input rate."""
    parts = window_weights(kind)
    outputs = np.zeros(OUTPUTS)
    for index, weight in parts:
        outputs += np.bincount(index, weights=weight * signal, minlength=OUTPUTS)
    spectrum = np.fft.fft(outputs)
    correlation = np.fft.ifft(spectrum * np.conj(np.fft.fft(replica(code, 0)))).real
    best_lag = int(np.argmax(np.abs(correlation)))
    best = -1.0
    for lag in (best_lag - 1, best_lag, best_lag + 1):
        lag %= OUTPUTS
        r = replica(code, lag)
        effective = np.zeros(INPUTS)
        for index, weight in parts:
            effective += weight * r[index]
        snr = np.sum(effective * signal) ** 2 / np.sum(effective * effective)
        best = max(best, snr)
    return 10.0 * np.log10(best / np.sum(signal * signal))


def main():
    code = ca_code()
    rng = np.random.default_rng(20261220)
    delays = rng.uniform(0.0, INPUTS, DELAYS)
    m = np.arange(INPUTS)
    results = {"as built": [], "scaled": [], "ideal": []}
    print(f"fe.resampler_loss: {DELAYS} code delays of PRN 1, noise-free, no Doppler")
    for count, delay in enumerate(delays, 1):
        chip = np.floor((m - delay) * CHIPS / INPUTS).astype(int) % CHIPS
        signal = code[chip]
        results["as built"].append(loss_db(code, signal, "built"))
        results["scaled"].append(loss_db(code, signal, "scaled"))
        results["ideal"].append(loss_db(code, signal, "ideal"))
        if count % 128 == 0:
            print(f"fe.resampler_loss: {count} of {DELAYS} delays done")

    for name, values in results.items():
        values = np.array(values)
        print(f"- figure: {name}, loss mean {-values.mean():.4f} dB, worst {-values.min():.4f} dB")
    built = np.array(results["as built"])
    scaled = np.array(results["scaled"])
    ideal = np.array(results["ideal"])
    short = scaled - built
    windows = ideal - built
    print(f"- figure: short outputs at unit weight against 8/7, mean {short.mean():.4f} dB, "
          f"worst {short.max():.4f} dB")
    print(f"- figure: whole-input windows against fractional windows, mean {windows.mean():.4f} dB, "
          f"worst {windows.max():.4f} dB")

    if not (np.all(np.isfinite(short)) and np.all(np.isfinite(windows))):
        print("FAIL fe.resampler_loss: a loss could not be computed")
        return 1
    if short.max() > SHORT_BUDGET_DB:
        print(f"FAIL fe.resampler_loss: short outputs cost {short.max():.4f} dB, "
              f"budget {SHORT_BUDGET_DB} dB")
        return 1
    print("PASS fe.resampler_loss")
    return 0


if __name__ == "__main__":
    sys.exit(main())
