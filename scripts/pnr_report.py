#!/usr/bin/env python3
"""Collect the layout sign-off figures of each block and check the targets."""
import argparse
import math
import pathlib
import re
import sys

CORNERS = ("slow", "fast")

# 96 MHz, held apart from the constraints so that a relaxed clock there fails
CLOCK_PERIOD_NS = 10.417

# A slack this large is the timer's infinity, which it gives when no path is timed
UNTIMED_NS = 1.0e6

CONSTRAINT_GAPS = ("inputs_without_delay", "outputs_without_delay", "unclocked_register_pins",
                   "unconstrained_endpoints", "multiple_clock_pins", "timing_loops",
                   "unattached_generated_clocks")

# The clock uncertainty of the constraints, held apart from them as the period is
UNCERTAINTY_NS = {"setup": 0.25, "hold": 0.10}

# One pattern per line of signoff.rpt; every line must match one of them
SIGNOFF_LINES = {
    "cells": re.compile(r"cells (\d+)$"),
    "macros": re.compile(r"macros (\d+)$"),
    "area": re.compile(r"area_um2 ([0-9.]+)$"),
    "die": re.compile(r"die_um ([0-9.]+ x [0-9.]+)$"),
    "setup": re.compile(r"setup_slack_ns (\w+) (-?[0-9.]+)$"),
    "hold": re.compile(r"hold_slack_ns (\w+) (-?[0-9.]+)$"),
    "worst": re.compile(r"worst_path (setup|hold) (\w+) (\S+) (\S+)$"),
    "failing": re.compile(r"failing_endpoints (setup|hold) (\w+) (\d+)$"),
    "macro": re.compile(r"macro_output_slack_ns (\w+) (none|-?[0-9.]+)$"),
    "unrouted": re.compile(r"unrouted_nets (\d+)$"),
    "drc": re.compile(r"drc_violations (\d+)$"),
    "power": re.compile(r"power_grid (VDD|VSS) (connected|open)$"),
    "clock": re.compile(r"clock (\S+) ([0-9.]+) (propagated|ideal) (\S+)$"),
    "gap": re.compile(r"constraint_gap (\w+) (\d+)$"),
    "exceptions": re.compile(r"timing_exceptions (\d+)$"),
    "uncertainty": re.compile(r"clock_uncertainty_ns (setup|hold) (none|[0-9.]+)$"),
}


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return [line.strip() for line in path.read_text().splitlines() if line.strip()]


def read_signoff(path):
    figures = {"setup": {}, "hold": {}, "power": {}, "worst": {}, "failing": {}, "macro": {},
               "clock": {}, "gap": {}, "uncertainty": {}}
    for line in read_lines(path):
        for key, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line)
            if not match:
                continue
            if key == "worst":
                figures[key][(match.group(1), match.group(2))] = (match.group(3), match.group(4))
            elif key == "failing":
                figures[key][(match.group(1), match.group(2))] = int(match.group(3))
            elif key == "clock":
                figures[key][match.group(1)] = (float(match.group(2)), match.group(3), match.group(4))
            elif key == "gap":
                figures[key][match.group(1)] = int(match.group(2))
            elif key == "uncertainty":
                figures[key][match.group(1)] = None if match.group(2) == "none" else float(match.group(2))
            elif key == "macro":
                figures[key][match.group(1)] = None if match.group(2) == "none" else float(match.group(2))
            elif key in ("setup", "hold", "power"):
                value = match.group(2)
                figures[key][match.group(1)] = value if key == "power" else float(value)
            elif key in ("area",):
                figures[key] = float(match.group(1))
            elif key == "die":
                figures[key] = match.group(1)
            else:
                figures[key] = int(match.group(1))
            break
        else:
            raise ReportError(f"{path}: unparsed line '{line}'")
    for key in SIGNOFF_LINES:
        if key not in figures:
            raise ReportError(f"{path}: no {key} line")
    for key in ("setup", "hold"):
        for corner in CORNERS:
            if corner not in figures[key]:
                raise ReportError(f"{path}: no {key} slack at the {corner} corner")
            for table in ("worst", "failing"):
                if (key, corner) not in figures[table]:
                    raise ReportError(f"{path}: no {table} {key} line at the {corner} corner")
    for corner in CORNERS:
        if corner not in figures["macro"]:
            raise ReportError(f"{path}: no macro output line at the {corner} corner")
    for net in ("VDD", "VSS"):
        if net not in figures["power"]:
            raise ReportError(f"{path}: no power grid line for {net}")
    if not figures["clock"]:
        raise ReportError(f"{path}: no clock line")
    for check in UNCERTAINTY_NS:
        if check not in figures["uncertainty"]:
            raise ReportError(f"{path}: no {check} clock uncertainty line")
    for gap in CONSTRAINT_GAPS:
        if gap not in figures["gap"]:
            raise ReportError(f"{path}: no constraint gap line for {gap}")
    return figures


def negative(slack):
    # -0.000 is a slack under 0.5 ps below zero, rounded
    return slack < 0 or math.copysign(1.0, slack) < 0


def untimed(slack):
    return not math.isfinite(slack) or abs(slack) >= UNTIMED_NS


def count_router_violations(path):
    # The router writes an empty report when it leaves no violation
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for line in path.read_text().splitlines():
        if re.match(r"\s*violation type:", line):
            count += 1
    return count


def read_verdict(path):
    lines = read_lines(path)
    if len(lines) != 1:
        raise ReportError(f"{path}: expected one line, found {len(lines)}")
    if lines[0] == "equivalence proved":
        return "proved"
    if lines[0] == "equivalence proved x_dont_care":
        return "proved (x in the RTL as don't care)"
    match = re.fullmatch(r"equivalence failed (synthesis|layout)(?: (\w+))? (\d+)", lines[0])
    if not match:
        raise ReportError(f"{path}: unparsed line '{lines[0]}'")
    step = match.group(1) if match.group(2) is None else f"{match.group(1)} of {match.group(2)}"
    return f"not proved at the {step} step (exit {match.group(3)})"


def read_gds(path):
    lines = read_lines(path)
    if lines == ["gds not merged"]:
        return None
    match = re.fullmatch(r"gds merged (\d+)", lines[0]) if len(lines) == 1 else None
    if not match:
        raise ReportError(f"{path}: unparsed GDS line")
    return int(match.group(1))


def read_parameters(path):
    lines = read_lines(path)
    match = re.fullmatch(r"parameters (\S+)", lines[0]) if len(lines) == 1 else None
    if not match:
        raise ReportError(f"{path}: unparsed parameter line")
    return "full size" if match.group(1) == "-" else match.group(1)


def check_block(directory, block, layout_only):
    base = directory / block
    parameters = read_parameters(base / "block.txt")
    figures = read_signoff(base / "signoff.rpt")
    violations = count_router_violations(base / "route_drc.rpt")
    if violations != figures["drc"]:
        raise ReportError(f"{block}: {violations} router violations in route_drc.rpt, "
                          f"{figures['drc']} in signoff.rpt")
    verdict = "not run" if layout_only else read_verdict(base / "equivalence.txt")
    gds_bytes = read_gds(base / "gds.txt")

    misses = []
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            if untimed(figures[kind][corner]):
                misses.append(f"no timed {kind} path at {corner}")
            elif negative(figures[kind][corner]):
                misses.append(f"{kind} at {corner} {figures[kind][corner]:.3f} ns")
    for name, (period, tree, sources) in figures["clock"].items():
        if period > CLOCK_PERIOD_NS + 0.00005:
            misses.append(f"clock {name} at {period:.4f} ns, not {CLOCK_PERIOD_NS} ns")
        if sources != "none" and tree != "propagated":
            misses.append(f"clock {name} timed as an ideal clock")
    for gap, count in figures["gap"].items():
        if count:
            misses.append(f"constraint gap {gap} {count}")
    if figures["exceptions"]:
        misses.append(f"{figures['exceptions']} timing exceptions in the routed constraints")
    for check, least in UNCERTAINTY_NS.items():
        value = figures["uncertainty"][check]
        if value is None:
            misses.append(f"no {check} uncertainty")
        elif value < least - 0.00005:
            misses.append(f"{check} uncertainty {value} ns, less than {least} ns")
    if figures["drc"]:
        misses.append(f"{figures['drc']} router violations")
    if figures["unrouted"]:
        misses.append(f"{figures['unrouted']} unrouted nets")
    for net, state in figures["power"].items():
        if state != "connected":
            misses.append(f"power grid {net} {state}")
    if not verdict.startswith("proved") and not layout_only:
        misses.append(f"equivalence {verdict}")
    if gds_bytes is None and not layout_only:
        misses.append("GDS not merged")

    print(f"{block} ({parameters})")
    print(f"  cells {figures['cells']}, macros {figures['macros']}, "
          f"area {figures['area']:.0f} um2, die {figures['die']} um")
    for corner in CORNERS:
        print(f"  {corner}: setup {figures['setup'][corner]:+.3f} ns, "
              f"hold {figures['hold'][corner]:+.3f} ns")
        for kind in ("setup", "hold"):
            if negative(figures[kind][corner]):
                start, end = figures["worst"][(kind, corner)]
                count = figures["failing"][(kind, corner)]
                print(f"    {kind} {corner}: {count} failing endpoints, worst from {start} to {end}")
    for name, (period, tree, sources) in figures["clock"].items():
        print(f"  clock {name} {period:.3f} ns, {tree}, from {sources}, uncertainty "
              + ", ".join(f"{check} {figures['uncertainty'][check]}" for check in UNCERTAINTY_NS))
    gaps = [f"{gap} {count}" for gap, count in figures["gap"].items() if count]
    print("  constraint gaps " + (", ".join(gaps) if gaps else "none")
          + f", timing exceptions {figures['exceptions']}")
    if figures["macros"]:
        print("  from SRAM outputs: " + ", ".join(
            f"{corner} {figures['macro'][corner]:+.3f} ns" for corner in CORNERS))
    print(f"  router violations {figures['drc']}, unrouted nets {figures['unrouted']}, "
          f"equivalence {verdict}")
    print("  power grid " + ", ".join(f"{net} {state}" for net, state in figures["power"].items()))
    print("  GDS " + ("not merged" if gds_bytes is None else f"merged, {gds_bytes / 1e6:.0f} MB"))
    for miss in misses:
        print(f"  MISS {miss}")
    return not misses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, type=pathlib.Path)
    parser.add_argument("--layout-only", action="store_true",
                        help="a layout without an equivalence check or GDS merge")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    failed = []
    for block in args.blocks:
        try:
            if not check_block(args.dir, block, args.layout_only):
                failed.append(block)
        except ReportError as error:
            print(f"{block}\n  ERROR {error}")
            failed.append(block)
    print(f"{len(args.blocks) - len(failed)} of {len(args.blocks)} blocks meet every target")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
