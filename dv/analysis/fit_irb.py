#!/usr/bin/env python3
import sys

import numpy as np

from fit_decay2 import fit, read_dump, survival_by_length

TOLERANCE = 0.10


# DEPOLARIZING PARAMETERS IN DIMENSION d
# A single-qubit depolarizing error at rate r scales a qubit's Bloch vector by 1 - 4r/3. In
# two-qubit RB every gate error twirls to 1 - 16r/15 (see fit_decay2.py); for a two-qubit gate
# this is exact, for a single-qubit gate it holds to first order.
def gate_decay(rate, dimension):
    return 1.0 - 4.0 * rate / 3.0 if dimension == 2 else 1.0 - 16.0 * rate / 15.0


def infidelity(decay, dimension):
    return (dimension - 1) * (1.0 - decay) / dimension


def decay_of(dump, job):
    lengths, survived, shots = survival_by_length(dump["records"].get(job["job"] & 0xFF, []))
    dimension = 4 if job["mode"] == 1 else 2
    a, p, b, p_error, survival = fit(lengths, survived, shots, dimension)
    kind = "interleaved" if job["ilv"] else "reference"
    print(f"{kind} job {job['job']}: lengths {', '.join(str(int(m)) for m in lengths)}")
    for m, s, n in zip(lengths, survival, shots):
        print(f"  length {int(m):5d}: survival {s:.4f} over {int(n)} readouts, "
              f"fit {a * p**m + b:.4f}")
    print(f"  A = {a:.4f}, B = {b:.4f}, p = {p:.5f} +- {p_error:.5f}")
    return p, p_error


def pick(dumps, interleaved):
    found = [(dump, job) for dump in dumps for job in dump["jobs"].values()
             if job["ilv"] == interleaved]
    if len(found) != 1:
        raise ValueError(f"{len(found)} {'interleaved' if interleaved else 'reference'} jobs")
    return found[0]


def main():
    if len(sys.argv) not in (2, 3):
        print("usage: fit_irb.py RECORD_DUMP [REFERENCE_DUMP]")
        return 2
    dumps = [read_dump(path) for path in sys.argv[1:]]
    ilv_dump, ilv_job = pick(dumps, 1)
    ref_dump, ref_job = pick(dumps, 0)
    if ilv_job["mode"] != ref_job["mode"] or ilv_dump["rate"] != ref_dump["rate"]:
        raise ValueError("reference and interleaved runs differ in mode or plant rate")
    dimension = 4 if ilv_job["mode"] == 1 else 2
    rate = ilv_dump["rate"]
    extra = ilv_dump["extra"]
    gates = ilv_job["gates"]

    p_ref, ref_error = decay_of(ref_dump, ref_job)
    p_ilv, ilv_error = decay_of(ilv_dump, ilv_job)
    ratio = p_ilv / p_ref
    ratio_error = ratio * np.hypot(ilv_error / p_ilv, ref_error / p_ref)

    # The gate's own native gates carry the plant's rate, and the extra error is one more
    # depolarizing channel on the gate's qubits (single-qubit for d = 2, two-qubit for d = 4).
    p_base = gate_decay(rate, dimension) ** gates
    p_extra = gate_decay(extra, dimension)
    r_gate = infidelity(ratio, dimension)
    r_gate_expected = infidelity(p_base * p_extra, dimension)
    r_extra = infidelity(ratio / p_base, dimension)
    r_extra_expected = infidelity(p_extra, dimension)
    r_error = (dimension - 1) * ratio_error / dimension

    print(f"plant: {rate:.5f} per native gate, {extra:.5f} extra on C({ilv_job['gate']}), "
          f"which plays {gates} native gate(s), d = {dimension}")
    print(f"IRB estimate r_G = (d-1)(1 - p_ilv/p_ref)/d = {r_gate:.5f} +- {r_error:.5f}, "
          f"the plant gives {r_gate_expected:.5f} for the gate and its extra error together")
    print(f"extra error, the gate's own native error divided out: {r_extra:.5f} +- "
          f"{r_error / p_base:.5f}, the plant gives {r_extra_expected:.5f}")
    gate_deviation = r_gate / r_gate_expected - 1.0
    extra_deviation = r_extra / r_extra_expected - 1.0
    print(f"deviation: r_G {100.0 * gate_deviation:+.1f}%, extra {100.0 * extra_deviation:+.1f}%")
    if abs(gate_deviation) <= TOLERANCE and abs(extra_deviation) <= TOLERANCE:
        print("TEST PASSED: fit_irb")
        return 0
    print(f"TEST FAILED: fit_irb, an estimate is off by more than {100.0 * TOLERANCE:.0f}%")
    return 1


if __name__ == "__main__":
    sys.exit(main())
