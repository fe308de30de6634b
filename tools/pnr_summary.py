#!/usr/bin/env python3

import json
import pathlib
import re
import sys

CHECKS = [f"{kind} {corner}" for kind in ("setup", "hold") for corner in ("WC", "BC")]
FIELDS = ["cells", "area_um2"] + [name.replace(" ", "_") + "_ps" for name in CHECKS] + [
    "router_drc", "unrouted_nets", "routed_nets"]


def metrics(path):
    try:
        return json.loads(path.read_text())
    except (OSError, json.JSONDecodeError):
        return {}


def checks(path):
    found = {}
    try:
        text = path.read_text()
    except OSError:
        return found, ["no final_checks.rpt"]
    unparsed = []
    for line in text.splitlines():
        match = re.fullmatch(r"(setup|hold) (WC|BC) (-?\d+(?:\.\d+)?)", line.strip())
        if match:
            found[f"{match.group(1)} {match.group(2)}"] = float(match.group(3))
            continue
        match = re.fullmatch(r"(routed_nets|unrouted_nets) (\d+)", line.strip())
        if match:
            found[match.group(1)] = int(match.group(2))
            continue
        if line.strip():
            unparsed.append(f"unparsed line '{line.strip()}'")
    return found, unparsed


# ONE BLOCK
def block(pnr_dir, name):
    base = pathlib.Path(pnr_dir)
    logs = base / "logs/asap7" / name / "base"
    reports = base / "reports/asap7" / name / "base"
    results = base / "results/asap7" / name / "base"

    route = metrics(logs / "5_2_route.json")
    final = metrics(logs / "6_report.json")
    found, problems = checks(reports / "final_checks.rpt")

    if not (results / "6_final.odb").exists():
        problems.append("no routed design")
    drc = route.get("detailedroute__route__drc_errors")
    if drc is None:
        problems.append("no router DRC count")
    elif drc != 0:
        problems.append(f"router DRC {drc}")
    for check in CHECKS:
        if check not in found:
            problems.append(f"no {check} slack")
        elif found[check] < 0:
            problems.append(f"negative {check} slack")
    for count in ("routed_nets", "unrouted_nets"):
        if count not in found:
            problems.append(f"no {count} count")
    if found.get("unrouted_nets", 0) != 0:
        problems.append(f"{found['unrouted_nets']} unrouted nets")

    values = {
        "cells": final.get("finish__design__instance__count__stdcell"),
        "area_um2": final.get("finish__design__instance__area"),
        "router_drc": drc,
        "unrouted_nets": found.get("unrouted_nets"),
        "routed_nets": found.get("routed_nets"),
    }
    for check in CHECKS:
        values[check.replace(" ", "_") + "_ps"] = found.get(check)
    status = "fail (" + "; ".join(problems) + ")" if problems else "pass"
    lines = [f"block {name}", f"status {status}"] + [
        f"{field} {'-' if values[field] is None else values[field]}" for field in FIELDS]
    (base / f"summary_{name}.txt").write_text("\n".join(lines) + "\n")
    print("\n".join("  " + line for line in lines))
    return 1 if problems else 0


# RUN FIGURES
# Each time file holds lines of "[step] SECONDS s KB KB" from /usr/bin/time.
def times(path):
    seconds, peak = [], []
    try:
        text = path.read_text()
    except OSError:
        return None, None
    for line in text.splitlines():
        match = re.search(r"(\d+(?:\.\d+)?) s (\d+) KB$", line.strip())
        if match:
            seconds.append(float(match.group(1)))
            peak.append(int(match.group(2)))
    if not seconds:
        return None, None
    return sum(seconds), max(peak)


def hold_buffers(logs):
    counts = []
    for step in ("4_1_cts", "5_1_grt"):
        try:
            found = re.findall(r"RSZ-0032\] Inserted (\d+) hold buffers", (logs / f"{step}.log").read_text())
        except OSError:
            found = []
        counts.append(str(sum(int(count) for count in found)) if found else "-")
    return "+".join(counts)


def equivalence(path):
    try:
        lines = path.read_text().splitlines()
    except OSError:
        return "not run"
    if not lines or not lines[0].startswith("exit "):
        return "unparsed"
    status = lines[0].split()[1]
    if status == "0" and any("Verdict: EQUIVALENT" in line for line in lines[1:]):
        return "equivalent"
    return f"exit {status}"


def source(path):
    try:
        lines = path.read_text().splitlines()
    except OSError:
        return "-"
    changed = sum(1 for line in lines if line.startswith("changed "))
    return lines[0][:7] + (f"+{changed} changed" if changed else "")


def seconds(value):
    return "-" if value is None else f"{value:.0f}"


# EVERY BLOCK
# A block passes if its layout summary passes and its routed netlist is proved.
def table(pnr_dir, names):
    base = pathlib.Path(pnr_dir)
    columns = ["block", "status", "rtl"] + FIELDS + [
        "equivalence", "synth_s", "layout_s", "layout_GB", "equiv_s", "hold_buffers"]
    rows = []
    failed = 0
    for name in names:
        values = {"block": name, "status": "not run"}
        try:
            for line in (base / f"summary_{name}.txt").read_text().splitlines():
                key, _, value = line.partition(" ")
                values[key] = value
        except OSError:
            pass
        values["equivalence"] = equivalence(base / f"equiv_{name}/result.txt")
        if values["status"] != "pass" or values["equivalence"] != "equivalent":
            failed = 1
        values["status"] = values["status"].split(" (")[0]
        values["rtl"] = source(base / f"source_{name}.txt")
        values["synth_s"] = seconds(times(base / f"time_synth_{name}.txt")[0])
        layout, peak = times(base / f"time_{name}.txt")
        values["layout_s"] = seconds(layout)
        values["layout_GB"] = "-" if peak is None else f"{peak / 1048576:.1f}"
        values["equiv_s"] = seconds(times(base / f"equiv_{name}/time.txt")[0])
        values["hold_buffers"] = hold_buffers(base / "logs/asap7" / name / "base")
        rows.append([str(values.get(column, "-")) for column in columns])
    widths = [max(len(column), *(len(row[index]) for row in rows)) for index, column in enumerate(columns)]
    for row in [columns] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    return failed


if __name__ == "__main__":
    if len(sys.argv) >= 3 and sys.argv[1] == "table":
        sys.exit(table(sys.argv[2], sys.argv[3:]))
    if len(sys.argv) == 4 and sys.argv[1] == "block":
        sys.exit(block(sys.argv[2], sys.argv[3]))
    sys.exit("usage: pnr_summary.py block PNR_DIR BLOCK | table PNR_DIR BLOCK...")
