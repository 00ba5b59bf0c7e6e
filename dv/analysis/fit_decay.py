#!/usr/bin/env python3
import sys

import numpy as np
from scipy.optimize import curve_fit

from fit_decay2 import survival_by_length

# Pulses of the single-qubit Cliffords in the specification's decomposition table:
# four take none, sixteen take one and four take two, 1.0 on average.
PULSE_COUNTS = {0: 4, 1: 16, 2: 4}
TOLERANCE = 0.10


def read_records(path):
    rate = None
    ended = None
    records = []
    beats = []
    pulses = {}
    with open(path) as dump:
        for line in dump:
            words = line.split()
            if not words:
                continue
            if words[0] == "rate":
                rate = float(words[1])
            elif words[0] == "end":
                ended = words[1]
            elif words[0] == "pulses":
                pulses.setdefault(int(words[1]), []).append(int(words[3]))
            else:
                beats.append(int(words[0], 16))
                if words[1] == "1":
                    records.append(beats)
                    beats = []
    if rate is None or ended != "PASSED" or beats:
        raise ValueError(f"{path}: dump incomplete or written by a failing run")
    return rate, records, pulses


# DEPOLARIZING RATE AND CLIFFORD DECAY
# A gate error is X, Y or Z with probability p in all, which leaves the Bloch vector scaled by
# lam = 1 - 4p/3. The channel commutes with every Clifford, so a Clifford with n pulses
# scales it by lam^n and the decay per Clifford is the mean of lam^n over the group.
# The recovery's pulses only scale A.
def clifford_decay(lam):
    total = sum(PULSE_COUNTS.values())
    return sum(count * lam**pulses for pulses, count in PULSE_COUNTS.items()) / total


def gate_rate(decay):
    # 4 lam^2 + 16 lam + 4 = 24 decay
    lam = (-16.0 + np.sqrt(256.0 - 16.0 * (4.0 - 24.0 * decay))) / 8.0
    return 0.75 * (1.0 - lam)


def model(m, a, p, b):
    return a * p**m + b


def main():
    if len(sys.argv) != 2:
        print("usage: fit_decay.py RECORD_DUMP")
        return 2
    rate, records, pulses = read_records(sys.argv[1])
    lengths, survived, shots = survival_by_length(records)
    if len(lengths) < 4:
        raise ValueError(f"{len(lengths)} lengths, the fit needs at least 4")
    survival = survived / shots
    sigma = np.sqrt(np.clip(survival * (1.0 - survival), 0.01, None) / shots)
    (a, p, b), covariance = curve_fit(
        model, lengths, survival, p0=(0.5, 0.95, 0.5), sigma=sigma,
        absolute_sigma=True, bounds=([0.0, 0.0, 0.0], [1.0, 1.0, 1.0]))
    p_error = np.sqrt(covariance[1, 1])

    expected = clifford_decay(1.0 - 4.0 * rate / 3.0)
    recovered = gate_rate(p)
    deviation = recovered / rate - 1.0
    lam = 1.0 - 4.0 * rate / 3.0
    for m, s, n in zip(lengths, survival, shots):
        line = f"length {int(m):5d}: survival {s:.4f} over {int(n)} readouts, fit {model(m, a, p, b):.4f}"
        # survival the plant's rate gives for the sequences actually drawn
        if int(m) in pulses:
            drawn = 0.5 + 0.5 * np.mean(lam ** np.array(pulses[int(m)], dtype=float))
            line += f", {drawn:.4f} expected for the drawn sequences"
        print(line)
    print(f"fit: A = {a:.4f}, B = {b:.4f}, p_c = {p:.5f} +- {p_error:.5f}")
    print(f"plant rate {rate:.5f} per gate gives p_c = {expected:.5f} at 1.0 pulses per Clifford")
    print(f"recovered rate {recovered:.5f} per gate, {100.0 * deviation:+.1f}% from the plant")
    if abs(deviation) <= TOLERANCE:
        print("TEST PASSED: fit_decay")
        return 0
    print(f"TEST FAILED: fit_decay, rate off by more than {100.0 * TOLERANCE:.0f}%")
    return 1


if __name__ == "__main__":
    sys.exit(main())
