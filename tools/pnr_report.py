#!/usr/bin/env python3
# Layout figures of each unit from the reports of laypnr under the flow

import argparse
import json
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as handle:
        return handle.read()


def metric(figures, key, path):
    if key not in figures:
        raise ReportError(f"{path}: no {key}")
    return figures[key]


def unit_clocks(path):
    # The clocks of each unit, from the unit lines of the synthesis settings
    clocks = {}
    for line in read(path).splitlines():
        words = line.split("#", 1)[0].split()
        if words and words[0] == "unit":
            clocks[words[1]] = words[4:]
    return clocks


def parse_checks(text, path):
    corners = {}
    crossings = {}
    unrouted = None
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        match = re.fullmatch(r"corner (\S+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)", line)
        if match:
            corners[match.group(1)] = {
                "setup_ws": float(match.group(2)), "setup_tns": float(match.group(3)),
                "hold_ws": float(match.group(4)), "hold_tns": float(match.group(5))}
            continue
        match = re.fullmatch(r"crossing (\S+) (\S+) (\S+) endpoints (\d+) slack (-?[\d.]+|none)", line)
        if match:
            corner, source, target, endpoints, slack = match.groups()
            if (slack == "none") != (endpoints == "0"):
                raise ReportError(f"{path}: slack and endpoints disagree: {line}")
            crossings[(corner, source, target)] = {
                "endpoints": int(endpoints), "slack": None if slack == "none" else float(slack)}
            continue
        match = re.fullmatch(r"nets (\d+) unrouted (\d+)", line)
        if match:
            unrouted = int(match.group(2))
            continue
        raise ReportError(f"{path}: unparsed line: {line}")
    for corner in CORNERS:
        if corner not in corners:
            raise ReportError(f"{path}: no slack of corner {corner}")
    if unrouted is None:
        raise ReportError(f"{path}: no count of unrouted nets")
    return corners, crossings, unrouted


def check_crossings(crossings, clocks, path):
    # A unit with two clocks needs the paths of each direction at each corner,
    # and a unit with one clock has none
    expected = {(corner, source, target) for corner in CORNERS
                for source in clocks for target in clocks if source != target}
    missing = sorted(expected - set(crossings))
    if missing:
        raise ReportError(f"{path}: no crossing line for {' '.join(missing[0])}")
    extra = sorted(set(crossings) - expected)
    if extra:
        raise ReportError(f"{path}: crossing line for clocks the unit lacks: {' '.join(extra[0])}")


def worst_path(path):
    # The path of least slack among the path groups of the report
    text = read(path)
    paths = re.findall(r"^Startpoint: (\S+).*?^Endpoint: (\S+).*?^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)",
                       text, re.M | re.S)
    if not paths:
        raise ReportError(f"{path}: no path")
    start, end, slack, _ = min(paths, key=lambda found: float(found[2]))
    return {"start": start, "end": end, "slack": float(slack)}


def parse_unit(build, unit, clocks):
    folder = os.path.join(build, unit)
    logs = os.path.join(folder, "logs", "asap7", unit, "base")
    reports = os.path.join(folder, "reports", "asap7", unit, "base")
    if not os.path.isfile(os.path.join(folder, "flow.done")):
        raise ReportError(f"{unit}: the flow did not finish, see {folder}/flow.log")

    path = os.path.join(logs, "6_report.json")
    final = json.loads(read(path))
    stdcells = metric(final, "finish__design__instance__count__stdcell", path)
    taps = final.get("finish__design__instance__count__class:tap_cell", 0)
    macros = metric(final, "finish__design__instance__count__macros", path)
    result = {
        "unit": unit,
        "cells": stdcells - taps + macros,
        "macros": macros,
        "area": metric(final, "finish__design__instance__area", path),
        "utilization": 100 * metric(final, "finish__design__instance__utilization", path),
    }

    # Router DRC: the count at the end of detailed routing and the marker file
    path = os.path.join(logs, "5_2_route.json")
    result["drc"] = metric(json.loads(read(path)), "detailedroute__route__drc_errors", path)
    markers = len(re.findall(r"^\s*violation type:", read(os.path.join(reports, "5_route_drc.rpt")), re.M))
    result["drc"] = max(result["drc"], markers)

    path = os.path.join(reports, "6_unit_checks.rpt")
    result["corners"], result["crossings"], result["unrouted"] = parse_checks(read(path), path)
    if unit not in clocks:
        raise ReportError(f"{unit}: no unit of that name in the synthesis settings")
    check_crossings(result["crossings"], clocks[unit], path)
    result["setup_path"] = worst_path(os.path.join(reports, "6_worst_setup_WC.rpt"))
    result["hold_path"] = worst_path(os.path.join(reports, "6_worst_hold_BC.rpt"))

    seconds = read(os.path.join(folder, "seconds")).strip()
    if not seconds.isdigit():
        raise ReportError(f"{folder}/seconds: unparsed: {seconds}")
    result["minutes"] = int(seconds) / 60

    corners = result["corners"].values()
    crossing_slacks = [c["slack"] for c in result["crossings"].values() if c["slack"] is not None]
    result["crossing_ws"] = min(crossing_slacks) if crossing_slacks else None
    result["pass"] = (result["drc"] == 0 and result["unrouted"] == 0
                      and all(c["setup_ws"] >= 0 and c["hold_ws"] >= 0 for c in corners)
                      and all(slack >= 0 for slack in crossing_slacks))
    return result


def crossing_cell(result):
    if not result["crossings"]:
        return "-"
    if result["crossing_ws"] is None:
        return "none"
    return f"{result['crossing_ws']:.1f}"


def print_table(results):
    header = (f"{'unit':8} {'cells':>8} {'macros':>6} {'area um2':>10} {'util':>5} "
              f"{'WC setup':>9} {'WC TNS':>9} {'BC setup':>9} {'BC TNS':>9} {'WC hold':>8} {'BC hold':>8} "
              f"{'crossing':>8} {'DRC':>5} {'unrouted':>8} {'min':>5}  verdict")
    print(header)
    for r in results:
        wc, bc = r["corners"]["WC"], r["corners"]["BC"]
        print(f"{r['unit']:8} {r['cells']:>8} {r['macros']:>6} {r['area']:>10.1f} {r['utilization']:>4.0f}% "
              f"{wc['setup_ws']:>9.1f} {wc['setup_tns']:>9.1f} {bc['setup_ws']:>9.1f} {bc['setup_tns']:>9.1f} "
              f"{wc['hold_ws']:>8.1f} {bc['hold_ws']:>8.1f} {crossing_cell(r):>8} {r['drc']:>5} {r['unrouted']:>8} "
              f"{r['minutes']:>5.1f}  {'pass' if r['pass'] else 'MISS'}")
    print("slack in ps; setup and hold are the worst slack of each corner, TNS the total negative setup slack;")
    print("crossing is the worst slack of the bounded paths between the clocks at either corner,")
    print("none where no path crosses, - for a unit of one clock")
    for r in results:
        for kind in ("setup", "hold"):
            found = r[f"{kind}_path"]
            print(f"{r['unit']}: worst {kind} path {found['slack']:.1f} ps, {found['start']} -> {found['end']}")
        for (corner, source, target), crossing in sorted(r["crossings"].items()):
            slack = "no path" if crossing["slack"] is None else f"slack {crossing['slack']:.1f} ps"
            print(f"{r['unit']}: {corner} {source} -> {target}, {crossing['endpoints']} endpoints, {slack}")


def main():
    parser = argparse.ArgumentParser(description="Table of the layout figures of each unit")
    parser.add_argument("--build", default="build/pnr")
    parser.add_argument("--config", default=os.path.join(ROOT, "syn", "synth.cfg"))
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    results, errors = [], []
    try:
        clocks = unit_clocks(args.config)
    except ReportError as error:
        print(f"pnr: FAIL: {error}")
        return 1
    for unit in args.units:
        try:
            results.append(parse_unit(args.build, unit, clocks))
        except (ReportError, ValueError) as error:
            errors.append(str(error))
    if results:
        print_table(results)
    for error in errors:
        print(f"pnr: FAIL: {error}")
    missed = [r["unit"] for r in results if not r["pass"]]
    if missed:
        print(f"pnr: {', '.join(missed)} miss routing, timing or the bound between the clocks")
    if errors or missed:
        return 1
    print(f"pnr: all {len(results)} units routed without DRC and meet setup, hold and the bound between "
          f"the clocks at both corners")
    return 0


if __name__ == "__main__":
    sys.exit(main())
