#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : merge Verilator coverage and check the targets
# ============================================================================
import argparse
import fnmatch
import glob
import re
import sys
from collections import defaultdict

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")

# Groups by file name under --rtl, first match wins. The shared modules fall
# in the matrix engine group, whichever block instantiates them.
GROUPS = (
    ("Vector unit", ("cmx_vec_*.sv", "cmx_fp_*.sv")),
    ("Matrix engine", ("*",)),
)


def parse_file(path, errors):
    points = []
    try:
        with open(path, encoding="utf-8", errors="strict") as handle:
            lines = handle.read().splitlines()
    except (OSError, UnicodeDecodeError) as exc:
        errors.append(f"{path}: cannot read ({exc})")
        return points
    if not lines or lines[0] != HEADER:
        errors.append(f"{path}: no coverage header")
        return points
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if not match:
            errors.append(f"{path}:{number}: unparsed line")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        points.append((fields, int(match.group(2))))
    if not points:
        errors.append(f"{path}: no coverage points")
    return points


def load_waivers(path, errors):
    waivers = []
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.readlines()
    except OSError as exc:
        errors.append(f"{path}: cannot read ({exc})")
        return waivers
    for number, line in enumerate(lines, start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split(" | ")]
        if (len(parts) != 4 or parts[1] not in ("line", "branch", "any", "file")
                or not parts[3] or (parts[1] == "file" and parts[2] != "-")):
            errors.append(f"{path}:{number}: expected 'file | line|branch|any | regex | reason'"
                          " or 'file | file | - | reason'")
            continue
        try:
            pattern = re.compile(parts[2])
        except re.error as exc:
            errors.append(f"{path}:{number}: bad regex ({exc})")
            continue
        waivers.append({"file": parts[0], "kind": parts[1], "regex": pattern,
                        "reason": parts[3], "where": f"{path}:{number}", "used": 0})
    return waivers


def source_lines(path, cache):
    if path not in cache:
        try:
            with open(path, encoding="utf-8") as handle:
                cache[path] = handle.read().splitlines()
        except OSError:
            cache[path] = None
    return cache[path]


def group_of(source, rtl):
    name = source[len(rtl):]
    for group, patterns in GROUPS:
        if any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
            return group
    return GROUPS[-1][0]


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def ratio(pair):
    return f"{pair[0]}/{pair[1]}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--plan", action="append", required=True)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    errors = []
    waivers = load_waivers(args.waivers, errors)
    plans = []
    for entry in args.plan:
        plans.extend(entry.split())
    for plan in plans:
        if source_lines(plan, {}) is None:
            errors.append(f"{plan}: plan file not found")

    # Merge
    code = defaultdict(int)
    bins = {plan: defaultdict(int) for plan in plans}
    feeds = defaultdict(lambda: defaultdict(int))
    for path in args.data:
        folder = path.rsplit("/", 1)[0] if "/" in path else "."
        groups = set()
        for fields, count in parse_file(path, errors):
            page = fields.get("page", "")
            kind = page.split("/")[0]
            source = fields.get("f", "")
            if kind in ("v_line", "v_branch") and source.startswith(args.rtl):
                key = (source, int(fields.get("l", "0")), int(fields.get("n", "0")), kind,
                       fields.get("o", ""))
                code[key] += count
                groups.add(group_of(source, args.rtl))
            elif kind in ("v_covergroup", "v_user") and source in bins:
                bins[source][fields.get("h", "") or fields.get("o", "")] += count
        for group in groups:
            feeds[group][folder] += 1
    if not code:
        errors.append("no RTL line or branch points in the data")

    # Exclusions. An excluded point that was hit counts as hit, as the arm on
    # the other side of a returning if shares its line.
    cache = {}
    totals = defaultdict(lambda: {"v_line": [0, 0], "v_branch": [0, 0], "waived": 0})
    unhit = defaultdict(list)
    waived_hit = 0
    for key in sorted(code):
        source, line, _, kind, comment = key
        text = source_lines(source, cache)
        if text is None:
            if f"{source}: source file not found" not in errors:
                errors.append(f"{source}: source file not found")
            text = []
        line_text = text[line - 1].strip() if 0 < line <= len(text) else ""
        wanted = "line" if kind == "v_line" else "branch"
        waived = None
        for waiver in waivers:
            if (fnmatch.fnmatch(source, waiver["file"]) and waiver["kind"] in (wanted, "any")
                    and waiver["regex"].search(line_text)):
                waived = waiver
                break
        if waived is not None and code[key] == 0:
            waived["used"] += 1
            totals[source]["waived"] += 1
            continue
        if waived is not None:
            waived_hit += 1
        totals[source][kind][1] += 1
        if code[key] > 0:
            totals[source][kind][0] += 1
        else:
            unhit[group_of(source, args.rtl)].append(
                f"{source}:{line} {wanted} {comment}: {line_text}")
    # Every RTL file has points, or an exclusion that says why it has none
    pointless = defaultdict(list)
    for source in sorted(glob.glob(f"{args.rtl}*.sv")):
        if source in totals:
            continue
        waived = [waiver for waiver in waivers
                  if waiver["kind"] == "file" and fnmatch.fnmatch(source, waiver["file"])]
        if not waived:
            errors.append(f"{source}: no coverage points in the data")
            continue
        waived[0]["used"] += 1
        pointless[group_of(source, args.rtl)].append(source)
    for waiver in waivers:
        if waiver["used"] == 0:
            errors.append(f"{waiver['where']}: exclusion matches no unhit point or file")

    # Runs
    print(f"{len(args.data)} coverage files. A file's points are summed over every run that "
          "elaborates it.\nFiles are grouped by name, so the shared modules count in the "
          "matrix engine group,\nwith the hits of the vector unit runs included.")
    for group, _ in GROUPS:
        print(f"Runs with points of the {group.lower()}")
        for folder in sorted(feeds[group]):
            print(f"  {feeds[group][folder]:>4} in {folder}")
    print()

    print(f"Points that match an exclusion but were hit, counted as hit: {waived_hit}\n")

    # Line and branch tables
    failures = []
    summary = []
    for group, _ in GROUPS:
        sources = sorted(source for source in totals if group_of(source, args.rtl) == group)
        print(f"{group}")
        print(f"{'File':<30} {'Lines':>11} {'%':>7} {'Branches':>11} {'%':>7} {'Excluded':>9}")
        line_sum = [0, 0]
        branch_sum = [0, 0]
        for source in sources:
            row = totals[source]
            for index in range(2):
                line_sum[index] += row["v_line"][index]
                branch_sum[index] += row["v_branch"][index]
            print(f"{source:<30} {ratio(row['v_line']):>11} {percent(row['v_line']):>6.1f}% "
                  f"{ratio(row['v_branch']):>11} {percent(row['v_branch']):>6.1f}% "
                  f"{row['waived']:>9}")
        print(f"{'Total':<30} {ratio(line_sum):>11} {percent(line_sum):>6.1f}% "
              f"{ratio(branch_sum):>11} {percent(branch_sum):>6.1f}%")
        print(f"Files without points: {' '.join(pointless[group]) or 'none'}")
        print(f"\nUnhit lines and branches of the {group.lower()} ({len(unhit[group])})")
        for item in unhit[group]:
            print(f"  {item}")
        print()

        if not sources:
            errors.append(f"{group.lower()}: no line or branch points in the data")
        if percent(line_sum) < args.min_line:
            failures.append(f"{group.lower()} line coverage {percent(line_sum):.1f}% "
                            f"is below {args.min_line:.0f}%")
        if percent(branch_sum) < args.min_branch:
            failures.append(f"{group.lower()} branch coverage {percent(branch_sum):.1f}% "
                            f"is below {args.min_branch:.0f}%")
        summary.append(f"{group.lower()} lines {ratio(line_sum)} {percent(line_sum):.1f}%, "
                       f"branches {ratio(branch_sum)} {percent(branch_sum):.1f}%")

    # Functional bins
    for plan in plans:
        missing = sorted(name for name, count in bins[plan].items() if count == 0)
        hit = len(bins[plan]) - len(missing)
        print(f"Functional bins of {plan}: {hit} of {len(bins[plan])} hit")
        for name in missing:
            print(f"  unhit bin {name}")
        if not bins[plan]:
            errors.append(f"{plan}: no functional cover points in the data")
        if missing:
            failures.append(f"{plan}: {len(missing)} functional bins unhit")
        summary.append(f"{plan} {hit} of {len(bins[plan])} bins")

    # Verdict
    failures = errors + failures
    print()
    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if failures:
        return 1
    print(f"PASS coverage: {'; '.join(summary)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
