#!/usr/bin/env python3
# ============================================================================
# layout_report.py : one summary row per laid-out unit
# ============================================================================
"""Usage: layout_report.py OUT UNIT...

Reads OUT/layout_UNIT_WC.rpt, OUT/layout_UNIT_BC.rpt and
OUT/layout_UNIT_drc.txt as written by flow.sh pnr.
"""
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
KEYS = ("routed", "cells", "macros", "cell_area_um2", "die_area_um2",
        "worst_setup_ps", "worst_hold_ps", "clocks", "unlinked_cells",
        "unannotated_drivers", "ports_without_delay", "design_rule_violations",
        "constraints_clean")

# Checks that must read zero, and the name each takes in the table
ZERO_CHECKS = {"unlinked_cells": "lib", "unannotated_drivers": "spef",
               "ports_without_delay": "ports", "design_rule_violations": "drv"}

# OpenSTA gives 1e30 s as the slack of a design with no constrained path
SLACK_LIMIT = 1e6


class ReportError(Exception):
    pass


def read_corner(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    values = {}
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"^(\w+) (\S+)( .*)?$", line)
        if match and match.group(1) in KEYS:
            values[match.group(1)] = match.group(2)
    missing = [key for key in KEYS if key not in values]
    if missing:
        raise ReportError(f"no {', '.join(missing)} in {path}")
    try:
        return {key: float(values[key]) for key in KEYS}
    except ValueError as error:
        raise ReportError(f"unparsed value in {path}: {error}") from None


def failed_checks(corners):
    failed = []
    for corner, values in corners.items():
        names = [name for key, name in ZERO_CHECKS.items() if values[key] != 0]
        if values["clocks"] < 1:
            names.append("clock")
        if values["constraints_clean"] != 1:
            names.append("sdc")
        slacks = (values["worst_setup_ps"], values["worst_hold_ps"])
        if not all(math.isfinite(v) and abs(v) < SLACK_LIMIT for v in slacks):
            names.append("paths")
        failed += [f"{name}@{corner}" for name in names]
    return failed


def slack_text(value):
    return f"{value:.1f}" if abs(value) < SLACK_LIMIT else "none"


def read_unit(out, unit):
    corners = {corner: read_corner(out / f"layout_{unit}_{corner}.rpt")
               for corner in CORNERS}
    drc_path = out / f"layout_{unit}_drc.txt"
    if not drc_path.is_file():
        raise ReportError(f"missing {drc_path}")
    text = drc_path.read_text().strip()
    if not text.isdigit():
        raise ReportError(f"unparsed DRC count '{text}' in {drc_path}")
    return corners, int(text)


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    out = Path(sys.argv[1])

    # Table
    header = ("unit", "cells", "macros", "area_um2", "die_um2",
              "setup_WC", "setup_BC", "hold_WC", "hold_BC", "drc", "routed",
              "checks", "result")
    rows = []
    failed = False
    for unit in sys.argv[2:]:
        try:
            corners, drc = read_unit(out, unit)
        except ReportError as error:
            print(f"layout_report.py: {error}", file=sys.stderr)
            rows.append((unit,) + ("-",) * (len(header) - 2) + ("MISSING",))
            failed = True
            continue
        worst = corners["WC"]
        routed = all(corners[c]["routed"] == 1 for c in CORNERS)
        slacks = [corners[c][k] for c in CORNERS
                  for k in ("worst_setup_ps", "worst_hold_ps")]
        checks = failed_checks(corners)
        passed = routed and drc == 0 and min(slacks) >= 0 and not checks
        failed |= not passed
        rows.append((
            unit,
            f"{worst['cells']:.0f}",
            f"{worst['macros']:.0f}",
            f"{worst['cell_area_um2']:.1f}",
            f"{worst['die_area_um2']:.1f}",
            slack_text(corners['WC']['worst_setup_ps']),
            slack_text(corners['BC']['worst_setup_ps']),
            slack_text(corners['WC']['worst_hold_ps']),
            slack_text(corners['BC']['worst_hold_ps']),
            str(drc),
            "yes" if routed else "no",
            ",".join(checks) or "ok",
            "pass" if passed else "FAIL",
        ))

    widths = [max(len(row[i]) for row in rows + [header])
              for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) if i == 0 else cell.rjust(width)
                        for i, (cell, width) in enumerate(zip(row, widths))))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
