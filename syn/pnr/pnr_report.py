#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : pass check of the routed blocks
# =============================================================================

import math
import pathlib
import re
import sys

CORNERS = ("WC", "BC")

# Figures that every block must report
GRID_KEYS = ("grid_faults_VDD", "grid_faults_VSS", "grid_failed_vias", "grid_macros_unfed")
REQUIRED_KEYS = ("cells", "macros", "area", "utilisation", "unrouted", "opens",
                 "unit_net_faults", "hold_buffers") + GRID_KEYS + tuple(
    f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold"))

COLUMNS = (
    ("block", "block", "{}"),
    ("cells", "cells", "{:,.0f}"),
    ("macros", "macros", "{:.0f}"),
    ("area", "area um^2", "{:,.0f}"),
    ("utilisation", "util %", "{:.1f}"),
    ("setup_WC", "setup WC", "{:.1f}"),
    ("hold_WC", "hold WC", "{:.1f}"),
    ("setup_BC", "setup BC", "{:.1f}"),
    ("hold_BC", "hold BC", "{:.1f}"),
    ("drc", "DRC", "{:.0f}"),
    ("unrouted", "unrouted", "{:.0f}"),
    ("opens", "opens", "{:.0f}"),
    ("unit_net_faults", "net faults", "{:.0f}"),
    ("grid", "grid faults", "{:.0f}"),
    ("hold_buffers", "hold bufs", "{:,.0f}"),
    ("seconds", "run s", "{:.0f}"),
)


def read_number(path):
    text = path.read_text().strip()
    return float(text)


def read_summary(path):
    figures = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if len(fields) != 2:
            raise ValueError(f"{path}: unparsed line: {line!r}")
        value = float(fields[1])
        if not math.isfinite(value):
            raise ValueError(f"{path}: no finite figure: {line!r}")
        figures[fields[0]] = value
    return figures


def count_drc(path):
    """Count the violations in the router's DRC report."""
    text = path.read_text()
    count = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    if count == 0 and text.strip():
        raise ValueError(f"{path}: no violation entry in a report that is not empty")
    return count


def check_block(folder):
    """Return the figures and the list of faults of one block."""
    block = folder.name
    reports = folder / "flow" / "reports" / "asap7" / block / "base"
    figures = {"block": block}
    faults = []

    # A block that stopped ahead of the flow, in synthesis or at a missing
    # setting, has no status and no figures.
    if not (folder / "status.txt").is_file():
        return figures, ["no status, the flow did not run"]

    sources = (
        ("status", lambda: read_number(folder / "status.txt")),
        ("seconds", lambda: read_number(folder / "seconds.txt")),
        ("summary", lambda: figures.update(
            read_summary(reports / "pnr_summary.txt"))),
        ("wiring", lambda: figures.update(
            read_summary(reports / "pnr_wiring.txt"))),
        ("drc", lambda: count_drc(reports / "5_route_drc.rpt")),
    )
    for name, reader in sources:
        try:
            value = reader()
        except (OSError, ValueError) as error:
            faults.append(f"{name} not read ({error})")
            continue
        if name not in ("summary", "wiring"):
            figures[name] = value

    for key in REQUIRED_KEYS:
        if key not in figures:
            faults.append(f"{key} missing")

    if figures.get("status", 0) != 0:
        faults.append(f"flow exited with {figures['status']:.0f}")
    if figures.get("unrouted", 0) > 0:
        faults.append(f"{figures['unrouted']:.0f} unrouted nets")
    if figures.get("opens", 0) > 0:
        faults.append(f"{figures['opens']:.0f} opens in the wiring")
    if figures.get("unit_net_faults", 0) > 0:
        faults.append(f"{figures['unit_net_faults']:.0f} top-level nets of the netlist without "
                      "exactly one driver or on more than one flat net")
    if figures.get("drc", 0) > 0:
        faults.append(f"{figures['drc']:.0f} router DRC violations")
    if all(key in figures for key in GRID_KEYS):
        figures["grid"] = sum(figures[key] for key in GRID_KEYS)
    for net in ("VDD", "VSS"):
        if figures.get(f"grid_faults_{net}", 0) > 0:
            faults.append(f"{figures[f'grid_faults_{net}']:.0f} unconnected shapes or pins "
                          f"on {net}")
    if figures.get("grid_failed_vias", 0) > 0:
        faults.append(f"{figures['grid_failed_vias']:.0f} grid vias not placed")
    if figures.get("grid_macros_unfed", 0) > 0:
        faults.append(f"{figures['grid_macros_unfed']:.0f} macros without a via to a "
                      "supply pin")
    for key in ("setup_WC", "hold_WC", "setup_BC", "hold_BC"):
        if figures.get(key, 0) < 0:
            faults.append(f"negative {key.replace('_', ' slack at ')}")
    return figures, faults


def main(folders):
    if not folders:
        print("pnr_report: no block given", file=sys.stderr)
        return 1

    rows = []
    all_faults = []
    for folder in map(pathlib.Path, folders):
        figures, faults = check_block(folder)
        rows.append(figures)
        all_faults += [f"{folder.name}: {fault}" for fault in faults]

    table = [[title for _, title, _ in COLUMNS]]
    for figures in rows:
        table.append([
            style.format(figures[key]) if key in figures else "-"
            for key, _, style in COLUMNS
        ])
    widths = [max(len(row[index]) for row in table) for index in range(len(COLUMNS))]
    for row in table:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))

    for fault in all_faults:
        print(f"FAIL {fault}")
    verdict = "failed" if all_faults else "passed"
    print(f"pnr: {len(rows)} blocks, {verdict}")
    return 1 if all_faults else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
