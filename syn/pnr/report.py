#!/usr/bin/env python3
"""Summarize the unit layouts of make pnr from the flow's reports."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK = re.compile(r"slack (WC|BC) (setup|hold) (-?\d+\.\d) (\S+) (\S+)$")
NETS = re.compile(r"nets (\d+) unrouted (\d+)$")
ARCS = re.compile(r"preset_clear_arcs ([01])$")
STEP = re.compile(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


class ReportError(Exception):
    pass


def variant(params):
    """Name the flow variant as the pnr target of the Makefile does."""
    text = "".join(params).replace("=", "").replace("_", "").lower()
    return text or "base"


def started(home, unit, name):
    """Take the start time of the unit's last run from the stamp that make pnr writes."""
    stamp = home / f"{unit}-{name}.start"
    if not stamp.is_file():
        raise ReportError(f"missing {stamp}, so the reports cannot be dated")
    return stamp.stat().st_mtime


def fresh(path, start):
    """Refuse a file that is missing or older than the start of the run."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    if path.stat().st_mtime < start:
        raise ReportError(f"{path} is older than the start of the run")
    return path


def metrics(path):
    return json.loads(path.read_text())


def metric(values, key, path):
    if key not in values:
        raise ReportError(f"no {key} in {path}")
    return values[key]


def corners(path):
    """Read the slack of each corner and the unrouted nets that the final hook wrote."""
    slacks = {}
    nets = None
    arcs = None
    for line in path.read_text().splitlines():
        found = ARCS.match(line)
        if found:
            arcs = found.group(1)
            continue
        found = SLACK.match(line)
        if found:
            slacks[(found.group(1), found.group(2))] = (float(found.group(3)), found.group(4), found.group(5))
            continue
        found = NETS.match(line)
        if found:
            nets = (int(found.group(1)), int(found.group(2)))
            continue
        raise ReportError(f"{path}: unparsed line '{line}'")
    missing = [f"{corner} {check}" for corner in CORNERS for check in ("setup", "hold") if (corner, check) not in slacks]
    if missing or nets is None:
        raise ReportError(f"{path}: no figure for {', '.join(missing) or 'the nets'}")
    if arcs != "1":
        raise ReportError(f"{path}: timed without the preset and clear arcs")
    return slacks, nets


def drc_count(path):
    """Count the violations in the detailed router's DRC report, which is empty when there are none."""
    text = path.read_text()
    count = sum(1 for line in text.splitlines() if line.strip().startswith("violation type:"))
    if text.strip() and count == 0:
        raise ReportError(f"{path}: no violation line in a non-empty report")
    return count


def effort(logs, start):
    """Add up the wall time of the flow steps and take the largest peak memory of any step."""
    seconds = 0.0
    peak = 0
    steps = 0
    for log in sorted(logs.glob("*.log")):
        if log.name.endswith(".tmp.log"):
            continue
        fresh(log, start)
        for line in log.read_text(errors="replace").splitlines():
            found = STEP.search(line)
            if not found:
                continue
            fields = reversed(found.group(1).split(":"))
            seconds += sum(float(field) * 60 ** place for place, field in enumerate(fields))
            peak = max(peak, int(found.group(2)))
            steps += 1
    if steps == 0:
        raise ReportError(f"no step time in {logs}")
    return seconds / 60, peak / 1024 ** 2


def unit_figures(home, job, retime):
    unit, *params = job.split(":")
    name = variant(params)
    logs = home / "logs" / "asap7" / unit / name
    reports = home / "reports" / "asap7" / unit / name
    start = started(home, unit, name)
    final = metrics(fresh(logs / "6_report.json", start))
    route = metrics(fresh(logs / "5_2_route.json", start))
    if retime:
        # Take the corners of make pnr-retime, which must be newer than the parasitics it read
        spef = fresh(home / "results" / "asap7" / unit / name / "6_final.spef", start)
        slacks, (nets, unrouted) = corners(fresh(reports / "6_retime.rpt", spef.stat().st_mtime))
    else:
        slacks, (nets, unrouted) = corners(fresh(reports / "6_corners.rpt", start))
    minutes, memory = effort(logs, start)
    drc = drc_count(fresh(reports / "5_route_drc.rpt", start))
    router_drc = metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json")
    if router_drc != drc:
        raise ReportError(f"{unit}: router metric gives {router_drc} DRC violations, its report {drc}")
    return {
        "unit": unit,
        "size": " ".join(params) or "defaults",
        "cells": metric(final, "finish__design__instance__count__stdcell", logs / "6_report.json"),
        "area": metric(final, "finish__design__instance__area__stdcell", logs / "6_report.json"),
        "slacks": slacks,
        "drc": drc,
        "nets": nets,
        "unrouted": unrouted,
        "minutes": minutes,
        "memory": memory,
    }


def main():
    args = sys.argv[1:]
    retime = args[:1] == ["--retime"]
    if retime:
        args = args[1:]
    if len(args) < 2:
        sys.exit("usage: report.py [--retime] PNR_HOME UNIT[:NAME=VALUE...] ...")
    home = Path(args[0])
    jobs = args[1:]
    failed = 0
    print(f"{'unit':21} {'size':22} {'cells':>7} {'area_um2':>9} {'WC_setup':>9} {'WC_hold':>8} "
          f"{'BC_setup':>9} {'BC_hold':>8} {'DRC':>4} {'unrouted':>8} {'min':>5} {'GB':>5}  result")
    for job in jobs:
        try:
            row = unit_figures(home, job, retime)
        except (ReportError, json.JSONDecodeError) as error:
            print(f"{job.split(':')[0]:21} {' '.join(job.split(':')[1:]):22} no result: {error}")
            failed += 1
            continue
        slacks = row["slacks"]
        clean = (row["drc"] == 0 and row["unrouted"] == 0 and
                 all(slack[0] >= 0 for slack in slacks.values()))
        print(f"{row['unit']:21} {row['size']:22} {row['cells']:>7} {row['area']:>9.0f} "
              f"{slacks[('WC', 'setup')][0]:>9.1f} {slacks[('WC', 'hold')][0]:>8.1f} "
              f"{slacks[('BC', 'setup')][0]:>9.1f} {slacks[('BC', 'hold')][0]:>8.1f} "
              f"{row['drc']:>4} {row['unrouted']:>8} {row['minutes']:>5.0f} {row['memory']:>5.1f}  "
              f"{'pass' if clean else 'FAIL'}")
        for (corner, check), (slack, start, end) in sorted(slacks.items()):
            if slack < 0:
                print(f"  {corner} {check} {slack:.1f} ps from {start} to {end}")
        failed += not clean
    if failed:
        sys.exit(f"report: {failed} of {len(jobs)} units without a clean layout")
    print(f"report: all {len(jobs)} units routed with no DRC violation and no negative slack")


if __name__ == "__main__":
    main()
