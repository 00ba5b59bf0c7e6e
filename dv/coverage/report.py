#!/usr/bin/env python3
import argparse
import collections
import os
import re
import sys

TARGET = 0.90

# design files by block and unit, first match wins
GROUPS = [
    (r"jrb_qec_pkg\.sv", "jrb_qec", "qec_pkg"),
    (r"jrb_qec_\w+_if\.sv", "jrb_qec", "qec_if"),
    (r"jrb_qec\.sv", "jrb_qec", "qec_top"),
    (r"jrb_qec_graph(_\w+)?\.sv", "jrb_qec", "qec_graph"),
    (r"jrb_qec_dec(_\w+)?\.sv", "jrb_qec", "qec_dec"),
    (r"jrb_qec_front\.sv", "jrb_qec", "qec_front"),
    (r"jrb_qec_frame(_\w+)?\.sv", "jrb_qec", "qec_frame"),
    (r"jrb_qec_meas\.sv", "jrb_qec", "qec_meas"),
    (r"jrb_qec_host(_\w+)?\.sv", "jrb_qec", "qec_host"),
    (r"jrb_(\w+_)?pkg\.sv", "jrb_top", "packages"),
    (r"jrb_\w+_if\.sv", "jrb_top", "interfaces"),
    (r"jrb_top\.sv", "jrb_top", "top"),
    (r"jrb_ram_sp\.sv", "jrb_top", "ram"),
    (r"jrb_host(_\w+)?\.sv", "jrb_top", "host"),
    (r"jrb_ctrl\.sv", "jrb_top", "ctrl"),
    (r"jrb_rand(_\w+)?\.sv", "jrb_top", "rand"),
    (r"jrb_cliff1(_\w+)?\.sv", "jrb_top", "cliff1"),
    (r"jrb_cliff2(_\w+)?\.sv", "jrb_top", "cliff2"),
    (r"jrb_emit(_\w+)?\.sv", "jrb_top", "emit"),
    (r"jrb_demod(_\w+)?\.sv", "jrb_top", "demod"),
    (r"jrb_disc\.sv", "jrb_top", "disc"),
    (r"jrb_stats\.sv", "jrb_top", "stats"),
]
BLOCKS = ["jrb_top", "jrb_qec"]
UNITS = ["host", "ctrl", "rand", "cliff1", "cliff2", "emit", "demod", "disc", "stats",
         "qec_graph", "qec_dec", "qec_front", "qec_frame", "qec_meas", "qec_host"]
OTHER_GROUPS = ["packages", "interfaces", "top", "ram", "qec_pkg", "qec_if", "qec_top"]

# Verilator's point comments: arms of if/else chains, case items and ?: arms are branches,
# and every line or branch point also marks the source lines of its statements.
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LINE_KINDS = BRANCH_KINDS | {"block"}
POINT_TYPES = {"line", "branch", "user", "covergroup"}


class Failure(Exception):
    pass


def group_of(path):
    name = os.path.basename(path)
    for pattern, block, group in GROUPS:
        if re.fullmatch(pattern, name):
            return block, group
    raise Failure(f"design file {path} belongs to no unit or group")


def is_design(path):
    return path.startswith("rtl/") and not path.startswith("rtl/chk/")


def parse_lines_field(text, where):
    lines = set()
    for part in text.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise Failure(f"{where}: bad line list '{text}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


# READ MERGED DATA
def read_data(path):
    if not os.path.isfile(path):
        raise Failure(f"coverage data {path} is missing")
    points = collections.OrderedDict()
    user = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    with open(path, encoding="utf-8") as data:
        header = data.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            raise Failure(f"{path}:1: unknown header '{header}'")
        for number, text in enumerate(data, start=2):
            where = f"{path}:{number}"
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
            if not match:
                raise Failure(f"{where}: cannot parse '{text.rstrip()}'")
            count = int(match.group(2))
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                if "\x02" not in item:
                    raise Failure(f"{where}: field without value '{item}'")
                key, value = item.split("\x02", 1)
                fields[key] = value
            kind = fields.get("t")
            if kind not in POINT_TYPES:
                raise Failure(f"{where}: unknown point type '{kind}'")
            for key in ("f", "l", "h"):
                if key not in fields:
                    raise Failure(f"{where}: point without '{key}'")
            path_name = os.path.normpath(fields["f"])
            line = int(fields["l"])
            if kind == "user":
                user[fields.get("o", "")] += count
                continue
            if kind == "covergroup":
                if "bin" not in fields:
                    raise Failure(f"{where}: covergroup point without a bin")
                bins[fields["bin"]] += count
                continue
            comment = fields.get("o")
            if comment not in LINE_KINDS:
                raise Failure(f"{where}: unknown point comment '{comment}'")
            listed = {line}
            if "S" in fields:
                listed |= parse_lines_field(fields["S"], where)
            # instances of one module share their source points
            key = (path_name, line, int(fields.get("n", 0)), comment)
            if key not in points:
                points[key] = {"count": 0, "lines": listed}
            points[key]["count"] += count
    return points, user, bins


# EXCLUSIONS
# file:line or file:first-last | point comment or * | text of the first line | reason
def read_exclusions(path, sources):
    exclusions = []
    if not os.path.isfile(path):
        raise Failure(f"exclusion file {path} is missing")
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 4 or not all(parts):
                raise Failure(f"{where}: expected 'file:line | kind | source text | reason'")
            location, kind, source_text, reason = parts
            match = re.fullmatch(r"(rtl/[\w/]+\.sv):(\d+)(?:-(\d+))?", location)
            if not match:
                raise Failure(f"{where}: bad location '{location}'")
            file_name, line = match.group(1), int(match.group(2))
            last = int(match.group(3) or line)
            if last < line:
                raise Failure(f"{where}: bad line range '{location}'")
            if not is_design(file_name):
                raise Failure(f"{where}: {file_name} is not a design file")
            if kind != "*" and kind not in LINE_KINDS:
                raise Failure(f"{where}: unknown point kind '{kind}'")
            lines = sources(file_name)
            if last > len(lines) or source_text not in lines[line - 1]:
                raise Failure(f"{where}: {file_name}:{line} does not hold '{source_text}'")
            exclusions.append({"where": where, "file": file_name, "line": line, "last": last,
                               "kind": kind, "reason": reason, "used": 0})
    return exclusions


def apply_exclusions(points, exclusions):
    excluded = set()
    for exclusion in exclusions:
        for key, point in points.items():
            path_name, line, _, comment = key
            if path_name != exclusion["file"]:
                continue
            if not exclusion["line"] <= line <= exclusion["last"]:
                continue
            if exclusion["kind"] not in ("*", comment):
                continue
            exclusion["used"] += 1
            if point["count"]:
                raise Failure(f"{exclusion['where']}: excluded point {path_name}:{line} "
                              f"({comment}) was hit {point['count']} times")
            excluded.add(key)
        if not exclusion["used"]:
            raise Failure(f"{exclusion['where']}: no coverage point matches")
    return excluded


# FIGURES
class Tally:
    def __init__(self):
        self.lines = 0
        self.lines_hit = 0
        self.branches = 0
        self.branches_hit = 0

    def add(self, other):
        self.lines += other.lines
        self.lines_hit += other.lines_hit
        self.branches += other.branches
        self.branches_hit += other.branches_hit

    @staticmethod
    def ratio(hit, total):
        return hit / total if total else None

    def line_ratio(self):
        return self.ratio(self.lines_hit, self.lines)

    def branch_ratio(self):
        return self.ratio(self.branches_hit, self.branches)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def figures(points, excluded):
    per_file = collections.defaultdict(Tally)
    holes = collections.defaultdict(list)
    line_hits = collections.defaultdict(lambda: collections.defaultdict(int))
    for key, point in points.items():
        path_name, line, column, comment = key
        if not is_design(path_name) or key in excluded:
            continue
        for listed in point["lines"]:
            line_hits[path_name][listed] += point["count"]
        if comment in BRANCH_KINDS:
            tally = per_file[path_name]
            tally.branches += 1
            if point["count"]:
                tally.branches_hit += 1
            else:
                holes[path_name].append((line, f"branch {comment} (column {column})"))
    for path_name, hits in line_hits.items():
        tally = per_file[path_name]
        for line, count in hits.items():
            tally.lines += 1
            if count:
                tally.lines_hit += 1
            else:
                holes[path_name].append((line, "line"))
    return per_file, holes


# TESTS AND COVER POINTS
def check_tests(runs, tests, known_fail, problems):
    summary = collections.Counter()
    for test in tests:
        result_path = os.path.join(runs, f"{test}.result")
        if not os.path.isfile(result_path):
            raise Failure(f"test {test} has no result in {runs}")
        with open(result_path, encoding="utf-8") as result_file:
            result = result_file.read().strip()
        if result not in ("pass", "fail"):
            raise Failure(f"{result_path}: cannot parse '{result}'")
        data_path = os.path.join(runs, f"{test}.dat")
        if result == "pass":
            summary["passed"] += 1
            if not os.path.isfile(data_path):
                raise Failure(f"test {test} passed but wrote no coverage data {data_path}")
        elif test in known_fail:
            summary["known failing"] += 1
        else:
            summary["failed"] += 1
            problems.append(f"test {test} failed in the coverage run")
    return summary


def read_point_names(paths):
    names = collections.OrderedDict()
    for path in paths:
        with open(path, encoding="utf-8") as listing:
            for number, text in enumerate(listing, start=1):
                text = text.split("#", 1)[0].strip()
                if not text:
                    continue
                where = f"{path}:{number}"
                if not re.fullmatch(r"cp_\w+", text):
                    raise Failure(f"{where}: '{text}' is not a cover point name")
                if text in names:
                    raise Failure(f"{where}: {text} is also listed at {names[text]}")
                names[text] = where
    return names


# REPORT
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--benches", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known-fail", default="")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", default="")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    source_cache = {}

    def sources(path_name):
        if path_name not in source_cache:
            if not os.path.isfile(path_name):
                raise Failure(f"source {path_name} is missing")
            with open(path_name, encoding="utf-8") as source:
                source_cache[path_name] = source.read().split("\n")
        return source_cache[path_name]

    problems = []
    tests = args.tests.split()
    if not tests:
        raise Failure("the test list is empty")
    test_summary = check_tests(args.runs, tests, set(args.known_fail.split()), problems)
    points, user, bins = read_data(args.data)
    exclusions = read_exclusions(args.exclusions, sources)
    excluded = apply_exclusions(points, exclusions)
    per_file, holes = figures(points, excluded)

    # every design file is in the data unless it holds no statements
    design_files = sorted(os.path.join("rtl", name) for name in os.listdir("rtl")
                          if name.endswith(".sv"))
    for path_name in per_file:
        if path_name not in design_files:
            raise Failure(f"coverage data names {path_name}, which is not in rtl/")
    per_group = collections.OrderedDict((group, Tally()) for group in UNITS + OTHER_GROUPS)
    per_block = collections.OrderedDict((block, Tally()) for block in BLOCKS)
    members = collections.defaultdict(list)
    for path_name in design_files:
        block, group = group_of(path_name)
        members[group].append(path_name)
        if path_name in per_file:
            per_group[group].add(per_file[path_name])
            per_block[block].add(per_file[path_name])
    design = Tally()
    for tally in per_block.values():
        design.add(tally)

    out = []
    out.append("LINE AND BRANCH COVERAGE (make coverage)")
    out.append("")
    out.append(f"tests: {', '.join(f'{n} {k}' for k, n in sorted(test_summary.items()))}"
               f" of {len(tests)}")
    out.append(f"target: {TARGET:.0%} of lines and of branches, for the design, each block "
               f"and each unit")
    out.append("")
    out.append(f"{'group':12s} {'lines':>15s} {'':>6s} {'branches':>15s} {'':>6s}")

    def row(name, tally):
        return (f"{name:12s} {tally.lines_hit:7d} / {tally.lines:5d} "
                f"{percent(tally.lines_hit, tally.lines)} "
                f"{tally.branches_hit:7d} / {tally.branches:5d} "
                f"{percent(tally.branches_hit, tally.branches)}")

    out.append(row("design", design))
    for block, tally in per_block.items():
        out.append(row(block, tally))
    for group, tally in per_group.items():
        out.append(row(group, tally))
    targets = [("design", design)] + list(per_block.items())
    targets += [(unit, per_group[unit]) for unit in UNITS]
    for name, tally in targets:
        for what, ratio in (("lines", tally.line_ratio()), ("branches", tally.branch_ratio())):
            if ratio is None:
                problems.append(f"{name} has no {what} in the coverage data")
            elif ratio < TARGET:
                problems.append(f"{name} {what} {100 * ratio:.1f}% is under {TARGET:.0%}")

    out.append("")
    out.append("FILES BY GROUP")
    for group in per_group:
        out.append(f"{group:12s} {' '.join(os.path.basename(p) for p in members[group])}")

    out.append("")
    out.append("FILES")
    for group in per_group:
        for path_name in members[group]:
            if path_name in per_file:
                out.append(row(os.path.basename(path_name), per_file[path_name]))
            else:
                out.append(f"{os.path.basename(path_name):12s} no coverage points")

    out.append("")
    out.append("EXCLUSIONS")
    for exclusion in exclusions:
        span = f"{exclusion['line']}" + (f"-{exclusion['last']}" if exclusion["last"] != exclusion["line"] else "")
        out.append(f"{exclusion['file']}:{span} {exclusion['kind']} "
                   f"({exclusion['used']} points): {exclusion['reason']}")
    if not exclusions:
        out.append("none")

    # A point of a testbench or checker may exist only in the builds of some distances, so each
    # listed point is looked up in every bench and counts the hits of all of them.
    if not os.path.isdir(args.benches):
        raise Failure(f"bench data folder {args.benches} is missing")
    bench_names = collections.defaultdict(list)
    for bench_file in sorted(os.listdir(args.benches)):
        if not bench_file.endswith(".dat"):
            continue
        _, bench_user, bench_bins = read_data(os.path.join(args.benches, bench_file))
        for name in set(bench_user) | set(bench_bins):
            bench_names[name].append(bench_file[:-4])

    out.append("")
    out.append("COVER POINTS")
    point_files = args.points.split()
    names = read_point_names(point_files)
    if not point_files:
        problems.append("no dv/coverage/points_*.txt file lists the cover points")
        out.append("no points files")
    for name, where in names.items():
        if name in user and name in bins:
            raise Failure(f"{where}: {name} is both a cover property and a covergroup bin")
        if name in user:
            hits = user[name]
        elif name in bins:
            hits = bins[name]
        else:
            problems.append(f"cover point {name} ({where}) is missing from the data")
            out.append(f"{name:40s} missing")
            continue
        if not hits:
            problems.append(f"cover point {name} ({where}) was never hit")
        out.append(f"{name:40s} {hits:10d}  {' '.join(bench_names.get(name, []))}")

    out.append("")
    out.append("HOLES")
    for group in per_group:
        for path_name in members[group]:
            for line, what in sorted(holes.get(path_name, [])):
                text = sources(path_name)[line - 1].strip()
                out.append(f"{group:10s} {path_name}:{line} {what}: {text}")

    out.append("")
    out.append("PROBLEMS" if problems else "TARGET MET")
    out.extend(problems)

    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    with open(args.out, "w", encoding="utf-8") as report:
        report.write("\n".join(out) + "\n")
    summary_end = out.index("FILES BY GROUP")
    print("\n".join(out[:summary_end]))
    print(f"full report in {args.out}")
    if problems:
        print("coverage FAILED:")
        for problem in problems:
            print(f"  {problem}")
        return 1
    print("coverage target met")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Failure as failure:
        print(f"coverage FAILED: {failure}")
        sys.exit(1)
