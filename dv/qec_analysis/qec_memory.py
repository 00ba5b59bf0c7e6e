import ctypes
import sys
import time

import numpy as np
import pymatching

from check_geometry import stim_layout

P = 0.01
SHOTS = {3: 20000, 5: 20000}
ZERO_NOISE_SHOTS = 200
SEED = 20261220
TYPE_X, TYPE_Z = 0, 1
NDATA_MAX = 49
PYMATCHING_D3_RANGE = (0.01, 0.20)  # per shot, 9 rounds at p = 1%


class Model:
    def __init__(self, path, d):
        lib = ctypes.CDLL(path)
        lib.qm_create.restype = ctypes.c_void_p
        lib.qm_create.argtypes = [ctypes.c_int]
        lib.qm_destroy.argtypes = [ctypes.c_void_p]
        lib.qm_config.argtypes = [ctypes.c_void_p, ctypes.c_int, ctypes.c_int]
        lib.qm_syndrome.argtypes = [ctypes.c_void_p, ctypes.c_void_p] + [ctypes.c_int] * 5
        lib.qm_commit_next.argtypes = [ctypes.c_void_p, ctypes.c_int, ctypes.POINTER(ctypes.c_uint32),
                                       ctypes.c_void_p]
        lib.qm_round_next.restype = ctypes.c_uint32
        lib.qm_round_next.argtypes = [ctypes.c_void_p]
        self.lib, self.d = lib, d
        self.block = lib.qm_create(d)
        lib.qm_config(self.block, 1, 0)
        self.round = ctypes.c_uint32()
        self.bits = np.zeros(NDATA_MAX, np.uint8)

    def drain(self, rows):
        for t in (TYPE_X, TYPE_Z):
            while self.lib.qm_commit_next(self.block, t, ctypes.byref(self.round), self.bits.ctypes.data):
                if t == TYPE_Z:
                    rows.append((self.round.value, self.bits[:self.d * self.d].copy()))

    def memory(self, outcomes):
        """One stream of beats, the last one perfect with Z outcomes only; returns the XOR of the Z rows."""
        rounds = len(outcomes)
        base = self.lib.qm_round_next(self.block)
        rows = []
        for t in range(rounds):
            final = int(t == rounds - 1)
            self.lib.qm_syndrome(self.block, outcomes[t].ctypes.data, int(t == 0), final, final, 1 - final, 1)
            self.drain(rows)
        if [r for r, _ in rows] != [(base + t) & 0xFFFFFFFF for t in range(rounds)]:
            raise RuntimeError(f"Z rows of rounds {[r - base for r, _ in rows]}, expected 0 to {rounds - 1}")
        return np.bitwise_xor.reduce([bits for _, bits in rows])


def checks(d):
    layout = stim_layout(d, "z")
    h = {t: np.zeros((len(layout[t]), d * d), np.uint8) for t in "XZ"}
    for t in "XZ":
        for s, support in enumerate(layout[t]):
            h[t][s, support] = 1
    return h["X"], h["Z"]


def logical_z(d, hx):
    """First row of the patch that meets every X stabilizer on an even number of qubits."""
    for i in range(d):
        row = np.zeros(d * d, np.uint8)
        row[i * d:(i + 1) * d] = 1
        if not (hx @ row % 2).any():
            return row
    raise RuntimeError("no row of the patch commutes with the X stabilizers")


def sample(d, shots, p, rng, hx, hz):
    rounds, n = 3 * d, d * d
    x_err = np.bitwise_xor.accumulate(rng.random((shots, rounds, n)) < p, axis=1).astype(np.uint8)
    z_err = np.bitwise_xor.accumulate(rng.random((shots, rounds, n)) < p, axis=1).astype(np.uint8)
    syn_z = (x_err @ hz.T % 2).astype(np.uint8)
    syn_x = (z_err @ hx.T % 2).astype(np.uint8) ^ rng.integers(0, 2, (shots, 1, hx.shape[0]), np.uint8)
    syn_z[:, :-1] ^= (rng.random(syn_z[:, :-1].shape) < p).astype(np.uint8)
    syn_x ^= (rng.random(syn_x.shape) < p).astype(np.uint8)
    syn_x[:, -1] = 0
    return x_err[:, -1], syn_x, syn_z


def matching(d, hz, row):
    """Z detectors of 3D layers, the first not a time boundary and the last perfect."""
    graph, stabs = pymatching.Matching(), hz.shape[0]
    for t in range(3 * d):
        for q in range(d * d):
            holders = [t * stabs + s for s in np.flatnonzero(hz[:, q])]
            faults = {0} if row[q] else set()
            if len(holders) == 2:
                graph.add_edge(*holders, fault_ids=faults)
            else:
                # a corner stabilizer has two boundary qubits, both on the row that the observable takes or not
                graph.add_boundary_edge(holders[0], fault_ids=faults, merge_strategy="smallest-weight")
        if t < 3 * d - 1:
            for s in range(stabs):
                graph.add_edge(t * stabs + s, (t + 1) * stabs + s)
    return graph


def run(path, d, shots, p, seed):
    hx, hz = checks(d)
    row = logical_z(d, hx)
    x_final, syn_x, syn_z = sample(d, shots, p, np.random.default_rng(seed), hx, hz)

    model = Model(path, d)
    outcomes = np.ascontiguousarray(np.concatenate([syn_x, syn_z], axis=2))
    corrections = np.array([model.memory(outcomes[k]) for k in range(shots)])
    model.lib.qm_destroy(model.block)
    residual = x_final ^ corrections
    unexplained = int((residual @ hz.T % 2).any(axis=1).sum())
    model_fail = residual @ row % 2

    events = syn_z.copy()
    events[:, 1:] ^= syn_z[:, :-1]
    predicted = matching(d, hz, row).decode_batch(events.reshape(shots, -1))[:, 0]
    pm_fail = predicted ^ (x_final @ row % 2)
    return model_fail, pm_fail, unexplained, int(corrections.any(axis=1).sum())


def rate(fails):
    m = fails.mean()
    return m, np.sqrt(m * (1 - m) / len(fails))


def main():
    path = sys.argv[1]
    start = time.process_time()
    ok = True

    # NOISELESS STREAMS
    for d in SHOTS:
        model_fail, pm_fail, unexplained, corrected = run(path, d, ZERO_NOISE_SHOTS, 0.0, SEED)
        print(f"p = 0, D = {d}: {ZERO_NOISE_SHOTS} shots, model failures {model_fail.sum()}, "
              f"PyMatching failures {pm_fail.sum()}, shots with a correction {corrected}")
        ok &= model_fail.sum() == 0 and pm_fail.sum() == 0 and corrected == 0 and unexplained == 0

    # MEMORY AT P
    rates = {}
    for d, shots in SHOTS.items():
        model_fail, pm_fail, unexplained, _ = run(path, d, shots, P, SEED + d)
        rates[d] = rate(model_fail), rate(pm_fail)
        (m, m_err), (r, r_err) = rates[d]
        print(f"FIGURE D={d} rounds={3 * d} p={P} shots={shots} model={m:.5f}+-{m_err:.5f} "
              f"pymatching={r:.5f}+-{r_err:.5f} ratio={m / r if r else float('inf'):.3f}")
        if unexplained:
            print(f"D = {d}: {unexplained} shots whose corrections leave a syndrome")
            ok = False
        ok &= m <= 2 * r
    ok &= rates[5][0][0] < rates[3][0][0]
    low, high = PYMATCHING_D3_RANGE
    ok &= low <= rates[3][1][0] <= high
    print(f"FIGURE cpu_seconds={time.process_time() - start:.1f}")
    print("TEST PASSED" if ok else "TEST FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
