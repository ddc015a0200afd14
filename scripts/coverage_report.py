#!/usr/bin/env python3
"""Line, branch and cover-point figures from merged Verilator coverage data."""
import re
import sys
from collections import defaultdict


def read_exclusions(path):
    excluded = {}
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
        if not match:
            sys.exit(f"FAIL coverage: {path}:{number} is not 'file:line[-line] reason'")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        for line in range(first, last + 1):
            excluded[(match.group(1), line)] = match.group(4)
    return excluded


def read_info(path):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for text in open(path):
        text = text.strip()
        if text.startswith("SF:"):
            source = text[3:]
            source = source[source.index("rtl/"):] if "rtl/" in source else None
        elif source and text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            key = int(line)
            lines[source][key] = lines[source].get(key, 0) + int(count)
        elif source and text.startswith("BRDA:"):
            line, block, branch, count = text[5:].split(",")
            key = (int(line), block, branch)
            hits = 0 if count == "-" else int(count)
            branches[source][key] = branches[source].get(key, 0) + hits
    return lines, branches


def read_user_points(path):
    points = defaultdict(int)
    for text in open(path, encoding="latin-1"):
        if not text.startswith("C '"):
            continue
        body, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        if fields.get("t") != "user" and not fields.get("page", "").startswith("v_user"):
            continue
        name = fields.get("o", "")
        points[name] += int(count)
    return points


def main():
    info, dat, exclusions_path, points_path, target = sys.argv[1:6]
    target = float(target)
    excluded = read_exclusions(exclusions_path)
    lines, branches = read_info(info)

    totals = {"line": [0, 0], "branch": [0, 0]}
    per_unit = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    for source in sorted(lines):
        unit = source.split("/")[1]
        for line, count in sorted(lines[source].items()):
            if (source, line) in excluded:
                continue
            for table in (totals, per_unit[unit]):
                table["line"][0] += count > 0
                table["line"][1] += 1
            if count == 0:
                missed.append(f"{source}:{line}")
        for (line, _block, _branch), count in branches[source].items():
            if (source, line) in excluded:
                continue
            for table in (totals, per_unit[unit]):
                table["branch"][0] += count > 0
                table["branch"][1] += 1

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 0.0

    print(f"{'unit':12} {'lines':>16} {'branches':>16}")
    for unit in sorted(per_unit):
        row = per_unit[unit]
        print(f"{unit:12} {row['line'][0]:6}/{row['line'][1]:6} {percent(row['line']):5.1f}% "
              f"{row['branch'][0]:6}/{row['branch'][1]:6} {percent(row['branch']):5.1f}%")
    with open(info.replace(".info", "_missed.txt"), "w") as handle:
        handle.write("\n".join(missed) + "\n")

    passed = failed = 0
    for kind in ("line", "branch"):
        value = percent(totals[kind])
        verdict = "PASS" if value >= target else "FAIL"
        print(f"{verdict} coverage_{kind} {value:.1f}% of {totals[kind][1]} against {target:.0f}%"
              f" ({len(excluded)} excluded lines)")
        passed += verdict == "PASS"
        failed += verdict == "FAIL"

    points = read_user_points(dat)
    for text in open(points_path):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        name = text.split()[0]
        hits = points.get("cover_" + name, 0)
        verdict = "PASS" if hits > 0 else "FAIL"
        print(f"{verdict} cover_{name} hit {hits} times")
        passed += verdict == "PASS"
        failed += verdict == "FAIL"
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


main()
