#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"{path} missing")
    return path.read_text(errors="replace").splitlines()


def slack_sections(lines):
    sections = {}
    index = 0
    while index < len(lines):
        match = re.fullmatch(r"corner (\S+) (setup|hold)", lines[index].strip())
        index += 1
        if not match:
            continue
        key = (match.group(1), match.group(2))
        if index + 1 >= len(lines) or not lines[index].split()[:2] == ["Group", "Slack"]:
            raise CheckError(f"no slack table after 'corner {key[0]} {key[1]}'")
        if not re.fullmatch(r"-+", lines[index + 1].strip()):
            raise CheckError(f"unparsed line in slack table of {key}: {lines[index + 1]!r}")
        index += 2
        slacks = {}
        while index < len(lines) and lines[index].strip():
            fields = lines[index].split()
            if len(fields) != 2 or not re.fullmatch(r"-?\d+(\.\d+)?", fields[1]):
                raise CheckError(f"unparsed line in slack table of {key}: {lines[index]!r}")
            slacks[fields[0]] = float(fields[1])
            index += 1
        if not slacks:
            raise CheckError(f"empty slack table for corner {key[0]} {key[1]}")
        sections[key] = slacks
    return sections


def single(lines, pattern, what):
    values = [m for m in (re.search(pattern, line) for line in lines) if m]
    if not values:
        raise CheckError(f"no line with {what}")
    return values[-1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=Path, help="flow work folder (WORK_HOME)")
    parser.add_argument("--design", required=True, help="DESIGN_NICKNAME")
    parser.add_argument("--corners", default="WC BC")
    args = parser.parse_args()

    base = Path("asap7") / args.design / "base"
    logs = args.work / "logs" / base
    reports = args.work / "reports" / base
    corners = args.corners.split()
    failures = []

    try:
        signoff = read(reports / "6_signoff.rpt")
        final = read(logs / "6_report.log")
        route = read(logs / "5_2_route.log")
        drc_report = read(reports / "5_route_drc.rpt")

        sections = slack_sections(signoff)
        cells = int(single(signoff, r"^cells (\d+)$", "the cell count").group(1))
        macros = int(single(signoff, r"^macros (\d+)$", "the macro count").group(1))
        unrouted = int(single(signoff, r"^unrouted nets (\d+)$", "the unrouted net count").group(1))
        area = single(final, r"Design area ([\d.]+) \S+ ([\d.]+)% utilization", "the design area")
        router_drc = int(single(route, r"Number of violations = (\d+)", "the router violation count").group(1))
        report_drc = sum(1 for line in drc_report if line.startswith("violation type"))
    except CheckError as error:
        print(f"check_pnr: FAIL: {error}")
        return 1

    print(f"cells                 {cells} ({macros} macros)")
    print(f"area                  {area.group(1)} um^2, {area.group(2)}% utilization")
    for corner in corners:
        for check in ("setup", "hold"):
            slacks = sections.get((corner, check))
            if slacks is None:
                failures.append(f"no {check} slack for corner {corner}")
                continue
            group, worst = min(slacks.items(), key=lambda item: item[1])
            print(f"{check:5} slack {corner:3}       {worst:.1f} ps ({group})")
            if worst < 0:
                failures.append(f"negative {check} slack at {corner}: {worst:.1f} ps")
    print(f"router DRC violations {router_drc} (report lists {report_drc})")
    print(f"unrouted nets         {unrouted}")

    if router_drc or report_drc:
        failures.append("router DRC violations")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")

    for failure in failures:
        print(f"check_pnr: FAIL: {failure}")
    if not failures:
        print("check_pnr: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
