#!/usr/bin/env python3
"""Fill model of one emitter pair before its shot starts, to size the item FIFOs.

Usage: pair_fill.py SLACK SHOTS [worst|none]

Nothing drains before a shot starts. Each class item is pushed into both qubits'
FIFOs when both have room (SLACK items), and each qubit writes its ops into a
32-entry queue four at a time while 4 entries are free. A fill stops short when
no step is possible, some Clifford is still unwritten and a queue holds fewer
than 16 ops. With "worst" the most one-sided interleaved gate follows every
random Clifford. The script also prints the chance that SLACK/2 random
Cliffords give one qubit fewer than 16 ops, which bounds a stop for any gate.
"""
import random
import re
import sys
from pathlib import Path

RTL = Path(__file__).resolve().parent.parent / "rtl"
OPQ_DEPTH = 32
START_OPS = 16
CLIFFORDS = 40


def op_counts():
    """Ops on (first, second) qubit of every two-qubit index."""
    emit = [int(x, 16) for x in re.findall(r"26'h([0-9a-f]+)",
                                           (RTL / "jrb_cliff2_tables_pkg.sv").read_text())]
    text = (RTL / "jrb_cliff1_tables_pkg.sv").read_text()
    mul = [[int(x) for x in row.split(",")] for row in re.findall(r"'\{([0-9, ]+)\}", text)[:24]]
    ops = [int(x, 16) >> 12 for x in re.findall(r"14'h([0-9a-f]+)", text)]
    counts = []
    for entry in emit:
        core = entry & 3
        a1, b1 = (entry >> 2) & 31, (entry >> 7) & 31
        a2, b2 = (entry >> 12) & 31, (entry >> 17) & 31
        for r in range(16):
            d = r ^ (entry >> 22)
            first = mul[a1][4 * ((d >> 1) & 1) + 2 * (d & 1)]
            second = mul[b1][4 * ((d >> 3) & 1) + 2 * ((d >> 2) & 1)]
            core_ops = 2 * core - 1 if core else 0
            counts.append((ops[first] + core_ops + ops[a2], ops[second] + core_ops + ops[b2]))
    return counts


def fill_stops(items, slack):
    fifo = [[], []]
    queue = [0, 0]
    front = 0
    progress = True
    while progress:
        progress = False
        if front < len(items) and len(fifo[0]) < slack and len(fifo[1]) < slack:
            for q in (0, 1):
                fifo[q].append(items[front][q])
            front += 1
            progress = True
        for q in (0, 1):
            if not fifo[q]:
                continue
            left = fifo[q][0]
            while left > 0 and queue[q] <= OPQ_DEPTH - 4:
                written = min(4, left)
                queue[q] += written
                left -= written
                progress = True
            if left == 0:
                fifo[q].pop(0)
            else:
                fifo[q][0] = left
    return front < len(items) and min(queue) < START_OPS


def short_chance(counts, cliffords):
    """Chance that this many random Cliffords give the second qubit fewer than 16 ops."""
    dist = [0.0] * 16
    dist[0] = 1.0
    for _ in range(cliffords):
        step = [0.0] * 16
        for total, chance in enumerate(dist):
            for _, ops in counts:
                if total + ops < START_OPS:
                    step[total + ops] += chance / len(counts)
        dist = step
    return sum(dist)


def main():
    slack, shots = int(sys.argv[1]), int(sys.argv[2])
    gate = sys.argv[3] if len(sys.argv) > 3 else "none"
    counts = op_counts()
    one_sided = next(c for c in counts if c == (3, 0))
    random.seed(1)
    stops = 0
    for _ in range(shots):
        items = []
        for _ in range(CLIFFORDS):
            items.append(random.choice(counts))
            if gate == "worst":
                items.append(one_sided)
        stops += fill_stops(items, slack)
    print(f"slack {slack}, gate {gate}: {stops} of {shots} fills stop short")
    print(f"{slack // 2} random Cliffords give a qubit fewer than {START_OPS} ops with chance "
          f"{short_chance(counts, slack // 2):.2e}")


if __name__ == "__main__":
    main()
