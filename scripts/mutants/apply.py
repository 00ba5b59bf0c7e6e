#!/usr/bin/env python3
import csv
import sys

GONE = 3


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: apply.py TABLE ROW TREE")
    table, row, tree = sys.argv[1:]
    with open(table, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    rows = [r for r in csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE) if r["row"] == row]
    if len(rows) != 1:
        sys.exit(f"apply: row {row} not found in {table}")
    entry = rows[0]
    path = f"{tree}/{entry['file']}"
    try:
        with open(path) as handle:
            lines = handle.read().split("\n")
    except FileNotFoundError:
        print(f"apply: {entry['file']} is gone")
        return GONE

    # The line may have moved since the draw, so take the nearest line with the same text.
    wanted = int(entry["line"])
    matches = [n for n, text in enumerate(lines, start=1) if text.strip() == entry["old"]]
    if not matches:
        print(f"apply: line {wanted} of {entry['file']} is gone")
        return GONE
    number = min(matches, key=lambda n: (abs(n - wanted), n))
    text = lines[number - 1]
    lines[number - 1] = text[: len(text) - len(text.lstrip())] + entry["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    print(f"apply: row {row} at {entry['file']}:{number}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
