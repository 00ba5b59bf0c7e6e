#!/usr/bin/env python3
import sys

import numpy as np
from scipy.optimize import brentq, curve_fit

TOLERANCE = 0.10
NC2 = 11520


def read_dump(path):
    dump = {"rate": None, "extra": 0.0, "classes": [], "jobs": {}, "records": {}, "gates": {}}
    ended = None
    beats = []
    with open(path) as lines:
        for line in lines:
            words = line.split()
            if not words:
                continue
            if words[0] in ("rate", "extra"):
                dump[words[0]] = float(words[1])
            elif words[0] == "end":
                ended = words[1]
            elif words[0] == "class":
                dump["classes"].append(tuple(int(w) for w in words[1:5]))
            elif words[0] == "job":
                fields = dict(zip(words[0::2], (int(w) for w in words[1::2])))
                dump["jobs"][fields["job"]] = fields
            elif words[0] == "gates":
                job, length, _, gates = (int(w) for w in words[1:5])
                dump["gates"].setdefault((job, length), []).append(gates)
            else:
                beats.append(int(words[0], 16))
                if words[1] == "1":
                    job = (beats[0] >> 52) & 0xFF
                    dump["records"].setdefault(job, []).append(beats)
                    beats = []
    if dump["rate"] is None or ended != "PASSED" or beats:
        raise ValueError(f"{path}: dump incomplete or written by a failing run")
    return dump


def survival_by_length(records):
    counts = {}
    for record in records:
        if record[0] >> 60 != 1:
            continue
        if len(record) != 2:
            raise ValueError(f"block record of {len(record)} beats")
        length = (record[0] >> 16) & 0x1FFF
        shots = record[0] & 0xFFFF
        survived = record[1] >> 48
        failed = (record[1] >> 32) & 0xFFFF
        if survived + failed != shots:
            raise ValueError(f"length {length}: {survived} + {failed} is not {shots} shots")
        total = counts.setdefault(length, [0, 0])
        total[0] += survived
        total[1] += shots
    lengths = sorted(counts)
    return (np.array(lengths, dtype=float), np.array([counts[m][0] for m in lengths], dtype=float),
            np.array([counts[m][1] for m in lengths], dtype=float))


def model(m, a, p, b):
    return a * p**m + b


# Survival is fitted to A p^m + B with all three free.
def fit(lengths, survived, shots, dimension):
    if len(lengths) < 4:
        raise ValueError(f"{len(lengths)} lengths, the fit needs at least 4")
    survival = survived / shots
    sigma = np.sqrt(np.clip(survival * (1.0 - survival), 0.01, None) / shots)
    (a, p, b), covariance = curve_fit(
        model, lengths, survival, p0=(1.0 - 1.0 / dimension, 0.95, 1.0 / dimension), sigma=sigma,
        absolute_sigma=True, bounds=([0.0, 0.0, 0.0], [1.0, 1.0, 1.0]))
    return a, p, b, np.sqrt(covariance[1, 1]), survival


# PLANT ERROR TO CLIFFORD DECAY
# The plant gives every X90, Y90 and X180 a single-qubit depolarizing error (X, Y or Z with
# probability r in all) and every CZ a two-qubit one (one of the 15 Paulis, probability r in
# all). Twirled over the two-qubit Cliffords, each becomes a depolarizing channel with the same
# parameter: 1 - 16r/15 for the CZ, and (3 + 12 (1 - 4r/3)) / 15 = 1 - 16r/15 for a pulse,
# because 12 of the 15 Paulis act on the pulsed qubit. With every gate error replaced by its
# twirl, a Clifford with N native gates decays by (1 - 16r/15)^N, and the decay per Clifford is
# the mean of that over the 11,520 Cliffords. This is exact to first order in r; the neglected
# terms are second order, from errors of one Clifford that are not twirled between its gates.
def gate_decay(rate):
    return 1.0 - 16.0 * rate / 15.0


def clifford_decay(rate, classes):
    total = sum(c[3] for c in classes)
    return sum(count * gate_decay(rate) ** (first + second + cz)
               for first, second, cz, count in classes) / total


def rate_from_decay(decay, classes):
    return brentq(lambda r: clifford_decay(r, classes) - decay, 0.0, 0.9)


def describe_classes(classes):
    total = sum(c[3] for c in classes)
    if total != NC2:
        raise ValueError(f"gate classes cover {total} Cliffords, not {NC2}")
    first = sum(c[0] * c[3] for c in classes) / total
    second = sum(c[1] * c[3] for c in classes) / total
    cz = sum(c[2] * c[3] for c in classes) / total
    print(f"two-qubit Cliffords: {first:.4f} pulses on the first qubit, {second:.4f} on the "
          f"second and {cz:.4f} CZs on average, {first + second + cz:.4f} native gates")


def main():
    if len(sys.argv) != 2:
        print("usage: fit_decay2.py RECORD_DUMP")
        return 2
    dump = read_dump(sys.argv[1])
    rate = dump["rate"]
    classes = dump["classes"]
    describe_classes(classes)
    jobs = [j for j in dump["jobs"].values() if j["mode"] == 1 and j["ilv"] == 0]
    if len(jobs) != 1:
        raise ValueError(f"{len(jobs)} two-qubit reference jobs in the dump")
    job = jobs[0]["job"]
    lengths, survived, shots = survival_by_length(dump["records"].get(job & 0xFF, []))
    a, p, b, p_error, survival = fit(lengths, survived, shots, 4)

    for m, s, n in zip(lengths, survival, shots):
        line = f"length {int(m):5d}: survival {s:.4f} over {int(n)} readouts, fit {model(m, a, p, b):.4f}"
        drawn = dump["gates"].get((job, int(m)))
        if drawn:
            expected = 0.25 + 0.75 * np.mean(gate_decay(rate) ** np.array(drawn, dtype=float))
            line += f", {expected:.4f} expected for the drawn sequences"
        print(line)
    expected = clifford_decay(rate, classes)
    recovered = rate_from_decay(p, classes)
    deviation = recovered / rate - 1.0
    print(f"fit: A = {a:.4f}, B = {b:.4f}, p_c = {p:.5f} +- {p_error:.5f}")
    print(f"plant rate {rate:.5f} per gate: every gate error twirls to 1 - 16r/15 = "
          f"{gate_decay(rate):.5f}, so p_c = {expected:.5f}, the mean of (1 - 16r/15)^N over "
          f"the native gate counts N of the 11,520 Cliffords")
    print(f"recovered rate {recovered:.5f} per gate, {100.0 * deviation:+.1f}% from the plant")
    if abs(deviation) <= TOLERANCE:
        print("TEST PASSED: fit_decay2")
        return 0
    print(f"TEST FAILED: fit_decay2, rate off by more than {100.0 * TOLERANCE:.0f}%")
    return 1


if __name__ == "__main__":
    sys.exit(main())
