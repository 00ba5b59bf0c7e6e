#!/usr/bin/env python3
import os
import re
import sys

TOLERANCE = 10.0  # percent

# FITS AND THEIR FIGURES
# Each figure is a deviation in percent printed by the analysis script, found by its pattern.
FITS = {
    "fit_decay": ["top_rb1_decay"],
    "fit_decay2": ["top_rb2_decay"],
    "fit_irb1": ["top_irb1_extra"],
    "fit_irb2": ["top_irb2_cz", "top_rb2_decay"],
}
FIGURES = [
    ("fit_decay", "rate", r"^recovered rate .*, ([-+]\d+\.\d)% from the plant$"),
    ("fit_decay2", "rate", r"^recovered rate .*, ([-+]\d+\.\d)% from the plant$"),
    ("fit_irb1", "r_G", r"^deviation: r_G ([-+]\d+\.\d)%, extra [-+]\d+\.\d%$"),
    ("fit_irb1", "extra", r"^deviation: r_G [-+]\d+\.\d%, extra ([-+]\d+\.\d)%$"),
    ("fit_irb2", "r_G", r"^deviation: r_G ([-+]\d+\.\d)%, extra [-+]\d+\.\d%$"),
    ("fit_irb2", "extra", r"^deviation: r_G [-+]\d+\.\d%, extra ([-+]\d+\.\d)%$"),
]


def read_text(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        return None


def figures_of_seed(folder):
    """Figures of one seed's folder, and the reasons any could not be read."""
    values = {}
    problems = []
    for fit, tests in FITS.items():
        for test in tests:
            result = read_text(os.path.join(folder, "test", test + ".result"))
            if result is None or result.strip() != "pass":
                problems.append(f"{test} did not pass ({result.strip() if result else 'no result'})")
        log = read_text(os.path.join(folder, "test", fit + ".log"))
        if log is None:
            problems.append(f"{fit}: no log")
            continue
        lines = log.splitlines()
        verdict = [line for line in lines if line.startswith("TEST ")]
        if len(verdict) != 1:
            problems.append(f"{fit}: no verdict line in its log")
        for name, label, pattern in FIGURES:
            if name != fit:
                continue
            found = [m.group(1) for m in (re.match(pattern, line) for line in lines) if m]
            if len(found) != 1:
                problems.append(f"{fit}: {label} figure not found")
                continue
            values[(fit, label)] = float(found[0])
    return values, problems


def main():
    if len(sys.argv) < 3:
        print("usage: fit_seeds.py FOLDER SEED...")
        return 2
    root = sys.argv[1]
    seeds = sys.argv[2:]
    columns = [(fit, label) for fit, label, _ in FIGURES]
    print("seed  " + "  ".join(f"{fit + ' ' + label:>16}" for fit, label in columns))

    worst = {}
    problems = []
    for seed in seeds:
        values, seed_problems = figures_of_seed(os.path.join(root, "seed" + seed))
        problems += [f"seed {seed}: {p}" for p in seed_problems]
        cells = []
        for column in columns:
            if column not in values:
                cells.append(f"{'-':>16}")
                continue
            value = values[column]
            mark = "*" if abs(value) > TOLERANCE else " "
            cells.append(f"{value:+15.1f}{mark}")
            if column not in worst or abs(value) > abs(worst[column][0]):
                worst[column] = (value, seed)
        print(f"{seed:>4}  " + "  ".join(cells))

    print("worst " + "  ".join(f"{worst[c][0]:+10.1f} (s{worst[c][1]})" if c in worst else f"{'-':>16}"
                               for c in columns))
    for problem in problems:
        print("unreadable: " + problem)
    if not worst or len(worst) != len(columns):
        print("FIT SEEDS FAILED: a fit has no figure")
        return 1
    column, (value, seed) = max(worst.items(), key=lambda item: abs(item[1][0]))
    print(f"worst figure {value:+.1f}% ({column[0]} {column[1]}, seed {seed}), "
          f"bound {TOLERANCE:.0f}% (* marks a miss)")
    misses = [c for c in columns if abs(worst[c][0]) > TOLERANCE]
    if problems or misses:
        print("FIT SEEDS FAILED")
        return 1
    print("FIT SEEDS PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
