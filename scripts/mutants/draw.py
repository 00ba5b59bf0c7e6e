#!/usr/bin/env python3
import argparse
import csv
import glob
import hashlib
import math
import os
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from operators import Line, OPERATORS, pick, tokenize  # noqa: E402

TOTAL = 30
SEED = "jewelry-rb mutants"
TABLE = "dv/mutants/table.tsv"
PRUNED = "dv/mutants/pruned.tsv"  # rows removed: number, file and old text, never used again
NOTICE = ("# Deliberate one-line RTL faults for mutation testing. Each is applied only to a copy of\n"
          "# the tree under build/mutants/ and is never a feature or switch of the design.\n")
COLUMNS = ["row", "unit", "class", "file", "line", "operator", "test", "old", "new", "note"]

# UNITS AND THEIR TESTS
# Units without a testbench of their own run against the top-level end-to-end RB test.
UNITS = {
    "jrb_host": "rtl/jrb_host*.sv",
    "jrb_ctrl": "rtl/jrb_ctrl*.sv",
    "jrb_rand": "rtl/jrb_rand*.sv",
    "jrb_cliff1": "rtl/jrb_cliff1*.sv",
    "jrb_cliff2": "rtl/jrb_cliff2*.sv",
    "jrb_emit": "rtl/jrb_emit*.sv",
    "jrb_demod": "rtl/jrb_demod*.sv",
    "jrb_disc": "rtl/jrb_disc*.sv",
    "jrb_stats": "rtl/jrb_stats*.sv",
    "jrb_top": "rtl/jrb_top.sv",
    "jrb_qec_host": "rtl/jrb_qec_host*.sv",
    "jrb_qec_front": "rtl/jrb_qec_front*.sv",
    "jrb_qec_dec": "rtl/jrb_qec_dec*.sv",
    "jrb_qec_graph": "rtl/jrb_qec_graph*.sv",
    "jrb_qec_frame": "rtl/jrb_qec_frame*.sv",
    "jrb_qec_meas": "rtl/jrb_qec_meas*.sv",
    "jrb_qec": "rtl/jrb_qec.sv",
}
UNIT_TEST = {
    "jrb_rand": "gen_mixed",
    "jrb_cliff1": "gen_mixed",
    "jrb_demod": "demod_accuracy",
}
TOP_TEST = "top_rb1_e2e"
DRAWN_LATER = {"jrb_cliff2"}

CONTROL_WORDS = {
    "state", "valid", "ready", "count", "counts", "cnt", "ptr", "credit", "credits", "busy",
    "done", "flag", "flags", "last", "first", "pending", "full", "empty", "stall", "flush",
    "abort", "drop", "keep", "kept", "live", "timer", "fetch", "head", "tail", "go", "issue",
    "pop", "push", "take", "req", "ack", "en", "enable", "due", "start", "started", "idle",
    "run", "running", "hold", "wait", "error", "err", "overflow", "grant", "fire", "seen",
    "retire",
}

DECLARATION = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint", "genvar",
    "localparam", "parameter", "typedef", "input", "output", "inout", "import", "export",
    "module", "endmodule", "function", "task", "interface", "modport", "struct", "enum", "var",
    "real", "string", "automatic", "static", "const", "bind", "package",
}
STRUCTURE = {
    "always", "always_ff", "always_comb", "always_latch", "initial", "final", "for", "foreach",
    "while", "repeat", "forever", "case", "casez", "casex", "endcase", "begin", "end",
    "generate", "endgenerate", "endfunction", "endtask", "unique", "priority", "fork", "join",
}
STATEMENT = {"assign", "if", "else", "return", "default", "end", "begin"} | STRUCTURE
CHECKS = {"assert", "assume", "cover", "property", "endproperty", "sequence", "endsequence",
          "$display", "$error", "$fatal", "$warning", "$info", "$finish", "$stop"}
CONTINUES = {"=", "<=", "?", ",", "+", "-", "*", "&", "|", "^", "&&", "||", "==", "!=", "<",
             ">", ">=", "<<", ">>", "~", "!", "(", "[", "{"}


def split_comment(text, in_block):
    """Code part, trailing comment and whether a block comment stays open."""
    code = []
    i = 0
    in_string = False
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return "".join(code), "", True
            i = end + 2
            in_block = False
            continue
        char = text[i]
        if in_string:
            code.append(char)
            if char == "\\" and i + 1 < len(text):
                code.append(text[i + 1])
                i += 1
            elif char == '"':
                in_string = False
        elif char == '"':
            in_string = True
            code.append(char)
        elif text.startswith("//", i):
            return "".join(code), text[i:], False
        elif text.startswith("/*", i):
            in_block = True
            i += 2
            continue
        else:
            code.append(char)
        i += 1
    return "".join(code), "", in_block


def control_name(name):
    parts = name.lower().split("_")
    return bool(set(parts) & CONTROL_WORDS) or any(p.endswith(("ptr", "cnt", "count", "state")) for p in parts)


def declared(tokens):
    """Names declared on a line, as one-bit, enum-typed and unpacked-array sets."""
    words = [t.text for t in tokens]
    one_bit, enums, arrays = set(), set(), set()
    i = 0
    while i < len(words) and words[i] in ("input", "output", "inout", "var"):
        i += 1
    if i >= len(words):
        return one_bit, enums, arrays
    scalar = words[i] in ("logic", "wire", "reg", "bit")
    if words[i] in ("logic", "wire", "reg", "bit"):
        i += 1
    elif tokens[i].kind == "ident" and words[i] not in STATEMENT and words[i] not in DECLARATION:
        if i + 2 < len(words) and words[i + 1] == "::":
            i += 2
        enum = words[i].endswith("_e")
        i += 1
        if not (i < len(words) and (tokens[i].kind == "ident" or words[i] == "[")):
            return one_bit, enums, arrays
    else:
        return one_bit, enums, arrays
    if i < len(words) and words[i] in ("signed", "unsigned"):
        i += 1
    packed = i < len(words) and words[i] == "["
    depth = 0
    name = None
    for token in tokens[i:]:
        if token.text in "([{":
            if depth == 0 and token.text == "[" and name:
                arrays.add(name)
            depth += 1
        elif token.text in ")]}":
            depth -= 1
        elif depth == 0 and token.text in (";", "="):
            break
        elif depth == 0 and token.text == ",":
            name = None
        elif depth == 0 and token.kind == "ident" and name is None:
            name = token.text
            if scalar and not packed:
                one_bit.add(name)
            elif not scalar and enum:
                enums.add(name)
    return one_bit, enums, arrays


def is_declaration(tokens):
    words = [t.text for t in tokens]
    if words[0] in DECLARATION:
        return True
    if tokens[0].kind != "ident" or words[0] in STATEMENT:
        return False
    i = 1
    if len(words) > 2 and words[1] == "::":
        i = 3
    while i < len(words) and words[i] == "[":
        depth = 0
        while i < len(words):
            depth += words[i] == "["
            depth -= words[i] == "]"
            i += 1
            if depth == 0:
                break
    return i < len(words) and (tokens[i].kind == "ident" or words[i] == "#")


def scan(path):
    """Candidate lines of one file as (number, text, class, Line, trailing comment)."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    parsed = []
    bits, enums, arrays = set(), set(), set()
    in_block = False
    ifdef = 0
    skip = False  # inside a declaration, header or check that runs to a semicolon
    depth = 0
    last = ";"
    statement_lhs = None
    statement_if = False
    for number, text in enumerate(lines, start=1):
        code, comment, in_block = split_comment(text, in_block)
        code = re.sub(r"\(\*\s.*?\s\*\)", " ", code)  # attributes such as (* keep *)
        stripped = code.strip()
        if not stripped:
            continue
        if stripped.startswith("`"):
            word = stripped.split()[0]
            if word in ("`ifdef", "`ifndef"):
                ifdef += 1
            elif word == "`endif":
                ifdef -= 1
            continue
        if ifdef:
            continue
        tokens = tokenize(code)
        words = [t.text for t in tokens]
        opens = sum(w in "([{" for w in words if len(w) == 1)
        closes = sum(w in ")]}" for w in words if len(w) == 1)
        continuation = depth > 0 or last in CONTINUES
        starts = not skip and not continuation
        carried = depth
        depth = max(depth + opens - closes, 0)
        previous_last, last = last, words[-1]

        for known, found in zip((bits, enums, arrays), declared(tokens)):
            known |= found
        if skip:
            # A package import inside a module header does not end the header.
            if ";" in words and depth == 0 and words[0] != "import":
                skip = False
            continue
        if starts:
            if is_declaration(tokens) or any(w in CHECKS for w in words):
                skip = not (";" in words and depth == 0)
                continue
            if words[0] in ("unique", "priority") or words[0] == "." or "\t" in text:
                continue
        elif any(w in CHECKS for w in words) or "\t" in text:
            continue

        line = Line(code.strip(), continuation=not starts, depth=carried)
        line.fill_ok = line.lhs not in enums and (line.lhs not in arrays or line.lhs_indexed)
        if starts:
            statement_lhs = line.lhs
            statement_if = line.open_if
        if not starts and previous_last == ";":
            continue  # loop header split over lines
        if not any(operator(line) not in (None, line.code) for _, operator in OPERATORS):
            continue
        lhs = line.lhs if starts else statement_lhs
        if lhs is not None and lhs.startswith("unused"):
            continue  # lint sinks
        condition = line.has_if or (not starts and statement_if)
        control = condition or (lhs is not None and (lhs in bits or control_name(lhs)))
        full = text.strip()
        parsed.append((number, full, "control" if control else "datapath", line, comment.strip()))
    return parsed


def unit_files(root, unit):
    files = sorted(glob.glob(os.path.join(root, UNITS[unit])))
    return [f for f in files if not f.endswith("_pkg.sv") and not f.endswith("_if.sv")]


def added_lines(root, since):
    """Line numbers added since a revision, by file."""
    diff = subprocess.run(["git", "-C", root, "diff", "-U0", since, "--", "rtl"],
                          capture_output=True, text=True, check=True).stdout
    added = {}
    path = None
    for text in diff.split("\n"):
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            span = text.split()[2][1:].split(",")
            first, count = int(span[0]), int(span[1]) if len(span) > 1 else 1
            added.setdefault(path, set()).update(range(first, first + count))
    return added


def candidates(root, unit, taken=frozenset(), added=None):
    result = []
    for path in unit_files(root, unit):
        relative = os.path.relpath(path, root)
        for number, full, kind, line, comment in scan(path):
            if added is not None and number not in added.get(relative, ()):
                continue
            if (relative, full) not in taken:
                result.append((relative, number, full, kind, line, comment))
    return result


def largest_remainder(total, weights):
    weight_sum = sum(weights.values())
    if weight_sum == 0:
        return {unit: 0 for unit in weights}
    quotas = {unit: total * w / weight_sum for unit, w in weights.items()}
    shares = {unit: math.floor(q) for unit, q in quotas.items()}
    order = sorted(weights, key=lambda u: (shares[u] - quotas[u], list(weights).index(u)))
    for unit in order[: total - sum(shares.values())]:
        shares[unit] += 1
    return shares


def split_classes(shares, pools, control_target):
    """Split each unit's share into control and datapath so that the control rows add up."""
    fraction = {u: len(pools[u]["control"]) / max(1, len(pools[u]["control"]) + len(pools[u]["datapath"])) for u in shares}
    control = {u: shares[u] // 2 for u in shares}
    odd = sorted((u for u in shares if shares[u] % 2), key=lambda u: -fraction[u])
    for unit in odd[: max(0, control_target - sum(control.values()))]:
        control[unit] += 1
    for unit in shares:
        control[unit] = min(control[unit], len(pools[unit]["control"]))
        control[unit] = max(control[unit], shares[unit] - len(pools[unit]["datapath"]))
    while sum(control.values()) != control_target:
        step = 1 if sum(control.values()) < control_target else -1
        spare = [u for u in shares
                 if 0 <= control[u] + step <= min(shares[u], len(pools[u]["control"]))
                 and shares[u] - control[u] - step <= len(pools[u]["datapath"])]
        if not spare:
            break
        spare.sort(key=lambda u: -fraction[u] * step)
        control[spare[0]] += step
    return {u: {"control": control[u], "datapath": shares[u] - control[u]} for u in shares}


def random_source(label):
    handle = tempfile.NamedTemporaryFile(delete=False)
    for counter in range(32768):
        handle.write(hashlib.sha256(f"{SEED}:{label}:{counter}".encode()).digest())
    handle.close()
    return handle.name


def shuffle(keys, count, label):
    if count == 0:
        return []
    source = random_source(label)
    try:
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                input="".join(k + "\n" for k in keys), capture_output=True,
                                text=True, check=True)
    finally:
        os.unlink(source)
    return result.stdout.split()


def draw(root, units, shares, first_row, taken, added=None, only=None):
    pools = {}
    for unit in units:
        pools[unit] = {"control": [], "datapath": []}
        for entry in candidates(root, unit, taken, added):
            pools[unit][entry[3]].append(entry)
    total = sum(shares.values())
    control_lines = sum(len(pools[u]["control"]) for u in units)
    all_lines = control_lines + sum(len(pools[u]["datapath"]) for u in units)
    control_target = total // 2 + (total % 2 if 2 * control_lines >= all_lines else 0)
    split = split_classes(shares, pools, control_target)
    if only:
        split = {u: {k: shares[u] if k == only else 0 for k in ("control", "datapath")} for u in units}
    rows = []
    row = first_row
    for unit in units:
        for kind in ("control", "datapath"):
            by_key = {f"{e[0]}:{e[1]}": e for e in pools[unit][kind]}
            for key in shuffle(list(by_key), split[unit][kind], f"{unit}:{kind}"):
                path, number, full, _, line, comment = by_key[key]
                operator, new_code = pick(line, row)
                new = (new_code + (" " + comment if comment else "")).strip()
                rows.append({"row": row, "unit": unit, "class": kind, "file": path, "line": number,
                             "operator": operator, "test": UNIT_TEST.get(unit, TOP_TEST),
                             "old": full, "new": new, "note": ""})
                row += 1
    return rows


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(path, rows):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w", newline="") as handle:
        handle.write(NOTICE)
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                escapechar=None, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def present(root, unit):
    return bool(unit_files(root, unit))


def main():
    parser = argparse.ArgumentParser(description="Draw mutant rows into the mutant table.")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default=None)
    parser.add_argument("--add", nargs="+", metavar="UNIT", help="draw the share of units added later")
    parser.add_argument("--test", help="test of the added units or lines, where it is not in the unit list")
    parser.add_argument("--list", nargs="*", metavar="UNIT", help="print candidate lines and stop")
    parser.add_argument("--prune", metavar="RESULTS", help="remove rows that did not build or lost their line")
    parser.add_argument("--since", metavar="REV", help="draw only from lines added since REV")
    parser.add_argument("--count", type=int, help="rows to draw with --since")
    parser.add_argument("--units", nargs="+", metavar="UNIT", help="units to draw from with --since or --class")
    parser.add_argument("--class", dest="only", choices=("control", "datapath"),
                        help="draw --count rows of one class only from the units named")
    args = parser.parse_args()
    root = args.root
    table = args.table or os.path.join(root, TABLE)

    if args.prune:
        with open(args.prune) as handle:
            gone = {f[0] for f in (line.rstrip("\n").split("\t") for line in handle)
                    if len(f) == 5 and f[4] in ("no build", "line gone")}
        existing = read_table(table)
        write_table(table, [r for r in existing if r["row"] not in gone])
        with open(os.path.join(root, PRUNED), "a") as handle:
            for row in existing:
                if row["row"] in gone:
                    handle.write(f"{row['row']}\t{row['file']}\t{row['old']}\n")
        for row in sorted(gone, key=int):
            print(f"removed row {row}")
        return 0

    if args.list is not None:
        for unit in args.list or [u for u in UNITS if present(root, u)]:
            for path, number, full, kind, _, _ in candidates(root, unit):
                print(f"{unit}\t{kind}\t{path}:{number}\t{full}")
        return 0

    existing = read_table(table)
    taken = {(r["file"], r["old"]) for r in existing}
    pruned = []
    if os.path.exists(os.path.join(root, PRUNED)):
        with open(os.path.join(root, PRUNED)) as handle:
            pruned = [line.rstrip("\n").split("\t", 2) for line in handle if line.strip()]
    taken |= {(p[1], p[2]) for p in pruned}
    last_row = max([int(r["row"]) for r in existing] + [int(p[0]) for p in pruned] + [0])
    units = [u for u in UNITS if present(root, u)]
    weights = {u: len(candidates(root, u)) for u in units}

    if args.since or args.only:
        # rows for added lines or for a missing class, all against the test given
        if not args.count or not args.units or not args.test:
            sys.exit("draw: --since and --class need --count, --units and --test")
        UNIT_TEST.update({u: args.test for u in args.units})
        added = added_lines(root, args.since) if args.since else None
        weights = {u: sum(args.only in (None, e[3]) for e in candidates(root, u, taken, added))
                   for u in args.units}
        if not any(weights.values()):
            sys.exit("draw: no candidate lines to draw from")
        shares = largest_remainder(args.count, weights)
        first = last_row + 1
        rows = draw(root, args.units, shares, first, taken, added, args.only)
        write_table(table, existing + rows)
    elif args.add:
        drawn = {r["unit"] for r in existing}
        for unit in args.add:
            if unit not in UNITS or not present(root, unit):
                sys.exit(f"draw: no RTL for unit {unit}")
            if unit in drawn:
                sys.exit(f"draw: unit {unit} already has rows")
        full = largest_remainder(TOTAL, weights)
        shares = {u: full[u] for u in args.add}
        if args.test:
            UNIT_TEST.update({u: args.test for u in args.add})
        first = last_row + 1
        rows = draw(root, args.add, shares, first, taken)
        write_table(table, existing + rows)
    else:
        if existing:
            sys.exit(f"draw: {table} already has rows; use --add for a new unit")
        units = [u for u in units if u not in DRAWN_LATER]
        weights = {u: weights[u] for u in units}
        shares = largest_remainder(TOTAL, weights)
        rows = draw(root, units, shares, 1, taken)
        write_table(table, rows)

    for row in rows:
        print(f"{row['row']:>3} {row['unit']:<11} {row['class']:<8} {row['operator']:<10} {row['file']}:{row['line']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
