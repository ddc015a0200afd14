#!/usr/bin/env python3
"""Sign-off check of one routed unit from the reports of the ORFS flow."""
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")


def fail(nick, message):
    print(f"{nick}: FAIL {message}")
    return 1


def main():
    nick, reports, logs = sys.argv[1], pathlib.Path(sys.argv[2]), pathlib.Path(sys.argv[3])
    errors = 0
    figures = {}

    # FLOW METRICS
    metrics_path = logs / "6_report.json"
    try:
        metrics = json.loads(metrics_path.read_text())
    except (OSError, ValueError) as error:
        return fail(nick, f"no final metrics ({error})")
    keys = {
        "cells": "finish__design__instance__count__stdcell",
        "macros": "finish__design__instance__count__macros",
        "area_um2": "finish__design__instance__area",
        "utilization": "finish__design__instance__utilization",
    }
    for name, key in keys.items():
        if key not in metrics:
            errors += fail(nick, f"metric {key} missing from {metrics_path.name}")
        else:
            figures[name] = metrics[key]

    stat_path = reports / "synth_stat.txt"
    try:
        figures["synth_cells"] = int(re.search(r"^\s*(\d+)\s+\S+\s+cells$", stat_path.read_text(), re.M).group(1))
    except (OSError, AttributeError) as error:
        errors += fail(nick, f"no synthesis cell count in {stat_path.name} ({error})")

    # SIGN-OFF REPORT
    signoff_path = reports / "6_signoff.rpt"
    try:
        lines = signoff_path.read_text().splitlines()
    except OSError as error:
        return fail(nick, f"no sign-off report ({error})")
    slack = {}
    unrouted = None
    for line in lines:
        match = re.fullmatch(r"(setup|hold)_slack (\w+) (-?\d+\.\d+)", line)
        if match:
            slack[(match.group(1), match.group(2))] = float(match.group(3))
            continue
        match = re.fullmatch(r"unrouted_nets (\d+)", line)
        if match:
            unrouted = int(match.group(1))
            continue
        errors += fail(nick, f"unparsed line in {signoff_path.name}: {line}")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            value = slack.get((check, corner))
            if value is None:
                errors += fail(nick, f"no {check} slack at {corner}")
                continue
            figures[f"{check}_slack_{corner}_ps"] = value
            if value < 0:
                errors += fail(nick, f"{check} slack {value} ps at {corner}")
    if unrouted is None:
        errors += fail(nick, "no unrouted net count")
    else:
        figures["unrouted_nets"] = unrouted
        if unrouted:
            errors += fail(nick, f"{unrouted} unrouted nets")

    # ROUTER DRC
    # The router lists every violation left after its last iteration, one
    # "violation type" line each, and writes an empty report when none is left.
    drc_path = reports / "5_route_drc.rpt"
    try:
        drc_text = drc_path.read_text()
    except OSError as error:
        errors += fail(nick, f"no router DRC report ({error})")
    else:
        count = len(re.findall(r"^\s*violation type:", drc_text, re.M))
        if drc_text.strip() and not count:
            errors += fail(nick, f"unparsed router DRC report {drc_path.name}")
        figures["drc_violations"] = count
        if count:
            errors += fail(nick, f"{count} router DRC violations")

    # The router's own count after its last iteration must agree.
    route_path = logs / "5_2_route.json"
    try:
        route_errors = json.loads(route_path.read_text())["detailedroute__route__drc_errors"]
    except (OSError, ValueError, KeyError) as error:
        errors += fail(nick, f"no router DRC count in {route_path.name} ({error})")
    else:
        if route_errors != figures.get("drc_violations"):
            errors += fail(nick, f"router reports {route_errors} DRC violations")

    # RUN TIME
    time_path = reports / "pnr_time.txt"
    try:
        figures["run_time_s"] = int(time_path.read_text().split()[1])
    except (OSError, IndexError, ValueError) as error:
        errors += fail(nick, f"no run time ({error})")

    for name, value in figures.items():
        print(f"{nick}: {name} {value}")
    print(f"{nick}: {'FAIL' if errors else 'PASS'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
