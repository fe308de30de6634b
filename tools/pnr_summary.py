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


# EVERY BLOCK
def table(pnr_dir, names):
    base = pathlib.Path(pnr_dir)
    columns = ["block", "status"] + FIELDS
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
        if values["status"] != "pass":
            failed = 1
        values["status"] = values["status"].split(" (")[0]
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
