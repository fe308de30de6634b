#!/usr/bin/env python3

import pathlib
import re
import sys

FIELDS = [
    ("top", "top"),
    ("status", "status"),
    ("cells", "cells"),
    ("area_um2", "area"),
    ("flops", "flops"),
    ("macros", "macros"),
    ("setup_slack_ps", "setup"),
    ("setup_levels", "levels"),
    ("setup_estimate_ps", "estimate"),
    ("hold_slack_bc_synth_ps", "hold bc synth"),
    ("hold_buffers", "hold buffers"),
    ("hold_slack_wc_ps", "hold wc"),
    ("hold_slack_bc_ps", "hold bc"),
    ("runtime_s", "time s"),
]


def read(path):
    try:
        return path.read_text()
    except OSError:
        return ""


def results(folder):
    values = {}
    for line in read(folder / "results.rpt").splitlines():
        match = re.match(r"(cells|registers|area|worst slack)\s+(\S+)", line)
        if match:
            values[match.group(1)] = match.group(2)
    return values


def run_time(path):
    """Seconds and peak KB of a /usr/bin/time file, None if the run left none."""
    match = re.search(r"^(\d+(?:\.\d+)?) s (\d+) KB$", read(path), re.M)
    return (float(match.group(1)), int(match.group(2))) if match else None


def worst_path(folder):
    """Start, end and cell count of the first path of setup.rpt."""
    text = read(folder / "setup.rpt")
    end = re.search(r"^Endpoint (\S+), slack", text, re.M)
    start = re.search(r"^Startpoint (\S+),", text, re.M)
    if not end or not start:
        return None, None, None
    block = text[start.end():].split("\nEndpoint ")[0]
    cells = [line for line in block.splitlines() if " -> " in line]
    levels = max(len(cells) - 1, 0) if "/CLK" in start.group(1) else len(cells)
    return start.group(1), end.group(1), levels


def estimate(folder):
    """Slack and latest path by the layout estimate (FLOW-040 and FLOW-046)."""
    log = read(folder / "synth.log")
    slack = None
    met = re.search(r"FLOW-040\].*?met with (-?\d+) ps to spare", log)
    missed = re.search(r"FLOW-040\].*?missed by (\d+) ps", log)
    if met:
        slack = met.group(1)
    elif missed:
        slack = "-" + missed.group(1)
    path = re.search(r"FLOW-046\] the latest path runs from (\S+) to (\S+);", log)
    return slack, path.groups() if path else (None, None)


def group_slack(path):
    """Worst slack over the clock groups of a slack_only report."""
    # Recovery and removal are left out: reset nets have no buffer tree before layout.
    slacks = [
        float(match.group(2))
        for match in re.finditer(r"^(\S+)\s+(-?\d+(?:\.\d+)?)\s*$", read(path), re.M)
        if match.group(1) != "asynchronous"
    ]
    return f"{min(slacks):.1f}" if slacks else None


def hold_buffers(folder):
    """Delay cells that the hold repair put in (RSZ-0032), 0 if nothing missed (RSZ-0033)."""
    log = read(folder / "sta.log")
    inserted = re.search(r"RSZ-0032\] Inserted (\d+) hold buffers", log)
    if inserted:
        return inserted.group(1)
    if "RSZ-0033] No hold violations found" in log:
        return "0"
    return None


def macros(folder, netlist):
    """RAM macro instances by cell, and black-box RAM wrappers by shape (words x width)."""
    shapes = {}
    for match in re.finditer(
        r"SV-071\] .*?: (\S+) stands for (\w+) #\(\.Width\(32'h([0-9a-f]+)\), \.Words\(32'h([0-9a-f]+)\)\)",
        read(folder / "synth.log"),
    ):
        name, module, width, words = match.groups()
        shapes[name] = f"{module} {int(words, 16)}x{int(width, 16)}"
    count = {}
    for line in read(netlist).splitlines():
        match = re.match(r"\s*(lse_ram_\w+|fakeram\w+|fakeregfile\w+)\s", line)
        if match:
            shape = shapes.get(match.group(1), match.group(1))
            count[shape] = count.get(shape, 0) + 1
    return count


def summary(folder, unit, top, status):
    folder = pathlib.Path(folder)
    values = results(folder)
    start, end, levels = worst_path(folder)
    hold_wc = group_slack(folder / "sta_hold_wc.rpt")
    hold_bc = group_slack(folder / "sta_hold_bc.rpt")
    hold_wc_synth = group_slack(folder / "sta_hold_wc_synth.rpt")
    hold_bc_synth = group_slack(folder / "sta_hold_bc_synth.rpt")
    buffers = hold_buffers(folder)
    setup_ideal = group_slack(folder / "sta_setup_wc.rpt")
    setup = values.get("worst slack")
    if setup not in (None, "none"):
        setup = f"{float(setup):.1f}"
    setup_estimate, (estimate_start, estimate_end) = estimate(folder)
    boxes = macros(folder, folder / f"{top}.v")
    attempts = re.findall(r"^(\d+(?:\.\d+)?) s (\d+) KB$", read(folder / "time.txt"), re.M)

    problems = []
    if status != "0":
        problems.append(f"a step ended with status {status}")
    if buffers is None:
        problems.append("no result of the hold repair")
    # Setup is timed again after the repair, which may slow a path it pads.
    checks = (
        ("setup", setup),
        ("setup estimate", setup_estimate),
        ("setup after hold repair", setup_ideal),
        ("hold wc", hold_wc),
        ("hold bc", hold_bc),
    )
    for name, value in checks:
        if value is None or value == "none":
            problems.append(f"no {name} slack")
        elif float(value) < 0:
            problems.append(f"negative {name} slack")
    verdict = "fail" if problems else "pass"

    lines = [
        f"unit {unit}",
        f"top {top}",
        f"status {verdict}" + (f" ({'; '.join(problems)})" if problems else ""),
        f"cells {values.get('cells', '-')}",
        f"area_um2 {values.get('area', '-')}",
        f"flops {values.get('registers', '-')}",
        f"macros {sum(boxes.values())}"
        + (" (" + ", ".join(f"{k} {v}" for k, v in sorted(boxes.items())) + ")" if boxes else ""),
        f"setup_slack_ps {setup if setup is not None else '-'}",
        f"setup_start {start or '-'}",
        f"setup_end {end or '-'}",
        f"setup_levels {levels if levels is not None else '-'}",
        f"setup_estimate_ps {setup_estimate or '-'}",
        f"setup_estimate_start {estimate_start or '-'}",
        f"setup_estimate_end {estimate_end or '-'}",
        f"setup_slack_ideal_wires_ps {setup_ideal or '-'}",
        f"hold_slack_wc_synth_ps {hold_wc_synth or '-'}",
        f"hold_slack_bc_synth_ps {hold_bc_synth or '-'}",
        f"hold_buffers {buffers or '-'}",
        f"hold_slack_wc_ps {hold_wc or '-'}",
        f"hold_slack_bc_ps {hold_bc or '-'}",
        f"runtime_s {sum(float(s) for s, _ in attempts):.1f}" if attempts else "runtime_s -",
        f"peak_memory_kb {max(int(k) for _, k in attempts)}" if attempts else "peak_memory_kb -",
        f"attempts {len(attempts)}",
    ]
    (folder / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join("  " + line for line in lines))
    return 0 if verdict == "pass" else 1


def top(folder, unit, top_name, status):
    """A top timed from unit models: slack of the timer alone, at the slow corner."""
    folder = pathlib.Path(folder)
    values = results(folder)
    setup = group_slack(folder / "sta_setup_wc.rpt")
    hold = group_slack(folder / "sta_hold_wc.rpt")
    models = len(list((folder / "models").glob("*.lib")))
    problems = []
    if status != "0":
        problems.append(f"a step ended with status {status}")
    for name, value in (("setup", setup), ("hold wc", hold)):
        if value is None:
            problems.append(f"no {name} slack")
        elif float(value) < 0:
            problems.append(f"negative {name} slack")
    verdict = "fail" if problems else "pass"
    lines = [
        f"unit {unit}",
        f"top {top_name}",
        f"status {verdict}" + (f" ({'; '.join(problems)})" if problems else ""),
        f"cells {values.get('cells', '-')} (outside the units)",
        f"unit_models {models}",
        f"setup_slack_ps {setup or '-'}",
        f"hold_slack_wc_ps {hold or '-'}",
    ]
    (folder / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join("  " + line for line in lines))
    return 0 if verdict == "pass" else 1


def large(folder, unit, top_name, status):
    """A top joined from the netlists of its unit boxes and timed whole."""
    folder = pathlib.Path(folder)
    boxes = read(folder / "boxes.txt").split()
    problems = []
    if status != "0":
        problems.append(f"a step ended with status {status}")
    if not boxes:
        problems.append("no box list")

    totals = {"cells": 0, "registers": 0, "area": 0.0}
    setups = []
    estimates = []
    macro_count = 0
    peak_kb = 0
    box_runs_s = 0.0
    timer = {"setup": [], "hold wc": [], "hold bc": []}
    hold_buffer_count = 0
    hold_bc_synth = []
    for name, part in [("top", folder / "top")] + [(box, folder / "boxes" / box) for box in boxes]:
        values = results(part)
        missing = [key for key in totals if key not in values]
        if missing:
            problems.append(f"{name}: no {', '.join(missing)}")
            continue
        totals["cells"] += int(values["cells"])
        totals["registers"] += int(values["registers"])
        totals["area"] += float(values["area"])
        if values.get("worst slack") not in (None, "none"):
            setups.append((float(values["worst slack"]), name))
        if name != "top":
            slack, _ = estimate(part)
            if slack is None:
                problems.append(f"{name}: no setup estimate")
            else:
                estimates.append((float(slack), name))
            module = name.split("__")[0]
            macro_count += sum(macros(part, part / f"{module}.v").values())
        runtime = run_time(part / "time.txt")
        if runtime:
            box_runs_s += runtime[0]
            peak_kb = max(peak_kb, runtime[1])
        else:
            problems.append(f"{name}: no run time")
        if name != "top":
            for key, report in (("setup", "sta_setup_wc.rpt"), ("hold wc", "sta_hold_wc.rpt"),
                                ("hold bc", "sta_hold_bc.rpt")):
                slack = group_slack(part / report)
                if slack is None:
                    problems.append(f"{name}: no {key} slack of the timer")
                else:
                    timer[key].append((float(slack), name))
            buffers = hold_buffers(part)
            if buffers is None:
                problems.append(f"{name}: no result of the hold repair")
            else:
                hold_buffer_count += int(buffers)
            slack = group_slack(part / "sta_hold_bc_synth.rpt")
            if slack is not None:
                hold_bc_synth.append((float(slack), name))
            box_time = run_time(part / "sta_time.txt")
            if box_time:
                box_runs_s += box_time[0]
                peak_kb = max(peak_kb, box_time[1])
    sta_time = run_time(folder / "sta_time.txt")
    if sta_time:
        peak_kb = max(peak_kb, sta_time[1])

    # the top with its boxes as models, then the inside of every box
    for key, report in (("setup", "sta_setup_wc.rpt"), ("hold wc", "sta_hold_wc.rpt"),
                        ("hold bc", "sta_hold_bc.rpt")):
        slack = group_slack(folder / report)
        if slack is None:
            problems.append(f"top: no {key} slack of the timer")
        else:
            timer[key].append((float(slack), "top"))
    worst = {key: min(values) if values else None for key, values in timer.items()}
    setup_ideal = f"{worst['setup'][0]:.1f}" if worst["setup"] else None
    hold_wc = f"{worst['hold wc'][0]:.1f}" if worst["hold wc"] else None
    hold_bc = f"{worst['hold bc'][0]:.1f}" if worst["hold bc"] else None
    worst_setup = min(setups) if setups else None
    worst_estimate = min(estimates) if estimates else None
    checks = (
        ("setup", worst_setup[0] if worst_setup else None),
        ("setup estimate", worst_estimate[0] if worst_estimate else None),
        ("whole setup", setup_ideal),
        ("hold wc", hold_wc),
        ("hold bc", hold_bc),
    )
    for name, value in checks:
        if value is None:
            problems.append(f"no {name} slack")
        elif float(value) < 0:
            problems.append(f"negative {name} slack")
    verdict = "fail" if problems else "pass"
    wall = read(folder / "wall.txt").split()

    lines = [
        f"unit {unit}",
        f"top {top_name}",
        f"status {verdict}" + (f" ({'; '.join(problems)})" if problems else ""),
        f"boxes {len(boxes)}",
        f"cells {totals['cells']}",
        f"area_um2 {totals['area']:.1f}",
        f"flops {totals['registers']}",
        f"macros {macro_count}",
        f"setup_slack_ps {worst_setup[0]:.1f}" if worst_setup else "setup_slack_ps -",
        f"setup_worst_box {worst_setup[1]}" if worst_setup else "setup_worst_box -",
        f"setup_estimate_ps {worst_estimate[0]:.0f}" if worst_estimate else "setup_estimate_ps -",
        f"setup_estimate_worst_box {worst_estimate[1]}" if worst_estimate else "setup_estimate_worst_box -",
        f"setup_slack_ideal_wires_ps {setup_ideal or '-'}",
        f"setup_ideal_wires_worst {worst['setup'][1] if worst['setup'] else '-'}",
        f"hold_slack_wc_ps {hold_wc or '-'}",
        f"hold_wc_worst {worst['hold wc'][1] if worst['hold wc'] else '-'}",
        f"hold_slack_bc_synth_ps {min(hold_bc_synth)[0]:.1f}" if hold_bc_synth else "hold_slack_bc_synth_ps -",
        f"hold_buffers {hold_buffer_count}",
        f"hold_slack_bc_ps {hold_bc or '-'}",
        f"hold_bc_worst {worst['hold bc'][1] if worst['hold bc'] else '-'}",
        f"runtime_s {wall[0] if wall else '-'}",
        f"run_time_sum_s {box_runs_s:.0f}",
        f"peak_memory_kb {peak_kb}",
        f"top_timing_memory_kb {sta_time[1] if sta_time else '-'}",
    ]
    (folder / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join("  " + line for line in lines))
    return 0 if verdict == "pass" else 1


def table(folder, units):
    folder = pathlib.Path(folder)
    rows = [["unit"] + [title for _, title in FIELDS]]
    for unit in units:
        values = {}
        for line in read(folder / unit / "summary.txt").splitlines():
            key, _, value = line.partition(" ")
            values[key] = value
        row = [unit]
        for key, _ in FIELDS:
            value = values.get(key, "-")
            if key == "status":
                value = value.split(" ")[0] if value != "-" else "not run"
            if key == "macros":
                value = value.split(" ")[0]
            row.append(value)
        rows.append(row)
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    for index, row in enumerate(rows):
        print("  ".join(cell.ljust(widths[i]) for i, cell in enumerate(row)).rstrip())
        if index == 0:
            print("  ".join("-" * width for width in widths))
    return 0


if __name__ == "__main__":
    if sys.argv[1] == "summary":
        sys.exit(summary(*sys.argv[2:6]))
    if sys.argv[1] == "top":
        sys.exit(top(*sys.argv[2:6]))
    if sys.argv[1] == "large":
        sys.exit(large(*sys.argv[2:6]))
    sys.exit(table(sys.argv[2], sys.argv[3:]))
