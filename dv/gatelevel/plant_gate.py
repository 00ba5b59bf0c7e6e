"""Copies a netlist with the first two-input AND cell turned into an OR cell."""

import re
import sys

FROM_CELL = "AND2x2_ASAP7_75t_R"
TO_CELL = "OR2x2_ASAP7_75t_R"


def main():
    source, target = sys.argv[1], sys.argv[2]
    with open(source) as handle:
        text = handle.read()
    pattern = re.compile(r"^(\s*)" + FROM_CELL + r"\b", re.MULTILINE)
    planted, count = pattern.subn(r"\g<1>" + TO_CELL, text, count=1)
    if count != 1:
        sys.exit(f"no {FROM_CELL} cell in {source}")
    with open(target, "w") as handle:
        handle.write(planted)
    line = text[: pattern.search(text).start()].count("\n") + 1
    print(f"planted: {FROM_CELL} at line {line} of {source} is {TO_CELL} in {target}")


if __name__ == "__main__":
    main()
