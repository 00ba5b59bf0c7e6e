#!/usr/bin/env python3
"""Write the two-qubit emission table of Jewelry-RB."""

import argparse
import itertools
import math
import sys

NC1 = 24
NSYMP = 720
NGEN = 4

# PAULIS AND UNITARIES

I2 = ((1, 0), (0, 1))
PX = ((0, 1), (1, 0))
PY = ((0, -1j), (1j, 0))
PZ = ((1, 0), (0, -1))
QUBIT_PAULI = {(0, 0): I2, (1, 0): PX, (0, 1): PZ, (1, 1): PY}


def matmul(a, b):
    size = len(a)
    return tuple(
        tuple(sum(a[r][k] * b[k][c] for k in range(size)) for c in range(size))
        for r in range(size)
    )


def dagger(a):
    size = len(a)
    return tuple(tuple(a[c][r].conjugate() for c in range(size)) for r in range(size))


def kron(a, b):
    na, nb = len(a), len(b)
    return tuple(
        tuple(a[r // nb][c // nb] * b[r % nb][c % nb] for c in range(na * nb))
        for r in range(na * nb)
    )


def rotation(pauli, angle):
    cos = math.cos(angle / 2)
    sin = math.sin(angle / 2)
    return tuple(
        tuple(cos * I2[r][c] - 1j * sin * pauli[r][c] for c in range(2)) for r in range(2)
    )


def pauli_matrix(v):
    """P(v) with bit 0 x1, bit 1 z1, bit 2 x2, bit 3 z2; qubit 1 is the left factor."""
    first = QUBIT_PAULI[(v & 1, (v >> 1) & 1)]
    second = QUBIT_PAULI[((v >> 2) & 1, (v >> 3) & 1)]
    return kron(first, second)


def scale_match(a, b):
    """s with a = s b for s = +1 or -1, else None."""
    for sign in (1, -1):
        if all(abs(a[r][c] - sign * b[r][c]) < 1e-9 for r in range(4) for c in range(4)):
            return sign
    return None


GENERATORS = (0b0001, 0b0010, 0b0100, 0b1000)  # X1, Z1, X2, Z2


def tableau_of(unitary):
    cols, signs = [], 0
    for j, g in enumerate(GENERATORS):
        image = matmul(matmul(unitary, pauli_matrix(g)), dagger(unitary))
        hits = [(v, scale_match(image, pauli_matrix(v))) for v in range(16)]
        hits = [(v, s) for v, s in hits if s is not None]
        if len(hits) != 1:
            raise ValueError("unitary is not a two-qubit Clifford")
        v, sign = hits[0]
        cols.append(v)
        if sign < 0:
            signs |= 1 << j
    return tuple(cols), signs


# TABLEAU ALGEBRA


def symp(u, v):
    return ((u & 1) & (v >> 1) ^ (u >> 1) & (v & 1) ^ (u >> 2) & (v >> 3) ^ (u >> 3) & (v >> 2)) & 1


def qubit_phase(xa, za, xb, zb):
    """Power of i in P(a) P(b) for one qubit."""
    if xa and za:
        return zb - xb
    if xa:
        return zb * (2 * xb - 1)
    if za:
        return xb * (1 - 2 * zb)
    return 0


def pauli_phase(u, w):
    return qubit_phase(u & 1, (u >> 1) & 1, w & 1, (w >> 1) & 1) + qubit_phase(
        (u >> 2) & 1, (u >> 3) & 1, (w >> 2) & 1, (w >> 3) & 1
    )


def image(tab, v):
    """Vector and sign bit of A P(v) A^dagger."""
    cols, signs = tab
    power = (v & 1) * ((v >> 1) & 1) + ((v >> 2) & 1) * ((v >> 3) & 1)
    acc = 0
    for k in range(NGEN):
        if (v >> k) & 1:
            power += pauli_phase(acc, cols[k]) + 2 * ((signs >> k) & 1)
            acc ^= cols[k]
    if power % 2:
        raise ValueError("image is not Hermitian")
    return acc, (power % 4) // 2


def compose(a, b):
    """Tableau of A B, B applied first."""
    cols, signs = [], 0
    for j in range(NGEN):
        vec, sign = image(a, b[0][j])
        cols.append(vec)
        signs |= (sign ^ ((b[1] >> j) & 1)) << j
    return tuple(cols), signs


def matrix_product(a_cols, b_cols):
    out = []
    for col in b_cols:
        acc = 0
        for k in range(NGEN):
            if (col >> k) & 1:
                acc ^= a_cols[k]
        out.append(acc)
    return tuple(out)


# INDEX


def candidates(cols):
    """Ordered candidate lists of columns 2, 3 and 4 given the earlier columns."""
    c1 = cols[0]
    second = [v for v in range(16) if symp(v, c1)]
    if len(cols) < 2:
        return second, None, None
    c2 = cols[1]
    third = [v for v in range(1, 16) if not symp(v, c1) and not symp(v, c2)]
    if len(cols) < 3:
        return second, third, None
    c3 = cols[2]
    fourth = [v for v in range(16) if not symp(v, c1) and not symp(v, c2) and symp(v, c3)]
    return second, third, fourth


def matrix_of_rank(s):
    a, rest = divmod(s, 48)
    b, rest = divmod(rest, 6)
    c, d = divmod(rest, 2)
    c1 = a + 1
    c2 = candidates((c1,))[0][b]
    c3 = candidates((c1, c2))[1][c]
    c4 = candidates((c1, c2, c3))[2][d]
    return (c1, c2, c3, c4)


def rank_of_matrix(cols):
    second, third, fourth = candidates(cols)
    a = cols[0] - 1
    return ((a * 8 + second.index(cols[1])) * 3 + third.index(cols[2])) * 2 + fourth.index(cols[3])


# SINGLE-QUBIT CLIFFORDS AND NATIVE GATES

X90 = rotation(PX, math.pi / 2)
Y90 = rotation(PY, math.pi / 2)
BASE = [I2, matmul(X90, X90), Y90, rotation(PY, -math.pi / 2), X90, rotation(PX, -math.pi / 2)]


def clifford1(index):
    f, k = divmod(index, 4)
    return matmul(BASE[f], rotation(PZ, k * math.pi / 2))


def local(a, b):
    return kron(clifford1(a), clifford1(b))


CZ = tuple(tuple((-1 if r == 3 else 1) if r == c else 0 for c in range(4)) for r in range(4))


def build():
    identity = ((1, 2, 4, 8), 0)
    if matrix_of_rank(0) != identity[0]:
        raise ValueError("rank 0 is not the identity matrix")
    rank = {}
    for s in range(NSYMP):
        cols = matrix_of_rank(s)
        pairs = [symp(cols[i], cols[j]) for i in range(NGEN) for j in range(i + 1, NGEN)]
        if pairs != [1, 0, 0, 0, 0, 1] or rank_of_matrix(cols) != s:
            raise ValueError(f"rank {s} is not a symplectic matrix that round-trips")
        rank[cols] = s

    # Local layers are built from the single-qubit tableaux placed on each qubit.
    single = [tableau_of(local(i, 0)) for i in range(NC1)]
    for i, (cols, _) in enumerate(single):
        if cols[2:] != (4, 8):
            raise ValueError(f"C({i}) leaks onto the second qubit")

    def layer(a, b):
        ca, sa = single[a]
        cb, sb = single[b]
        return (ca[0], ca[1], cb[0] << 2, cb[1] << 2), (sa & 3) | ((sb & 3) << 2)

    cz = tableau_of(CZ)
    yy = layer(8, 8)
    cores = [identity, cz]
    cores.append(compose(cz, compose(yy, cz)))
    cores.append(compose(cz, compose(yy, compose(cz, compose(yy, cz)))))

    # first (a2, b2) for each local matrix, in search order
    local_first = {}
    for a2, b2 in itertools.product(range(NC1), repeat=2):
        local_first.setdefault(layer(a2, b2)[0], (a2, b2))

    table = [None] * NSYMP
    found = 0
    for n, core in enumerate(cores):
        for a1, b1 in itertools.product(range(NC1), repeat=2):
            inner = compose(core, layer(a1, b1))
            for outer_cols, (a2, b2) in local_first.items():
                s = rank[matrix_product(outer_cols, inner[0])]
                if table[s] is None:
                    element = compose(layer(a2, b2), inner)
                    table[s] = (n, a1, b1, a2, b2, element[1])
                    found += 1
            if found == NSYMP:
                break
        if found == NSYMP:
            break
    if found != NSYMP:
        raise ValueError(f"only {found} symplectic matrices reached")

    # Cross-check every entry against the product of its unitaries.
    cores_u = [kron(I2, I2), CZ]
    yy_u = kron(Y90, Y90)
    cores_u.append(matmul(CZ, matmul(yy_u, CZ)))
    cores_u.append(matmul(CZ, matmul(yy_u, matmul(CZ, matmul(yy_u, CZ)))))
    for s, (n, a1, b1, a2, b2, signs) in enumerate(table):
        unitary = matmul(local(a2, b2), matmul(cores_u[n], local(a1, b1)))
        if tableau_of(unitary) != (matrix_of_rank(s), signs):
            raise ValueError(f"entry {s} differs from its unitary")
    return table


def pack(entry):
    n, a1, b1, a2, b2, signs = entry
    return n | a1 << 2 | b1 << 7 | a2 << 12 | b2 << 17 | signs << 22


def render(table):
    rows = [f"      26'h{pack(entry):07x}" for entry in table]
    lines = [
        "// Generated by scripts/gen_cliff2_tables.py from the specification's two-qubit emission classes. Do not edit.",
        "package jrb_cliff2_tables_pkg;",
        "",
        "  // C2_EMIT[s] = {r_t[3:0], b2[4:0], a2[4:0], b1[4:0], a1[4:0], n[1:0]}, r1 in bit 22",
        "  localparam logic [25:0] C2_EMIT[720] = '{",
        ",\n".join(rows),
        "  };",
        "",
        "endpackage",
    ]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-o", "--output", default="rtl/jrb_cliff2_tables_pkg.sv")
    args = parser.parse_args()
    text = render(build())
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
