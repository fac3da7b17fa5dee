#!/usr/bin/env python3
"""Layout sign-off check of one unit."""

import argparse
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def fail(message):
    print(f"pnr: FAIL {message}")
    sys.exit(1)


def read_report(path):
    figures = {}
    slacks = {}
    unrouted_names = []
    output_hold = {}
    try:
        lines = open(path, encoding="utf-8", errors="replace").read().splitlines()
    except OSError as error:
        fail(f"no report ({error})")

    # Parse the figure lines written by pnr_report.tcl
    for line in lines:
        if not line.startswith("pnr "):
            continue
        fields = line.split()
        if len(fields) == 3 and fields[1] in ("cells", "macros", "unrouted"):
            figures[fields[1]] = int(fields[2])
        elif len(fields) == 3 and fields[1] == "core_area_um2":
            figures["area"] = float(fields[2])
        elif len(fields) == 3 and fields[1] == "clock_uncertainty":
            figures["clock_uncertainty"] = fields[2]
        elif len(fields) == 3 and fields[1] == "unrouted_net":
            unrouted_names.append(fields[2])
        elif len(fields) == 4 and fields[1] in CORNERS and fields[2:] == ["output_hold", "none"]:
            output_hold[fields[1]] = None
        elif (
            len(fields) == 9
            and fields[1] in CORNERS
            and fields[2] == "output_hold"
            and fields[3] == "wns"
            and fields[5] == "outputs"
            and fields[7] == "checked"
        ):
            output_hold[fields[1]] = (float(fields[4]), int(fields[6]), int(fields[8]))
        elif (
            len(fields) == 7
            and fields[1] in CORNERS
            and fields[2] in CHECKS
            and fields[3] == "wns"
            and fields[5] == "tns"
        ):
            slacks[(fields[1], fields[2])] = (float(fields[4]), float(fields[6]))
        else:
            fail(f"unparsed report line: {line}")

    # Require every figure
    for name in ("cells", "macros", "area", "unrouted", "clock_uncertainty"):
        if name not in figures:
            fail(f"report has no {name} figure")
    if figures["clock_uncertainty"] != "same":
        fail("the final constraints do not carry the synthesized clock uncertainty")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                fail(f"report has no {check} slack at the {corner} corner")
        if corner not in output_hold:
            fail(f"report has no output hold figure at the {corner} corner")
    return figures, slacks, unrouted_names, output_hold


def read_drc(path):
    try:
        text = open(path, encoding="utf-8", errors="replace").read()
    except OSError as error:
        fail(f"no route log ({error})")
    counts = re.findall(r"Number of violations = (\d+)", text)
    if not counts:
        fail("route log reports no violation count")
    return int(counts[-1])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--route-log", required=True)
    args = parser.parse_args()

    print(f"pnr: checking {args.unit}")
    figures, slacks, unrouted_names, output_hold = read_report(args.report)
    drc = read_drc(args.route_log)

    # Print the figures as one table row
    row = [
        args.unit,
        str(figures["cells"]),
        str(figures["macros"]),
        f"{figures['area']:.0f}",
    ]
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = slacks[(corner, check)]
            row.append(f"{worst:.0f}/{total:.0f}")
    row += [str(drc), "yes" if figures["unrouted"] == 0 else "no"]
    print("| unit | cells | macros | area um2 | WC setup WNS/TNS ps | WC hold | BC setup | BC hold "
          "| DRC | all routed |")
    print("| " + " | ".join(row) + " |")

    # Fail on any miss
    misses = []
    if figures["unrouted"]:
        misses.append(f"{figures['unrouted']} unrouted nets ({', '.join(unrouted_names)})")
    if drc:
        misses.append(f"{drc} router DRC violations")
    for (corner, check), (worst, _) in sorted(slacks.items()):
        if worst < 0:
            misses.append(f"negative {check} slack {worst:.1f} ps at the {corner} corner")

    # Require a hold check on every block output
    for corner in CORNERS:
        if output_hold[corner] is None:
            print(f"pnr: {corner} no block outputs")
            continue
        worst, outputs, checked = output_hold[corner]
        print(f"pnr: {corner} block output hold {worst:.1f} ps over {checked} of {outputs} outputs")
        if checked != outputs:
            misses.append(f"{outputs - checked} block outputs without a hold check at {corner}")
        elif worst < 0:
            misses.append(f"negative hold slack {worst:.1f} ps at a block output at {corner}")
    if misses:
        for miss in misses:
            print(f"pnr: {args.unit}: {miss}")
        fail(args.unit)
    print(f"pnr: PASS {args.unit}")


if __name__ == "__main__":
    main()
