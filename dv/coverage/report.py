#!/usr/bin/env python3
"""Line, branch and cover point figures from Verilator coverage data files."""
import argparse
import collections
import fnmatch
import os
import re
import sys

TARGET = 90.0
RTL_FILE = re.compile(r"^rtl/.*\.sv$")
COVER_FILE = "dv/env/lse_dv_cov.svh"


def parse_key(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def read_points(paths):
    """Counts summed over files and instances, keyed by source position."""
    points = collections.Counter()
    details = {}
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as handle:
            header = handle.readline()
            if not header.startswith("# SystemC::Coverage"):
                raise SystemExit(f"{path}: not a coverage data file")
            for number, line in enumerate(handle, 2):
                if not line.startswith("C '"):
                    continue
                match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
                if not match:
                    raise SystemExit(f"{path}:{number}: unreadable coverage line")
                fields = parse_key(match.group(1))
                if fields.get("t") == "covergroup":
                    key = ("covergroup", fields.get("page", ""), fields.get("h", "").split(".", 1)[-1])
                else:
                    key = (fields.get("t", ""), fields.get("f", ""), fields.get("l", ""),
                           fields.get("n", ""), fields.get("o", ""))
                points[key] += int(match.group(2))
                details.setdefault(key, fields)
    return points, details


def function_lines(path, name):
    """First and last line of a function, or None."""
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.readlines()
    start = re.compile(rf"\bfunction\b.*\b{re.escape(name)}\s*\(")
    for number, text in enumerate(lines, 1):
        if start.search(text):
            for end, rest in enumerate(lines[number - 1:], number):
                if re.search(r"\bendfunction\b", rest):
                    return number, end
    return None


def read_exclusions(path):
    """Rows of pattern and reason; a row without a reason is refused.

    A pattern is a file glob, a file with a line or line range (FILE:10-20),
    or a file with a function name (FILE@NAME) for the body of that function.
    A pattern that starts with "cover:" names cover point bins instead, as
    GROUP.BIN where only "*" is a wildcard (bin names hold brackets), and goes
    to the second list.
    """
    rows = []
    bins = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            parts = line.rstrip("\n").split("\t")
            if len(parts) < 2 or not parts[-1].strip():
                raise SystemExit(f"{path}:{number}: exclusion without a reason")
            pattern = parts[0]
            if pattern.startswith("cover:"):
                text = re.escape(pattern[len("cover:"):]).replace(r"\*", ".*")
                bins.append([pattern[len("cover:"):], 0, re.compile(text + "$")])
                continue
            first, last = 0, sys.maxsize
            match = re.match(r"^(.*):(\d+)(?:-(\d+))?$", pattern)
            function = re.match(r"^(.*)@(\w+)$", pattern)
            if match:
                pattern = match.group(1)
                first = int(match.group(2))
                last = int(match.group(3) or first)
            elif function:
                pattern = function.group(1)
                span = function_lines(pattern, function.group(2))
                if span is None:
                    print(f"exclusion {parts[0]} matches no function")
                    continue
                first, last = span
            rows.append((pattern, first, last))
    return rows, bins


def excluded(path, line, exclusions):
    return any(fnmatch.fnmatch(path, pattern) and first <= line <= last
               for pattern, first, last in exclusions)


def expand_lines(fields):
    lines = []
    for part in (fields.get("S") or fields.get("l", "")).split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--unhit", help="file for the unhit lines and branches")
    parser.add_argument("data", nargs="*")
    args = parser.parse_args()

    if not args.data:
        print("no coverage data files")
        print("coverage: 0 passed, 1 failed")
        return 1
    points, details = read_points(args.data)
    exclusions, bin_exclusions = read_exclusions(args.exclusions)
    print(f"{len(args.data)} coverage data files, {len(points)} points")

    # RTL LINES AND BRANCHES
    line_hits = {}
    branches = {}
    files = collections.defaultdict(lambda: [0, 0, 0, 0])
    for key, count in points.items():
        kind = key[0]
        if kind not in ("line", "branch"):
            continue
        fields = details[key]
        path = fields.get("f", "")
        if not RTL_FILE.match(path):
            continue
        for line in expand_lines(fields):
            if not excluded(path, line, exclusions):
                line_hits[(path, line)] = line_hits.get((path, line), 0) + count
        if (kind == "branch" or fields.get("o") == "case") and \
                not excluded(path, int(fields.get("l", 0)), exclusions):
            branches[key] = count
    for (path, _), count in line_hits.items():
        files[path][0] += count > 0
        files[path][1] += 1
    for key, count in branches.items():
        files[key[1]][2] += count > 0
        files[key[1]][3] += 1

    lines_hit = sum(count > 0 for count in line_hits.values())
    branches_hit = sum(count > 0 for count in branches.values())
    sections = 0
    missing = []
    contradicted = []
    if line_hits:
        sections += 1
    else:
        missing.append("RTL lines")
    if branches:
        sections += 1
    else:
        missing.append("RTL branches")

    print()
    print(f"{'file':48} {'lines':>15} {'branches':>15}")
    for path in sorted(files):
        line_done, line_total, branch_done, branch_total = files[path]
        print(f"{path:48} {line_done:6}/{line_total:<6} {percent(line_done, line_total):5.1f}%"
              f" {branch_done:6}/{branch_total:<6} {percent(branch_done, branch_total):5.1f}%")
    figures = [("line", lines_hit, len(line_hits)), ("branch", branches_hit, len(branches))]
    print()
    missed = []
    for name, hit, total in figures:
        value = percent(hit, total)
        verdict = "met" if value >= TARGET else "MISSED"
        if value < TARGET:
            missed.append(f"{name} {value:.1f}%")
        print(f"RTL {name} coverage: {hit}/{total} = {value:.1f}% (target {TARGET:.0f}%, {verdict})")

    if args.unhit:
        with open(args.unhit, "w") as handle:
            for path, line in sorted(line_hits):
                if not line_hits[(path, line)]:
                    handle.write(f"line {path}:{line}\n")
            for key in sorted(branches):
                if not branches[key]:
                    handle.write(f"branch {key[1]}:{key[2]} column {key[3]} {key[4]}\n")

    # COVER POINTS
    groups = collections.defaultdict(list)
    for key, count in points.items():
        if key[0] == "covergroup" and details[key].get("f", "").endswith(COVER_FILE):
            group = key[1].split("/", 1)[-1].replace("__vlAnonCG_", "")
            groups[group].append((key[2], count))
    print()
    if groups:
        sections += 1
        bins_total = sum(len(bins) for bins in groups.values())
        bins_hit = sum(count > 0 for bins in groups.values() for _, count in bins)
        excluded_bins = []
        print(f"{'covergroup':20} {'bins hit':>12}")
        for group in sorted(groups):
            hit = sum(count > 0 for _, count in groups[group])
            print(f"{group:20} {hit:5}/{len(groups[group]):<5} {percent(hit, len(groups[group])):5.1f}%")
        for group in sorted(groups):
            for name, count in sorted(groups[group]):
                for row in bin_exclusions:
                    if row[2].match(f"{group}.{name}"):
                        row[1] += 1
                        excluded_bins.append((f"{group}.{name}", count))
                        break
        excluded_names = {name for name, _ in excluded_bins}
        print(f"cover points: {bins_hit}/{bins_total} bins hit = {percent(bins_hit, bins_total):.1f}%")
        counted = bins_total - len(excluded_bins)
        counted_hit = bins_hit - sum(count > 0 for _, count in excluded_bins)
        print(f"cover points less {len(excluded_bins)} excluded: {counted_hit}/{counted} bins hit"
              f" = {percent(counted_hit, counted):.1f}%")
        for pattern, matched, _ in bin_exclusions:
            if not matched:
                contradicted.append(f"exclusion cover:{pattern} matches no bin")
        for name, count in excluded_bins:
            if count:
                contradicted.append(f"{name} was hit {count} times")
        print("unhit cover points:")
        for group in sorted(groups):
            for name, count in sorted(groups[group]):
                if not count and f"{group}.{name}" not in excluded_names:
                    print(f"  {group}.{name}")
        print("excluded cover points:")
        for name, _ in excluded_bins:
            print(f"  {name}")
    else:
        missing.append("cover points")

    print()
    for section in missing:
        print(f"report section missing: {section}")
    for text in contradicted:
        print(f"exclusion contradicted: {text}")
    if missed:
        print(f"targets missed: {', '.join(missed)}")
    print(f"coverage: {sections} passed, {len(missing) + len(contradicted)} failed")
    return 1 if missing or contradicted else 0


if __name__ == "__main__":
    sys.exit(main())
