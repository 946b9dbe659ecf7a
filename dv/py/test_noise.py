#!/usr/bin/env python3
import argparse
import sys

import numpy as np
from scipy import stats

MIN_SAMPLES = 100_000
VARIANCE_TOLERANCE = 0.02
ALPHA = 1e-3


def load(path):
    try:
        table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    except OSError as error:
        sys.exit(f"FAIL cannot read {path}: {error}")
    if table.shape[0] == 0 or table.shape[1] != 3:
        sys.exit(f"FAIL {path}: expected lines of 'snr noise_i noise_q'")
    return table


def check_level(snr, samples):
    sigma = 8192.0 * 10.0 ** (-snr / 2000.0)
    count = samples.size
    variance = samples.var()
    ratio = variance / sigma**2
    mean_limit = 4.0 * sigma / np.sqrt(count)
    normal = stats.normaltest(samples / sigma)
    shape = stats.kstest(samples / sigma, "norm")
    failures = []
    if count < MIN_SAMPLES:
        failures.append(f"{count} samples, need {MIN_SAMPLES}")
    if abs(ratio - 1.0) > VARIANCE_TOLERANCE:
        failures.append(f"variance ratio {ratio:.4f}")
    if abs(samples.mean()) > mean_limit:
        failures.append(f"mean {samples.mean():.2f} beyond {mean_limit:.2f}")
    if normal.pvalue < ALPHA:
        failures.append(f"normality p {normal.pvalue:.2e}")
    if shape.pvalue < ALPHA:
        failures.append(f"Kolmogorov-Smirnov p {shape.pvalue:.2e}")
    print(
        f"SNR {snr / 100:6.2f} dB: {count} samples, sigma {sigma:8.2f}, "
        f"variance ratio {ratio:.4f}, normality p {normal.pvalue:.3f}, KS p {shape.pvalue:.3f}"
    )
    return failures


def main():
    parser = argparse.ArgumentParser(description="Statistics of noise samples from the RTL")
    parser.add_argument("samples", help="file of lines 'snr_in_0.01dB noise_i noise_q'")
    args = parser.parse_args()

    table = load(args.samples)
    failed = False
    levels = np.unique(table[:, 0])
    if levels.size < 2:
        print("FAIL samples cover fewer than two SNRs")
        failed = True
    for snr in levels:
        rows = table[table[:, 0] == snr]
        samples = rows[:, 1:].astype(float).ravel()
        for failure in check_level(int(snr), samples):
            print(f"FAIL SNR {snr / 100:.2f} dB: {failure}")
            failed = True
    if failed:
        sys.exit(1)
    print("PASS test_noise")


if __name__ == "__main__":
    main()
