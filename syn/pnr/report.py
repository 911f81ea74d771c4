#!/usr/bin/env python3
"""Prints the figures of a finished layout from the flow's reports."""

import argparse
import math
import re
import sys
from pathlib import Path


# The stated clock of every layout.
CLOCK_PERIOD_NS = 12.5
CLOCK_UNCERTAINTY_NS = 0.25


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
            if name in found:
                raise ReportError(f"{path}:{number}: section '{name}' appears twice")
            found[name] = {}
            continue
        match = re.fullmatch(r"(\w+)((?: +-?[0-9.]+(?:e[-+]?[0-9]+)?)+)", line.strip())
        if name is None or not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        key = match.group(1)
        if key in found[name]:
            raise ReportError(f"{path}:{number}: '{key}' appears twice in section '{name}'")
        try:
            values = [float(v) for v in match.group(2).split()]
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'") from None
        found[name][key] = values if len(values) > 1 else values[0]
    return found


def need(found, section, key, path):
    if section not in found:
        raise ReportError(f"{path}: section '{section}' is missing")
    if key not in found[section]:
        raise ReportError(f"{path}: '{key}' is missing from section '{section}'")
    return found[section][key]


def need_slack(found, section, key, path):
    # A corner with no timed path reads as a huge slack (1e+30), so a slack of a clock period or
    # more is refused rather than taken as met.
    value = need(found, section, key, path)
    if not isinstance(value, float):
        raise ReportError(f"{path}: '{key}' of section '{section}' is not one number")
    if not math.isfinite(value) or value >= CLOCK_PERIOD_NS:
        raise ReportError(f"{path}: '{key}' of section '{section}' reads {value}, "
                          f"not a finite slack below {CLOCK_PERIOD_NS} ns")
    return value


def non_negative(slack):
    # The figures have four decimals, so a slack just below zero reads -0.0000. Test the sign,
    # which a plain comparison with zero misses.
    return math.copysign(1.0, slack) > 0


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


def key_values(path):
    values = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        if not line.strip():
            continue
        key, _, value = line.partition(" ")
        if not value:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        values[key] = value.strip()
    return values


def unit_row(work, unit, corners, design=None):
    """Returns the figures of one routed unit or of the top, and whether it met every target."""
    design = design or f"lmk_{unit}"
    base = Path("ihp-sg13g2") / design / "base"
    figures_path = work / "reports" / base / "6_figures.rpt"

    usage_path = work / f"{design}.usage"
    usage = key_values(usage_path)
    for key in ("seconds", "peak_resident_mib", "exit_status", "verdict"):
        if key not in usage:
            raise ReportError(f"{usage_path}: '{key}' is missing")
    if usage["verdict"] != "finished" or usage["exit_status"] != "0":
        raise ReportError(f"flow {usage['verdict']}, exit {usage['exit_status']}, after {usage['seconds']} s")

    found = sections(read(figures_path), figures_path)
    row = {"unit": unit}
    met = True
    for corner in corners:
        section = f"timing {corner}"
        for check in ("setup", "hold"):
            worst = need_slack(found, section, f"{check}_ws_ns", figures_path)
            total = need_slack(found, section, f"{check}_tns_ns", figures_path)
            row[f"{check} {corner}"] = f"{worst:+.3f}/{total:.3f}"
            met = met and non_negative(worst) and non_negative(total)
    # The clock and the port delays that the final report timed, against the stated ones. A layout
    # timed against other constraints fails however its slack reads.
    section = "constraints"
    if need(found, section, "constraint_lines_unparsed", figures_path) != 0:
        raise ReportError(f"{figures_path}: the final report's constraints hold delay or uncertainty lines "
                          "that the hook could not read (6_constraints.sdc)")
    clocks = int(need(found, section, "clocks", figures_path))
    if "clock_period_ns" not in found[section]:
        raise ReportError(f"{figures_path}: the final report timed no clock on clk_i")
    period = need(found, section, "clock_period_ns", figures_path)
    uncertainty = {check: need(found, section, f"clock_uncertainty_{check}_ns", figures_path)
                   for check in ("setup", "hold")}
    faults = []
    if clocks != 1:
        faults.append(f"{clocks} clocks instead of one")
    if abs(period - CLOCK_PERIOD_NS) > 1e-6:
        faults.append(f"clock period {period:.3f} ns instead of {CLOCK_PERIOD_NS} ns")
    for check, value in uncertainty.items():
        if value < CLOCK_UNCERTAINTY_NS - 1e-6:
            faults.append(f"{check} uncertainty {value:.3f} ns below {CLOCK_UNCERTAINTY_NS} ns")
    lacking = {}
    for kind in ("input", "output"):
        ports = int(need(found, section, f"{kind}_ports", figures_path))
        if ports < 1:
            raise ReportError(f"{figures_path}: no {kind} port was checked for its delays")
        for delay in ("max", "min"):
            count = int(need(found, section, f"{kind}s_without_{delay}_delay", figures_path))
            lacking[kind, delay] = count
            if count:
                faults.append(f"{count} of {ports} {kind} ports lack a {delay}imum delay")
    row["clock ns"] = f"{period:.3f}/{uncertainty['setup']:.3f}/{uncertainty['hold']:.3f}"
    row["port delays"] = "all" if not any(lacking.values()) else (
        f"in {lacking['input', 'max']}/{lacking['input', 'min']}, "
        f"out {lacking['output', 'max']}/{lacking['output', 'min']}")
    row["constraints"] = faults
    met = met and not faults
    # The release of the reset: a recovery and a removal check at every reset pin that the reset
    # drives, at every corner, with the checks turned on.
    if need(found, "reset", "recovery_removal_enabled", figures_path) != 1:
        raise ReportError(f"{figures_path}: recovery and removal checks were off in the final report")
    unchecked = []
    for check in ("recovery", "removal"):
        pins = int(need(found, "reset", f"{check}_pins", figures_path))
        if pins < 1:
            raise ReportError(f"{figures_path}: the reset drives no pin that takes a {check} check")
        for corner in corners:
            section = f"reset {corner}"
            paths = int(need(found, section, f"{check}_paths", figures_path))
            if paths < 1:
                raise ReportError(f"{figures_path}: no {check} check at the {corner} corner")
            if paths != pins:
                unchecked.append(f"{check} {corner} {paths}/{pins}")
            worst = need_slack(found, section, f"{check}_ws_ns", figures_path)
            row[f"{check} {corner}"] = f"{worst:+.3f}"
            met = met and non_negative(worst)
    row["reset pins"] = str(int(need(found, "reset", "removal_pins", figures_path)))
    row["reset checks"] = "all" if not unchecked else " ".join(unchecked)
    met = met and not unchecked
    supply = [net for net in ("VDD", "VSS") if need(found, "supply", f"{net}_fault", figures_path) != 0]
    if need(found, "supply", "supply_pins", figures_path) < 1:
        raise ReportError(f"{figures_path}: no power or ground pin was checked")
    unjoined = int(need(found, "supply", "supply_pins_unjoined", figures_path))
    if unjoined:
        supply.append(f"{unjoined} pins")
    row["supply"] = "fault " + ",".join(supply) if supply else "joined"
    met = met and not supply
    drc = route_drc_count(work / "logs" / base / "5_2_route.log")
    antennas = int(need(found, "antenna", "antenna_nets", figures_path))
    unrouted = int(need(found, "routing", "unrouted_nets", figures_path))
    row["DRC"] = str(drc)
    row["antenna"] = str(antennas)
    row["unrouted"] = str(unrouted)
    met = met and drc == 0 and antennas == 0 and unrouted == 0
    # The top may not lay TopMetal1 over a block that routes on it. A unit holds no such block, and
    # its earlier runs have no such section.
    if design == "lmk_top" or "layers" in found:
        over = int(need(found, "layers", "topmetal1_over_blocks", figures_path))
        row["TM1 blocks"] = str(int(need(found, "layers", "topmetal1_blocks", figures_path)))
        row["TM1 over"] = str(over)
        met = met and over == 0
    row["die mm2"] = f"{need(found, 'area', 'die_um2', figures_path) / 1e6:.3f}"
    row["util %"] = f"{need(found, 'area', 'utilization_percent', figures_path):.1f}"
    row["macros"] = str(int(need(found, "area", "macros", figures_path)))
    row["power mW"] = f"{total_power(work / 'reports' / base / '6_power_slow.rpt') * 1e3:.1f}"
    row["run s"] = usage["seconds"]
    row["peak MiB"] = usage["peak_resident_mib"]

    # Only a proof of the routed netlist passes.
    result_path = work / "equiv" / design / "result_routed"
    equivalence = read(result_path).split()
    if not equivalence:
        raise ReportError(f"{result_path}: empty")
    row["equivalence"] = equivalence[0]
    met = met and equivalence[0] == "PASS"

    rtl_path = work / f"{design}.rtl"
    rtl = read(rtl_path).split()
    if not rtl:
        raise ReportError(f"{rtl_path}: empty")
    row["RTL"] = rtl[0]
    return row, met


def units_table(work, units, corners, design=None):
    columns = ["unit"] + [f"{k} {c}" for k in ("setup", "hold", "recovery", "removal") for c in corners]
    columns += ["clock ns", "port delays", "reset pins", "reset checks", "supply", "DRC", "antenna", "unrouted", "TM1 blocks", "TM1 over", "die mm2", "util %", "macros", "power mW", "run s", "peak MiB",
                "equivalence", "RTL", "met"]
    rows = []
    failed = []
    eased = []
    for unit in units:
        try:
            row, met = unit_row(work, unit, corners, design)
            row["met"] = "yes" if met else "no"
            if not met:
                failed.append(unit)
            if row["constraints"]:
                eased.append(f"{unit} was not timed at the stated constraints: {', '.join(row['constraints'])}")
        except ReportError as error:
            row = {"unit": unit, "met": f"no figures: {error}"}
            failed.append(unit)
        rows.append(row)
    measured = [row for row in rows if not row["met"].startswith("no figures")]
    widths = {c: max([len(c)] + [len(row.get(c, "-")) for row in measured]) for c in columns}
    print("  ".join(c.ljust(widths[c]) for c in columns))
    for row in rows:
        if row["met"].startswith("no figures"):
            print(f"{row['unit'].ljust(widths['unit'])}  {row['met']}")
        else:
            print("  ".join(row.get(c, "-").ljust(widths[c]) for c in columns))
    print("setup and hold: worst slack/total negative slack in ns, after the detailed route; "
          f"clock ns: period/setup uncertainty/hold uncertainty as timed, against {CLOCK_PERIOD_NS} "
          f"and at least {CLOCK_UNCERTAINTY_NS}; port delays: ports other than the clock without a "
          "maximum/minimum delay where any lacks one; "
          "recovery and removal: worst slack in ns of the reset's release; "
          "reset pins: set and reset pins that the reset drives, and checks: recovery or removal "
          "checks/pins where a pin has none; "
          "supply: VDD and VSS each joined, and every power and ground pin on its net; "
          "TM1: blocks that route on TopMetal1, and shapes of the design around them on TopMetal1 "
          "over them; power: vectorless, slow corner")
    for line in eased:
        print(f"report: {line}", file=sys.stderr)
    if failed:
        print(f"report: not met or not measured: {' '.join(failed)}", file=sys.stderr)
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="work folder of the top, or with --units of the units")
    parser.add_argument("logs", nargs="*", help="with --units, the units")
    parser.add_argument("--corners", default="slow fast")
    parser.add_argument("--units", action="store_true", help="one row for each unit of the unit layout")
    args = parser.parse_args()
    if args.units:
        if not args.logs:
            parser.error("give at least one unit with --units")
        return units_table(args.work, args.logs, args.corners.split())
    # The top: one row with the same checks as a unit, from its work folder.
    if args.logs:
        parser.error("give the work folder of the top alone, or --units")
    return units_table(args.work, ["top"], args.corners.split(), design="lmk_top")


if __name__ == "__main__":
    sys.exit(main())
