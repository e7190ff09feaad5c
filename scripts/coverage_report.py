#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : merge Verilator coverage and check the targets
# ============================================================================
import argparse
import fnmatch
import re
import sys
from collections import defaultdict

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")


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
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split(" | ")]
            if len(parts) != 4 or parts[1] not in ("line", "branch", "any") or not parts[3]:
                errors.append(f"{path}:{number}: expected 'file | line|branch|any | regex | reason'")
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--plan", default="dv/tb/tb_coverage.sv")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    errors = []
    waivers = load_waivers(args.waivers, errors)

    # Merge
    code = defaultdict(int)
    bins = defaultdict(int)
    for path in args.data:
        for fields, count in parse_file(path, errors):
            page = fields.get("page", "")
            kind = page.split("/")[0]
            source = fields.get("f", "")
            if kind in ("v_line", "v_branch") and source.startswith(args.rtl):
                key = (source, int(fields.get("l", "0")), int(fields.get("n", "0")), kind,
                       fields.get("o", ""))
                code[key] += count
            elif kind in ("v_covergroup", "v_user") and source == args.plan:
                bins[fields.get("h", "") or fields.get("o", "")] += count
    if not code:
        errors.append("no RTL line or branch points in the data")

    # Exclusions
    cache = {}
    totals = defaultdict(lambda: {"v_line": [0, 0], "v_branch": [0, 0], "waived": 0})
    unhit = []
    for key in sorted(code):
        source, line, _, kind, comment = key
        text = source_lines(source, cache)
        if text is None:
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
        if waived is not None:
            waived["used"] += 1
            totals[source]["waived"] += 1
            continue
        totals[source][kind][1] += 1
        if code[key] > 0:
            totals[source][kind][0] += 1
        else:
            unhit.append(f"{source}:{line} {wanted} {comment}: {line_text}")
    for waiver in waivers:
        if waiver["used"] == 0:
            errors.append(f"{waiver['where']}: exclusion matches no coverage point")

    # Report
    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    def ratio(pair):
        return f"{pair[0]}/{pair[1]}"

    print(f"{'File':<28} {'Lines':>11} {'%':>7} {'Branches':>11} {'%':>7} {'Excluded':>9}")
    line_sum = [0, 0]
    branch_sum = [0, 0]
    for source in sorted(totals):
        row = totals[source]
        for index in range(2):
            line_sum[index] += row["v_line"][index]
            branch_sum[index] += row["v_branch"][index]
        print(f"{source:<28} {ratio(row['v_line']):>11} {percent(row['v_line']):>6.1f}% "
              f"{ratio(row['v_branch']):>11} {percent(row['v_branch']):>6.1f}% {row['waived']:>9}")
    print(f"{'Total':<28} {ratio(line_sum):>11} {percent(line_sum):>6.1f}% "
          f"{ratio(branch_sum):>11} {percent(branch_sum):>6.1f}%")

    print(f"\nUnhit lines and branches ({len(unhit)})")
    for item in unhit:
        print(f"  {item}")

    missing = sorted(name for name, count in bins.items() if count == 0)
    print(f"\nFunctional bins: {len(bins) - len(missing)} of {len(bins)} hit")
    for name in missing:
        print(f"  unhit bin {name}")
    if not bins:
        errors.append("no functional cover points in the data")

    # Verdict
    failures = list(errors)
    if percent(line_sum) < args.min_line:
        failures.append(f"line coverage {percent(line_sum):.1f}% is below {args.min_line:.0f}%")
    if percent(branch_sum) < args.min_branch:
        failures.append(
            f"branch coverage {percent(branch_sum):.1f}% is below {args.min_branch:.0f}%")
    if missing:
        failures.append(f"{len(missing)} functional bins unhit")
    print()
    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if failures:
        return 1
    print(f"PASS coverage: lines {percent(line_sum):.1f}%, branches {percent(branch_sum):.1f}%, "
          f"{len(bins)} functional bins hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
