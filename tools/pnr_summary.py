#!/usr/bin/env python3

import json
import pathlib
import re
import sys


def read(path):
    try:
        return path.read_text()
    except OSError:
        return ""


def metric(logs, stage, key):
    try:
        return json.loads(read(logs / f"{stage}.json")).get(key)
    except json.JSONDecodeError:
        return None


def worst(path):
    slacks = [
        float(match.group(1))
        for match in re.finditer(r"^\S+\s+(-?\d+(?:\.\d+)?)\s*$", read(path), re.M)
    ]
    return min(slacks) if slacks else None


def main(pnr_dir, unit):
    base = pathlib.Path(pnr_dir)
    logs = base / "logs/asap7" / unit / "base"
    reports = base / "reports/asap7" / unit / "base"
    results = base / "results/asap7" / unit / "base"

    drc = metric(logs, "5_2_route", "detailedroute__route__drc_errors")
    nets = metric(logs, "5_2_route", "detailedroute__route__net")
    antenna = metric(logs, "5_2_route", "detailedroute__antenna__violating__nets")
    flow_setup = metric(logs, "6_report", "finish__timing__setup__ws")
    flow_hold = metric(logs, "6_report", "finish__timing__hold__ws")
    cells = metric(logs, "6_report", "finish__design__instance__count__stdcell")
    area = metric(logs, "6_report", "finish__design__instance__area")
    slacks = {
        f"{kind}_{corner}": worst(reports / f"final_{kind}_{corner}.rpt")
        for corner in ("WC", "BC")
        for kind in ("setup", "hold")
    }

    problems = []
    if not (results / "6_final.odb").exists():
        problems.append("no routed design")
    if drc is None or drc != 0:
        problems.append(f"router DRC {drc}")
    if antenna not in (0, None):
        problems.append(f"{antenna} antenna violations")
    for name, value in slacks.items():
        if value is None:
            problems.append(f"no {name} slack")
        elif value < 0:
            problems.append(f"negative {name} slack")

    lines = [
        f"unit {unit}",
        f"status {'fail (' + '; '.join(problems) + ')' if problems else 'pass'}",
        f"cells {cells if cells is not None else '-'}",
        f"area_um2 {area if area is not None else '-'}",
        f"routed_nets {nets if nets is not None else '-'}",
        f"router_drc {drc if drc is not None else '-'}",
        f"antenna_nets {antenna if antenna is not None else '-'}",
        f"flow_setup_ws_ps {flow_setup if flow_setup is not None else '-'}",
        f"flow_hold_ws_ps {flow_hold if flow_hold is not None else '-'}",
    ] + [f"{name}_ps {value if value is not None else '-'}" for name, value in slacks.items()]
    (base / f"summary_{unit}.txt").write_text("\n".join(lines) + "\n")
    print("\n".join("  " + line for line in lines))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
