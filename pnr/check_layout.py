#!/usr/bin/env python3
"""Sign-off check of one routed unit from the layout flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_metrics(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise ReportError(f"cannot read {path}: {error}") from error


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{path}: {key} is not a number: {value!r}")
    return value


def read_signoff(path):
    try:
        text = path.read_text()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error}") from error
    slacks = {}
    for corner, setup, hold in re.findall(
        r"^corner (\S+) setup_ps (\S+) hold_ps (\S+)$", text, re.MULTILINE
    ):
        try:
            slacks[corner] = (float(setup), float(hold))
        except ValueError as error:
            raise ReportError(f"{path}: slack of {corner} is not a number") from error
    nets = re.search(r"^signal_nets (\d+) unrouted (\d+)$", text, re.MULTILINE)
    if nets is None:
        raise ReportError(f"{path} has no count of routed nets")
    for corner in CORNERS:
        if corner not in slacks:
            raise ReportError(f"{path} has no slacks of corner {corner}")
    return slacks, int(nets.group(1)), int(nets.group(2))


def check(flow_dir, nickname):
    logs = flow_dir / "logs" / "asap7" / nickname / "base"
    reports = flow_dir / "reports" / "asap7" / nickname / "base"
    failures = []
    lines = []

    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)
    drc = metric(route, route_path, "detailedroute__route__drc_errors")
    antenna_nets = metric(route, route_path, "detailedroute__antenna__violating__nets")
    lines.append(f"router DRC violations {drc}, antenna nets {antenna_nets}")
    if drc != 0:
        failures.append(f"{drc} router DRC violations")
    if antenna_nets != 0:
        failures.append(f"{antenna_nets} nets with antenna violations")

    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    for kind in ("setup", "hold"):
        tns = metric(finish, finish_path, f"finish__timing__{kind}__tns")
        if tns < 0:
            failures.append(f"total negative {kind} slack {tns:.1f} ps")

    slacks, signal_nets, unrouted = read_signoff(reports / "signoff.txt")
    lines.append(f"signal nets {signal_nets}, unrouted {unrouted}")
    if signal_nets == 0:
        failures.append("no signal nets found")
    if unrouted != 0:
        failures.append(f"{unrouted} unrouted nets")
    for corner in CORNERS:
        setup, hold = slacks[corner]
        lines.append(f"{corner} worst setup slack {setup:.1f} ps, worst hold slack {hold:.1f} ps")
        if setup < 0:
            failures.append(f"setup slack {setup:.1f} ps at {corner}")
        if hold < 0:
            failures.append(f"hold slack {hold:.1f} ps at {corner}")

    cells = metric(finish, finish_path, "finish__design__instance__count__stdcell")
    macros = metric(finish, finish_path, "finish__design__instance__count__macros")
    lines.append(f"standard cells {cells}, macros {macros}")
    return lines, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("flow_dir", type=Path, help="folder the flow ran in")
    parser.add_argument("nickname", help="the flow's DESIGN_NICKNAME")
    args = parser.parse_args()
    try:
        lines, failures = check(args.flow_dir, args.nickname)
    except ReportError as error:
        print(f"{args.nickname}: FAILED, {error}")
        return 1
    for line in lines:
        print(f"{args.nickname}: {line}")
    if failures:
        for failure in failures:
            print(f"{args.nickname}: FAILED, {failure}")
        return 1
    print(f"{args.nickname}: sign-off checks pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
