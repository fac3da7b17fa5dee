#!/usr/bin/env python3
"""Coverage check of the shipped RTL against the merged Verilator coverage."""

import argparse
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0

# Units of the README, matched on the file name in order
UNITS = [
    ("lane", r"gsl_lane(_rx|_tx)?\.sv$"),
    ("ml", r"gsl_ml_\w+\.sv$"),
    ("framer/deframer", r"gsl_(framer|deframer)\.sv$"),
    ("retry_tx", r"gsl_retry_tx(_\w+)?\.sv$"),
    ("retry_rx", r"gsl_retry_rx\.sv$"),
    ("link_ctrl", r"gsl_link_ctrl\.sv$"),
    ("mac", r"gsl_mac(_\w+)?\.sv$"),
    ("vc", r"gsl_vc_\w+\.sv$"),
    ("bc", r"gsl_bc(_\w+)?\.sv$"),
    ("regs/stats", r"gsl_(regs|stats|regs_pkg)\.sv$"),
    ("common", r"gsl_(pkg|ram_1r1w|secded_enc|secded_dec|crc8|crc16|tmr_copy|tmr_reg|top)\.sv$"),
]

# Point kinds that count as branches: each arm of an if, an else-if chain or a ternary, and
# each case item
BRANCH_KINDS = {"if", "else", "elsif", "cond_then", "cond_else", "case"}
COVER_DIR = os.path.join("dv", "cover") + os.sep
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")


class CheckError(Exception):
    pass


def fail(message):
    raise CheckError(message)


def unit_of(path):
    for unit, pattern in UNITS:
        if re.search(pattern, path):
            return unit
    fail(f"{path} belongs to no unit of the report")


def read_file_list(path):
    files = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-") or line.startswith("+"):
                fail(f"{path}:{number}: option in the file list is not understood: {line}")
            files.append(os.path.normpath(line))
    return files


def read_points(path):
    """Return the points of a coverage data file as (fields, count)."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = POINT_RE.match(line)
            if not match:
                fail(f"{path}:{number}: line not understood: {line[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, sep, value = item.partition("\x02")
                if not sep:
                    fail(f"{path}:{number}: field not understood: {item[:40]}")
                fields[key] = value
            for key in ("f", "l", "t", "o"):
                if key not in fields:
                    fail(f"{path}:{number}: point without field {key}")
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path} holds no coverage point")
    return points


def read_info(path):
    """Return {file: {line: count}} from the lcov DA records."""
    lines = {}
    current = None
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if line.startswith("SF:"):
                current = os.path.normpath(line[3:])
                lines.setdefault(current, {})
            elif line.startswith("DA:"):
                if current is None:
                    fail(f"{path}:{number}: DA record outside a file section")
                parts = line[3:].split(",")
                if len(parts) < 2 or not parts[0].isdigit() or not parts[1].isdigit():
                    fail(f"{path}:{number}: DA record not understood: {line}")
                table = lines[current]
                table[int(parts[0])] = max(table.get(int(parts[0]), 0), int(parts[1]))
            elif line == "end_of_record":
                current = None
            elif re.match(r"^(TN|BRDA|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):", line) or not line:
                continue
            else:
                fail(f"{path}:{number}: record not understood: {line}")
    return lines


def read_exclusions(path):
    """Return the exclusion rows, each located again by its text if its line moved."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            parts = line.split("\t")
            if len(parts) != 5 or not parts[4].strip():
                fail(f"{path}:{number}: an exclusion needs file, line, points, text and reason")
            source, line_no, kinds, text, reason = parts
            if kinds == "file":
                rows.append((number, os.path.normpath(source), 0, {"file"}, "", reason))
                continue
            first, _, last = line_no.partition("-")
            if not first.isdigit() or not (last.isdigit() or not last):
                fail(f"{path}:{number}: line number not understood: {line_no}")
            span = int(last) - int(first) if last else 0
            if span < 0:
                fail(f"{path}:{number}: line range runs backwards: {line_no}")
            kinds = set(kinds.split(","))
            if not kinds <= (BRANCH_KINDS | {"all", "block"}):
                fail(f"{path}:{number}: point kind not understood: {','.join(sorted(kinds))}")
            rows.append((number, os.path.normpath(source), (int(first), span), kinds, text.strip(),
                         reason))
    located = []
    for number, source, line_no, kinds, text, reason in rows:
        if not os.path.exists(source):
            fail(f"exclusion on line {number}: {source} does not exist")
        if kinds == {"file"}:
            located.append((source, 0, kinds, reason))
            continue
        first, span = line_no
        with open(source, encoding="utf-8") as handle:
            body = [entry.strip() for entry in handle]
        if not (0 < first <= len(body) and body[first - 1] == text):
            hits = [index + 1 for index, entry in enumerate(body) if entry == text]
            if len(hits) != 1:
                fail(f"exclusion on line {number}: '{text}' is not at {source}:{first} and "
                     f"found {len(hits)} times elsewhere")
            first = hits[0]
        for offset in range(span + 1):
            located.append((source, first + offset, kinds, reason))
    return located


def read_cover_list(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split("\t")]
            if len(parts) == 3 and parts[2] != "-":
                rows.append((*parts, ""))
            elif len(parts) == 4 and parts[2] == "-" and parts[3]:
                rows.append(tuple(parts))
            else:
                fail(f"{path}:{number}: a cover point needs module, name and test, or - and "
                     "the reason no test hits it")
    return rows


def test_name(path):
    parts = os.path.normpath(path).split(os.sep)
    if parts[-1] == "coverage.dat":
        return f"dv/unit/{parts[-2]}"
    return os.path.splitext(parts[-1])[0].split("@")[0]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--info", required=True)
    parser.add_argument("--files", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    # Read the design's files, the exclusions and the merged data
    print("coverage: reading the merged data")
    design = read_file_list(args.files)
    exclusions = read_exclusions(args.exclusions)
    info = read_info(args.info)
    merged = read_points(args.merged)

    excluded_lines = defaultdict(set)
    excluded_points = defaultdict(set)
    excluded_files = set()
    for source, line_no, kinds, _ in exclusions:
        if source not in design:
            fail(f"exclusion names {source}, which is not in {args.files}")
        if kinds == {"file"}:
            excluded_files.add(source)
        if "all" in kinds:
            excluded_lines[source].add(line_no)
        excluded_points[(source, line_no)] |= kinds

    # Count lines per file from the lcov records
    report = []
    unit_lines = defaultdict(lambda: [0, 0])
    unit_branches = defaultdict(lambda: [0, 0])
    missing = [source for source in design if source not in info and source not in excluded_files]
    if missing:
        fail(f"no coverage section for {', '.join(missing)}")
    for source in design:
        if source in excluded_files:
            if info.get(source):
                fail(f"{source} is excluded as a file without statements but has coverage lines")
            continue
        for line_no, count in info[source].items():
            if line_no in excluded_lines[source]:
                continue
            unit_lines[unit_of(source)][1] += 1
            if count > 0:
                unit_lines[unit_of(source)][0] += 1

    # Count branches from the points, summed over every instance and build
    branches = defaultdict(int)
    user = defaultdict(int)
    for fields, count in merged:
        source = os.path.normpath(fields["f"])
        if fields["t"] == "user":
            if source.startswith(COVER_DIR):
                user[(fields.get("page", "").replace("v_user/", ""), fields["o"])] += count
            continue
        if source not in design:
            continue
        kind = fields["o"]
        if kind not in BRANCH_KINDS | {"block"}:
            fail(f"point of kind {kind} at {source}:{fields['l']} is not understood")
        if kind in BRANCH_KINDS:
            line_no = int(fields["l"])
            dropped = excluded_points.get((source, line_no), set())
            if "all" in dropped or kind in dropped:
                continue
            key = (source, line_no, fields.get("n", ""), kind)
            branches[key] += count
    for (source, _, _, _), count in branches.items():
        unit_branches[unit_of(source)][1] += 1
        if count > 0:
            unit_branches[unit_of(source)][0] += 1

    # Report per unit and for the block
    report.append(f"{'Unit':18} {'Lines':>18} {'Branches':>18}")
    for unit, _ in UNITS:
        lines_hit, lines_total = unit_lines[unit]
        branches_hit, branches_total = unit_branches[unit]
        if lines_total == 0:
            fail(f"unit {unit} has no line in the coverage data")
        report.append(f"{unit:18} {lines_hit:6}/{lines_total:<6} {percent(lines_hit, lines_total):5.1f}% "
                      f"{branches_hit:6}/{branches_total:<6} "
                      f"{percent(branches_hit, branches_total):5.1f}%")
    lines_hit = sum(value[0] for value in unit_lines.values())
    lines_total = sum(value[1] for value in unit_lines.values())
    branches_hit = sum(value[0] for value in unit_branches.values())
    branches_total = sum(value[1] for value in unit_branches.values())
    block_lines = percent(lines_hit, lines_total)
    block_branches = percent(branches_hit, branches_total)
    report.append(f"{'block':18} {lines_hit:6}/{lines_total:<6} {block_lines:5.1f}% "
                  f"{branches_hit:6}/{branches_total:<6} {block_branches:5.1f}%")
    report.append(f"excluded lines: {len(exclusions)}")

    # Check each cover point in the merged data and in its named test
    print("coverage: checking the cover points")
    per_test = defaultdict(lambda: defaultdict(int))
    for path in args.data:
        for fields, count in read_points(path):
            if fields["t"] == "user" and os.path.normpath(fields["f"]).startswith(COVER_DIR):
                key = (fields.get("page", "").replace("v_user/", ""), fields["o"])
                per_test[test_name(path)][key] += count
    listed = read_cover_list(args.cover_points)
    problems = []
    listed_keys = set()
    for module, name, test, reason in listed:
        listed_keys.add((module, name))
        if (module, name) not in user:
            problems.append(f"cover point {module}.{name} is not in the coverage data")
        elif test == "-":
            if user[(module, name)] > 0:
                problems.append(f"cover point {module}.{name} is hit now, name its test")
            else:
                report.append(f"cover {module}.{name}: KNOWN GAP, not hit, {reason}")
        elif user[(module, name)] == 0:
            problems.append(f"cover point {module}.{name} is not hit")
        elif test not in per_test:
            problems.append(f"cover point {module}.{name} names {test}, which gave no data")
        elif per_test[test][(module, name)] == 0:
            problems.append(f"cover point {module}.{name} is not hit by its test {test}")
        else:
            report.append(f"cover {module}.{name}: {user[(module, name)]} hits, "
                          f"{per_test[test][(module, name)]} in {test}")
    for module, name in sorted(user):
        if (module, name) not in listed_keys:
            problems.append(f"cover point {module}.{name} has no row in {args.cover_points}")

    # Fail below the target
    if block_lines < TARGET:
        problems.append(f"line coverage {block_lines:.1f}% is below {TARGET:.0f}%")
    if block_branches < TARGET:
        problems.append(f"branch coverage {block_branches:.1f}% is below {TARGET:.0f}%")
    report.extend(problems)
    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))
    if problems:
        print(f"coverage: FAILED, {len(problems)} problems")
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CheckError, OSError, ValueError) as error:
        print(f"coverage: FAILED, {error}")
        sys.exit(1)
