#!/usr/bin/env python3
"""Line, branch and cover-point summary of the RTL from a merged Verilator coverage file."""

import argparse
import fnmatch
import os
import re
import sys

TARGET = 90.0

# units by file name, first match wins
UNITS = [
    ("ingress", "rtl/rhn_ingress*.sv"),
    ("hazard", "rtl/rhn_hazard.sv"),
    ("sf", "rtl/rhn_sf*.sv"),
    ("flow", "rtl/rhn_flow*.sv"),
    ("snoop", "rtl/rhn_snoop.sv"),
    ("dbuf", "rtl/rhn_dbuf.sv"),
    ("mem", "rtl/rhn_mem_*.sv"),
    ("cfg", "rtl/rhn_cfg*.sv"),
    ("top", "rtl/rhn_top_*.sv"),
    ("top", "rtl/rhn_core.sv"),
    ("lib", "rtl/*.sv"),
]


class ParseError(Exception):
    pass


def unit_of(path):
    for unit, pattern in UNITS:
        if fnmatch.fnmatch(path, pattern):
            return unit
    raise ParseError(f"{path}: no unit")


def read_filelist(path, seen=None):
    seen = seen if seen is not None else set()
    if not os.path.isfile(path):
        raise ParseError(f"{path}: file list missing")
    if path in seen:
        return []
    seen.add(path)
    files = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                files += read_filelist(line[3:].strip(), seen)
            elif line.startswith("-") or line.startswith("+"):
                continue
            else:
                files.append(os.path.normpath(line))
    return files


def read_data(path):
    if not os.path.isfile(path):
        raise ParseError(f"{path}: coverage data missing")
    points = []
    entry = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="surrogateescape") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage-"):
                continue
            match = entry.match(line)
            if not match:
                raise ParseError(f"{path}:{number}: unexpected line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                if "\x02" not in item:
                    raise ParseError(f"{path}:{number}: field without value")
                key, value = item.split("\x02", 1)
                fields[key] = value
            for key in ("f", "l", "page", "o"):
                if key not in fields:
                    raise ParseError(f"{path}:{number}: no '{key}' field")
            fields["count"] = int(match.group(2))
            points.append(fields)
    if not points:
        raise ParseError(f"{path}: no coverage points")
    return points


def span_lines(point):
    text = point.get("S", "")
    if not text:
        return [int(point["l"])]
    lines = []
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines += range(int(first), int(last) + 1)
        else:
            lines.append(int(part))
    return lines


def read_exclusions(path, rtl_files):
    """Each entry is 'glob | first line text | reason' and excludes a region.

    A region opened by a preprocessor conditional runs to its matching endif,
    any other region is the one line.
    """
    if not os.path.isfile(path):
        raise ParseError(f"{path}: missing")
    excluded = {}
    entries = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 3 or not all(parts):
                raise ParseError(f"{path}:{number}: expected 'glob | text | reason'")
            entries.append((number, *parts))
    for number, pattern, text, _ in entries:
        matched = 0
        for name in rtl_files:
            if not fnmatch.fnmatch(name, pattern):
                continue
            with open(name) as source:
                lines = source.read().split("\n")
            index = 0
            while index < len(lines):
                if lines[index].strip() != text:
                    index += 1
                    continue
                matched += 1
                first = index
                if text.startswith("`if"):
                    depth = 0
                    while index < len(lines):
                        stripped = lines[index].strip()
                        if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
                            depth += 1
                        elif stripped.startswith("`endif"):
                            depth -= 1
                            if depth == 0:
                                break
                        index += 1
                    if depth != 0:
                        raise ParseError(f"{name}:{first + 1}: region not closed")
                excluded.setdefault(name, set()).update(range(first + 1, index + 2))
                index += 1
        if matched == 0:
            raise ParseError(f"{path}:{number}: '{text}' matches nothing in {pattern}")
    return excluded


def read_known_miss(path):
    """Entries: 'unit|overall line|branch measured% reason' or 'cover Name reason'."""
    if not os.path.isfile(path):
        raise ParseError(f"{path}: missing")
    figures = {}
    covers = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 3)
            if parts[0] == "cover" and len(parts) >= 3:
                covers[parts[1]] = " ".join(parts[2:])
            elif len(parts) == 4 and parts[1] in ("line", "branch") and parts[2].endswith("%"):
                figures[(parts[0], parts[1])] = (parts[2], parts[3])
            else:
                raise ParseError(f"{path}:{number}: unexpected entry")
    return figures, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--annotated", required=True)
    parser.add_argument("--filelist", action="append", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-miss", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--uncovered", type=int, default=12)
    args = parser.parse_args()

    # the union of both tops, each file once
    rtl_files = []
    listed = {}
    for filelist in args.filelist:
        listed[filelist] = [f for f in read_filelist(filelist) if f.startswith("rtl/")]
        if not listed[filelist]:
            raise ParseError(f"{filelist}: no RTL files")
        rtl_files += [f for f in listed[filelist] if f not in rtl_files]
    own_files = {}
    for filelist, names in listed.items() if len(listed) > 1 else ():
        others = {f for other, list_files in listed.items() if other != filelist for f in list_files}
        own_files[filelist] = [f for f in names if f not in others]
    for name in rtl_files:
        if not os.path.isfile(name):
            raise ParseError(f"{name}: listed but missing")
    excluded = read_exclusions(args.exclusions, rtl_files)
    known_figures, known_covers = read_known_miss(args.known_miss)
    points = read_data(args.data)
    if not os.path.isdir(args.annotated):
        raise ParseError(f"{args.annotated}: annotated report missing")

    # sum every point over its instances
    lines = {}
    branches = {}
    covers = {}
    excluded_points = 0
    for point in points:
        name = os.path.normpath(point["f"])
        if name not in rtl_files:
            continue
        kind = point["page"].split("/")[0]
        line = int(point["l"])
        key = (name, line, point.get("n", ""), point["o"])
        if kind == "v_user":
            covers.setdefault((name, point["o"]), [0, 0, line])
            covers[(name, point["o"])][0] += point["count"]
            covers[(name, point["o"])][1] += 1
            continue
        if line in excluded.get(name, ()):
            excluded_points += 1
            continue
        if kind == "v_line":
            entry = lines.setdefault(key, [0, span_lines(point)])
            entry[0] += point["count"]
            if point["o"] == "case":
                branches[key] = branches.get(key, 0) + point["count"]
        elif kind == "v_branch":
            branches[key] = branches.get(key, 0) + point["count"]
        else:
            raise ParseError(f"{name}:{line}: unknown coverage page {point['page']}")

    # a source line is covered when every point spanning it was reached
    line_state = {}
    for (name, _, _, _), (count, span) in lines.items():
        for number in span:
            if number in excluded.get(name, ()):
                continue
            previous = line_state.get((name, number), True)
            line_state[(name, number)] = previous and count > 0

    files = {}
    for name in rtl_files:
        files[name] = {"lines": [0, 0], "branches": [0, 0], "missed": []}
    for (name, number), hit in line_state.items():
        files[name]["lines"][1] += 1
        if hit:
            files[name]["lines"][0] += 1
        else:
            files[name]["missed"].append(number)
    missed_branches = {}
    for (name, number, _, comment), count in branches.items():
        files[name]["branches"][1] += 1
        if count:
            files[name]["branches"][0] += 1
        else:
            missed_branches.setdefault(name, []).append(f"{number}:{comment}")

    totals = {}
    for name, data in files.items():
        unit = unit_of(name)
        for scope in (unit, "overall"):
            total = totals.setdefault(scope, {"lines": [0, 0], "branches": [0, 0]})
            for metric in ("lines", "branches"):
                total[metric][0] += data[metric][0]
                total[metric][1] += data[metric][1]
    if totals["overall"]["lines"][1] == 0 or totals["overall"]["branches"][1] == 0:
        raise ParseError("no RTL line or branch points found")

    # the files of one top only must show points, or that variant gave no data
    for filelist, own in own_files.items():
        if not any(files[name]["lines"][1] for name in own):
            raise ParseError(f"{filelist}: no coverage points in {', '.join(own)}")

    for name in rtl_files:
        base = os.path.basename(name)
        if files[name]["lines"][1] and not os.path.isfile(os.path.join(args.annotated, base)) \
                and not os.path.isfile(os.path.join(args.annotated, name)):
            raise ParseError(f"{name}: not in the annotated report")

    out = []
    failed = False
    out.append(f"{'unit':10} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}  status")
    order = [unit for unit, _ in UNITS]
    scopes = sorted({unit_of(n) for n in rtl_files}, key=order.index) + ["overall"]
    for scope in scopes:
        total = totals[scope]
        # only the overall figures gate, and a listed miss never waives them
        status = []
        for metric, label in (("lines", "line"), ("branches", "branch")):
            value = percent(*total[metric])
            known = known_figures.get((scope, label))
            if value < TARGET:
                status.append(f"{label} below {TARGET:.0f}%" + (f" ({known[0]} listed)" if known else ""))
                if scope == "overall":
                    failed = True
            elif known:
                status.append(f"{label} listed as a miss but met")
        out.append(f"{scope:10} {total['lines'][0]:>7}/{total['lines'][1]:<7} "
                   f"{percent(*total['lines']):>7.1f} "
                   f"{total['branches'][0]:>7}/{total['branches'][1]:<7} "
                   f"{percent(*total['branches']):>8.1f}  {', '.join(status) or 'ok'}")
    out.append(f"excluded points: {excluded_points}")

    out.append("")
    out.append(f"{'file':28} {'line %':>7} {'branch %':>8}  lines not reached")
    for name in rtl_files:
        data = files[name]
        if not data["lines"][1] and not data["branches"][1]:
            out.append(f"{os.path.basename(name):28} {'-':>7} {'-':>8}  no points")
            continue
        missed = sorted(data["missed"])
        shown = ", ".join(str(n) for n in missed[:args.uncovered])
        if len(missed) > args.uncovered:
            shown += f" (+{len(missed) - args.uncovered})"
        out.append(f"{os.path.basename(name):28} {percent(*data['lines']):>7.1f} "
                   f"{percent(*data['branches']):>8.1f}  {shown}")

    out.append("")
    out.append("branches not taken")
    for name in rtl_files:
        if name in missed_branches:
            items = missed_branches[name]
            shown = ", ".join(items[:args.uncovered])
            if len(items) > args.uncovered:
                shown += f" (+{len(items) - args.uncovered})"
            out.append(f"  {os.path.basename(name)}: {shown}")

    out.append("")
    out.append(f"{'cover point':56} {'instances':>9} {'count':>10}  status")
    if not covers:
        raise ParseError("no cover points in the coverage data")
    for (name, label), (count, instances, line) in sorted(covers.items()):
        title = f"{os.path.basename(name)}:{line} {label}"
        if count:
            status = "hit"
        elif label in known_covers:
            status = f"known miss ({known_covers[label]})"
        else:
            status = "NOT HIT"
            failed = True
        out.append(f"{title:56} {instances:>9} {count:>10}  {status}")
    hit = sum(1 for value in covers.values() if value[0])
    out.append(f"cover points hit: {hit}/{len(covers)}")
    names = {label for _, label in covers}
    for label in sorted(set(known_covers) - names):
        out.append(f"known miss {label} is not a cover point in the coverage data")
        failed = True

    out.append("")
    out.append("cover points not hit")
    for (name, label), (count, _, line) in sorted(covers.items()):
        if not count:
            listed = "listed" if label in known_covers else "not listed"
            out.append(f"  {os.path.basename(name)}:{line} {label} ({listed})")

    text = "\n".join(out) + "\n"
    with open(args.report, "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    if failed:
        print("coverage figures: not met")
        return 1
    print("coverage figures: met")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ParseError, ValueError, OSError) as error:
        print(f"coverage: cannot evaluate: {error}")
        sys.exit(1)
