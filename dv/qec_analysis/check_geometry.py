import sys

import stim

DISTANCES = (3, 5, 7)


def stim_layout(d, basis):
    """Supports by type from one generated memory circuit: {type: [sorted qubits]} in stabilizer order."""
    circuit = stim.Circuit.generated(f"surface_code:rotated_memory_{basis}", distance=d, rounds=3)
    coords = {q: tuple(int(v) for v in c) for q, c in circuit.get_final_qubit_coordinates().items()}
    measures = {q for q, (x, y) in coords.items() if x % 2 == 0 and y % 2 == 0}

    # X-type measures drive their CX, Z-type measures receive them
    kind = {}
    support = {q: set() for q in measures}
    for op in circuit.flattened():
        if op.name != "CX":
            continue
        targets = [t.value for t in op.targets_copy()]
        for control, target in zip(targets[::2], targets[1::2]):
            measure, data = (control, target) if control in measures else (target, control)
            role = "X" if measure == control else "Z"
            if kind.setdefault(measure, role) != role:
                raise ValueError(f"measure {coords[measure]} both drives and receives a CX")
            support[measure].add(data)

    # first-round detectors are the stabilizers of the memory basis
    first = {tuple(int(v) for v in c[:2]) for c in circuit.get_detector_coordinates().values() if c[2] == 0}
    if first != {coords[q] for q in measures if kind[q] == basis.upper()}:
        raise ValueError(f"D={d} memory {basis}: first-round detectors differ from the {basis.upper()} measures")

    layout = {}
    for t in "XZ":
        ordered = sorted((coords[q][1], coords[q][0], q) for q in measures if kind[q] == t)
        layout[t] = [sorted((coords[p][1] - 1) // 2 * d + (coords[p][0] - 1) // 2 for p in support[q])
                     for _, _, q in ordered]
    return layout


def read_dump(path):
    stabs, qubits = {}, {}
    with open(path) as log:
        for line in log:
            fields = line.split()
            if fields and fields[0] in ("STAB", "QUBIT"):
                d, t, index = int(fields[1]), fields[2], int(fields[3])
                table = stabs if fields[0] == "STAB" else qubits
                table.setdefault((d, t), {})[index] = [int(v) for v in fields[4:]]
    return stabs, qubits


def main():
    stabs, qubits = read_dump(sys.argv[1])
    errors = 0
    for d in DISTANCES:
        for basis in "zx":
            layout = stim_layout(d, basis)
            for t in "XZ":
                expected = {s: q + [-1] * (4 - len(q)) for s, q in enumerate(layout[t])}
                holders = {q: [s for s, sup in enumerate(layout[t]) if q in sup] for q in range(d * d)}
                expected_qubits = {q: h + [-1] * (3 - len(h)) for q, h in holders.items()}
                for name, got, want in (("stabilizer", stabs.get((d, t), {}), expected),
                                        ("qubit", qubits.get((d, t), {}), expected_qubits)):
                    for index in sorted(set(got) | set(want)):
                        if got.get(index) != want.get(index):
                            errors += 1
                            print(f"D={d} memory_{basis} {t} {name} {index}: "
                                  f"package {got.get(index)}, stim {want.get(index)}")
                print(f"D={d} memory_{basis} type {t}: {len(layout[t])} stabilizers compared")
    print("TEST PASSED" if errors == 0 else f"TEST FAILED ({errors} differences)")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
