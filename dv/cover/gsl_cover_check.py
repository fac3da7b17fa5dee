#!/usr/bin/env python3
# Coverage check of the shipped RTL

import argparse
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0

# Units of the report, matched on the file name in order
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
    ("tx_count", r"gsl_tx_count\.sv$"),
    ("common", r"gsl_(pkg|ram_1r1w|secded_enc|secded_dec|crc8|crc16|tmr_copy|tmr_reg|top)\.sv$"),
]

# Count every arm of an if, else-if chain or ternary and every case item as a branch
BRANCH_KINDS = {"if", "else", "elsif", "cond_then", "cond_else", "case"}
COVER_DIR = os.path.join("dv", "cover") + os.sep


def fail(message):
    print(f"coverage: FAILED, {message}")
    sys.exit(1)


def unit_of(path):
    for unit, pattern in UNITS:
        if re.search(pattern, path):
            return unit
    fail(f"{path} belongs to no unit of the report")


def table_rows(path):
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            if raw.strip() and not raw.startswith("#"):
                yield number, [part.strip() for part in raw.rstrip("\n").split("\t")]


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                fail(f"{path}:{number}: line not understood: {line[:80]}")
            items = [item.partition("\x02") for item in match.group(1).split("\x01") if item]
            if any(not sep for _, sep, _ in items):
                fail(f"{path}:{number}: field not understood")
            fields = {key: value for key, _, value in items}
            if not {"f", "l", "t", "o"} <= fields.keys():
                fail(f"{path}:{number}: point without a file, line, type or kind")
            fields["f"] = os.path.normpath(fields["f"])
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path} holds no coverage point")
    return points


def read_lines(path):
    lines = {}
    source = None
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if line.startswith("SF:"):
                source = os.path.normpath(line[3:])
                lines.setdefault(source, {})
            elif re.match(r"^DA:\d+,\d+(,.*)?$", line) and source:
                line_no, count = (int(part) for part in line[3:].split(",")[:2])
                lines[source][line_no] = max(lines[source].get(line_no, 0), count)
            elif line == "end_of_record":
                source = None
            elif line and not re.match(r"^(TN|BRDA|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):", line):
                fail(f"{path}:{number}: record not understood: {line}")
    return lines


def read_exclusions(path, design):
    rows = []
    for number, parts in table_rows(path):
        if len(parts) != 5 or not parts[4]:
            fail(f"{path}:{number}: an exclusion needs file, line, points, text and reason")
        source, span, kinds, text, _ = parts
        source = os.path.normpath(source)
        if source not in design:
            fail(f"{path}:{number}: {source} is not a file of the design")
        if kinds == "file":
            rows.append((number, source, [0], {"file"}))
            continue
        match = re.match(r"^(\d+)(?:-(\d+))?$", span)
        kinds = set(kinds.split(","))
        if not match or not kinds <= BRANCH_KINDS | {"all", "block"}:
            fail(f"{path}:{number}: line or point kind not understood")
        first = int(match.group(1))
        last = int(match.group(2) or first)

        # Find the row again by its text if its line moved
        with open(source, encoding="utf-8") as handle:
            body = [entry.strip() for entry in handle]
        if not (0 < first <= len(body) and body[first - 1] == text):
            hits = [index + 1 for index, entry in enumerate(body) if entry == text]
            if len(hits) != 1:
                fail(f"{path}:{number}: '{text}' is not at {source}:{first} and found "
                     f"{len(hits)} times elsewhere")
            last += hits[0] - first
            first = hits[0]
        if last < first:
            fail(f"{path}:{number}: line range runs backwards")
        rows.append((number, source, list(range(first, last + 1)), kinds))
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def test_name(path):
    parts = os.path.normpath(path).split(os.sep)
    if parts[-1] == "coverage.dat":
        return f"dv/unit/{parts[-2]}"
    return os.path.splitext(parts[-1])[0].split("@")[0]


def cover_key(fields):
    return (fields.get("page", "").replace("v_user/", ""), fields["o"])


def main():
    parser = argparse.ArgumentParser()
    for option in ("merged", "info", "files", "exclusions", "cover-points", "report"):
        parser.add_argument(f"--{option}", required=True)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    # Read the file list, the exclusions and the merged data
    print("coverage: reading the merged data")
    design = []
    with open(args.files, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("//")[0].strip()
            if line[:1] in ("-", "+"):
                fail(f"{args.files}:{number}: option in the file list is not understood: {line}")
            if line:
                design.append(os.path.normpath(line))
    exclusions = read_exclusions(args.exclusions, design)
    lines = read_lines(args.info)
    merged = read_points(args.merged)

    # Drop excluded lines and points, and fail on an exclusion that matches nothing
    dropped = defaultdict(set)
    excluded_files = set()
    for number, source, span, kinds in exclusions:
        if kinds == {"file"}:
            excluded_files.add(source)
            continue
        matched = False
        for line_no in span:
            if "all" in kinds or "block" in kinds:
                matched |= lines.get(source, {}).pop(line_no, None) is not None
            dropped[(source, line_no)] |= BRANCH_KINDS if "all" in kinds else kinds
        matched |= any(fields["f"] == source and int(fields["l"]) in span
                       and fields["o"] in dropped[(source, int(fields["l"]))]
                       for fields, _ in merged)
        if not matched:
            fail(f"exclusion on line {number} of {args.exclusions} matches no line or point")

    # Count lines per unit
    unit_lines = defaultdict(lambda: [0, 0])
    for source in design:
        if source in excluded_files:
            continue
        if source not in lines:
            fail(f"no coverage section for {source}")
        for count in lines[source].values():
            unit_lines[unit_of(source)][0] += count > 0
            unit_lines[unit_of(source)][1] += 1

    # Count branches summed over every instance, and the cover points
    branches = defaultdict(int)
    user = defaultdict(int)
    for fields, count in merged:
        source = fields["f"]
        if fields["t"] == "user":
            if source.startswith(COVER_DIR):
                user[cover_key(fields)] += count
        elif source in design and source not in excluded_files:
            kind = fields["o"]
            if kind not in BRANCH_KINDS | {"block"}:
                fail(f"point of kind {kind} at {source}:{fields['l']} is not understood")
            if kind in BRANCH_KINDS and kind not in dropped[(source, int(fields["l"]))]:
                branches[(source, fields["l"], fields.get("n", ""), kind)] += count
    unit_branches = defaultdict(lambda: [0, 0])
    for (source, _, _, _), count in branches.items():
        unit_branches[unit_of(source)][0] += count > 0
        unit_branches[unit_of(source)][1] += 1

    # Report per unit and for the block
    for unit, _ in UNITS:
        if unit_lines[unit][1] == 0:
            fail(f"unit {unit} has no line in the coverage data")
    unit_lines["block"] = [sum(unit_lines[unit][index] for unit, _ in UNITS) for index in (0, 1)]
    unit_branches["block"] = [sum(unit_branches[unit][index] for unit, _ in UNITS) for index in (0, 1)]
    report = [f"{'Unit':18} {'Lines':>18} {'Branches':>18}"]
    for unit in [name for name, _ in UNITS] + ["block"]:
        (line_hit, line_total), (branch_hit, branch_total) = unit_lines[unit], unit_branches[unit]
        report.append(f"{unit:18} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):5.1f}% "
                      f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):5.1f}%")
    report.append(f"excluded lines: {sum(len(span) for _, _, span, _ in exclusions)}")

    # Check each cover point in the merged data and in the test that must hit it
    print("coverage: checking the cover points")
    per_test = defaultdict(lambda: defaultdict(int))
    for path in args.data:
        for fields, count in read_points(path):
            if fields["t"] == "user" and fields["f"].startswith(COVER_DIR):
                per_test[test_name(path)][cover_key(fields)] += count
    problems = []
    listed = set()
    for number, parts in table_rows(args.cover_points):
        if not (len(parts) == 3 and parts[2] != "-" or len(parts) == 4 and parts[2] == "-"
                and parts[3]):
            fail(f"{args.cover_points}:{number}: a cover point needs module, name and test, or - "
                 "and the reason no test hits it")
        module, name, test = parts[:3]
        key = (module, name)
        listed.add(key)
        if key not in user:
            problems.append(f"cover point {module}.{name} is not in the coverage data")
        elif test == "-" and user[key] > 0:
            problems.append(f"cover point {module}.{name} is hit now, name its test")
        elif test == "-":
            report.append(f"cover {module}.{name}: KNOWN GAP, not hit, {parts[3]}")
        elif user[key] == 0:
            problems.append(f"cover point {module}.{name} is not hit")
        elif test not in per_test:
            problems.append(f"cover point {module}.{name} names {test}, which gave no data")
        elif per_test[test][key] == 0:
            problems.append(f"cover point {module}.{name} is not hit by its test {test}")
        else:
            report.append(f"cover {module}.{name}: {user[key]} hits, {per_test[test][key]} in {test}")
    for module, name in sorted(user.keys() - listed):
        problems.append(f"cover point {module}.{name} has no row in {args.cover_points}")

    # Fail below the target
    for figure, (hit, total) in (("line", unit_lines["block"]), ("branch", unit_branches["block"])):
        if percent(hit, total) < TARGET:
            problems.append(f"{figure} coverage {percent(hit, total):.1f}% is below {TARGET:.0f}%")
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
    except (OSError, ValueError) as error:
        fail(error)
