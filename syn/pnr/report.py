#!/usr/bin/env python3
"""Prints the figures of a finished layout from the flow's reports."""

import argparse
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def sections(text, path):
    found = {}
    name = None
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        if line.startswith("## "):
            name = line[3:].strip()
            found[name] = {}
            continue
        match = re.fullmatch(r"(\w+)((?: +-?[0-9.]+(?:e[-+]?[0-9]+)?)+)", line.strip())
        if name is None or not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        values = [float(v) for v in match.group(2).split()]
        found[name][match.group(1)] = values if len(values) > 1 else values[0]
    return found


def need(found, section, key, path):
    if section not in found:
        raise ReportError(f"{path}: section '{section}' is missing")
    if key not in found[section]:
        raise ReportError(f"{path}: '{key}' is missing from section '{section}'")
    return found[section][key]


def route_drc_count(path):
    # The detailed route logs its fault count after every iteration, and the last one stands.
    counts = re.findall(r"\[INFO DRT-0199\] +Number of violations = (\d+)\.", read(path))
    if not counts:
        raise ReportError(f"{path}: no fault count of the detailed route")
    return int(counts[-1])


def total_power(path):
    for line in read(path).splitlines():
        fields = line.split()
        if fields and fields[0] == "Total":
            try:
                return float(fields[4])
            except (IndexError, ValueError):
                raise ReportError(f"{path}: cannot parse '{line}'") from None
    raise ReportError(f"{path}: no Total line")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="reports folder of the design")
    parser.add_argument("logs", type=Path, help="logs folder of the design")
    parser.add_argument("--corners", default="slow fast")
    args = parser.parse_args()

    figures_path = args.reports / "6_figures.rpt"
    drc_path = args.logs / "5_2_route.log"
    try:
        found = sections(read(figures_path), figures_path)
        lines = []
        for corner in args.corners.split():
            section = f"timing {corner}"
            setup = need(found, section, "setup_ws_ns", figures_path)
            hold = need(found, section, "hold_ws_ns", figures_path)
            tns = need(found, section, "setup_tns_ns", figures_path)
            lines.append(f"{corner:<5} setup WS {setup:8.3f} ns   hold WS {hold:8.3f} ns   TNS {tns:10.3f} ns")
        lines.append(f"router DRC faults       {route_drc_count(drc_path)}")
        lines.append(f"antenna nets            {int(need(found, 'antenna', 'antenna_nets', figures_path))}")
        lines.append(f"utilization             {need(found, 'area', 'utilization_percent', figures_path):.1f} %")
        width, height = need(found, "area", "die_size_um", figures_path)
        die = need(found, "area", "die_um2", figures_path) / 1e6
        core = need(found, "area", "core_um2", figures_path) / 1e6
        lines.append(f"die                     {width:.1f} x {height:.1f} um, {die:.3f} mm2")
        lines.append(f"core                    {core:.3f} mm2")
        lines.append(f"macros                  {int(need(found, 'area', 'macros', figures_path))}")
        for corner in args.corners.split():
            power = total_power(args.reports / f"6_power_{corner}.rpt")
            lines.append(f"power {corner:<5}             {power * 1e3:.1f} mW (vectorless)")
    except ReportError as error:
        print(f"pnr-report: {error}", file=sys.stderr)
        return 1
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
