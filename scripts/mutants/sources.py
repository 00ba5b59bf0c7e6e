#!/usr/bin/env python3
import os
import sys

SOURCES = (".sv", ".svh", ".v", ".vh")


def expand(args, out):
    i = 0
    while i < len(args):
        arg = args[i]
        if arg == "-f" and i + 1 < len(args):
            with open(args[i + 1]) as handle:
                expand(handle.read().split(), out)
            i += 2
            continue
        if arg.startswith("+incdir+") or arg.startswith("+define+") or arg.endswith(SOURCES):
            out.append(arg)
        i += 1


def main():
    files = []
    expand(sys.argv[1:], files)
    missing = [f for f in files if f.endswith(SOURCES) and not os.path.exists(f)]
    if missing:
        sys.exit("sources: missing " + " ".join(missing))
    print("\n".join(files))


if __name__ == "__main__":
    main()
