#!/usr/bin/env python3
"""Read the figures of a layout run from its reports and judge them against the sign-off."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
NUMBER = r"(-?\d+(?:\.\d+)?)"

GLOBAL_ROUTE_REPORT = "5_figures.rpt"
SIGNOFF_REPORT = "6_signoff.rpt"
ROUTE_LOG = "5_2_route.log"


class ReportError(Exception):
    pass


# READING
def read_sections(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    found = {}
    for match in re.finditer(r"^=== ([^\n]+)\n(.*?)(?=^=== |\Z)", path.read_text(), re.M | re.S):
        found[match.group(1).strip()] = match.group(2)
    return found


def section(found, name, path):
    if name not in found:
        raise ReportError(f"{path}: section '{name}' is missing")
    return found[name]


def worst_path(text, corner, where):
    """Least slack of a path report, with its start point, end point and path group."""
    blocks = re.split(r"^(?=Startpoint: )", text, flags=re.M)[1:]
    if not blocks:
        raise ReportError(f"{where}: no timing path")
    paths = []
    for block in blocks:
        start = re.search(r"^Startpoint: (\S+)", block, re.M)
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        group = re.search(r"^Path Group: (\S+)", block, re.M)
        path_corner = re.search(r"^Corner: (\S+)", block, re.M)
        slack = re.search(r"^\s*" + NUMBER + r"\s+slack \((MET|VIOLATED)\)\s*$", block, re.M)
        if not (start and end and group and path_corner and slack):
            raise ReportError(f"{where}: a path does not parse")
        if path_corner.group(1) != corner:
            raise ReportError(f"{where}: a path of corner {path_corner.group(1)}")
        value = float(slack.group(1))
        if (value < 0) != (slack.group(2) == "VIOLATED"):
            raise ReportError(f"{where}: slack {value} is marked {slack.group(2)}")
        paths.append((value, start.group(1), end.group(1), group.group(1)))
    return min(paths)


def corner_timing(found, path):
    worst = {}
    for corner in CORNERS:
        for check in CHECKS:
            name = f"{corner} {check}"
            worst[name] = worst_path(section(found, name, path), corner, f"{path}: {name}")
    return worst


def port_paths(found, path):
    """{(start, end): {corner check: (slack, input delay, output delay)}} of the port pairs."""
    pairs = {}
    for corner in CORNERS:
        for check in CHECKS:
            name = f"{corner} {check} ports"
            where = f"{path}: {name}"
            text = section(found, name, path)
            count = int(figure(text, r"port pairs (\d+)", where))
            blocks = re.split(r"^(?=Startpoint: )", text, flags=re.M)[1:]
            if len(blocks) != count:
                raise ReportError(f"{where}: {len(blocks)} paths for {count} port pairs")
            for block in blocks:
                start = re.search(r"^Startpoint: (\S+) \(input port", block, re.M)
                end = re.search(r"^Endpoint: (\S+) \(output port", block, re.M)
                inputs = re.search(r"^\s*" + NUMBER + r"\s+" + NUMBER + r" [v^] input external delay",
                                   block, re.M)
                outputs = re.search(r"^\s*" + NUMBER + r"\s+" + NUMBER + r"\s+output external delay",
                                    block, re.M)
                slack = re.search(r"^\s*" + NUMBER + r"\s+slack \((MET|VIOLATED)\)\s*$", block,
                                  re.M)
                if not (start and end and inputs and outputs and slack):
                    raise ReportError(f"{where}: a port path does not parse")
                # the report gives the output delay as its share of the required time
                output_delay = abs(float(outputs.group(1)))
                pairs.setdefault((start.group(1), end.group(1)), {})[f"{corner} {check}"] = (
                    float(slack.group(1)), float(inputs.group(1)), output_delay)
    return pairs


def figure(text, pattern, where):
    match = re.search(r"^" + pattern + r"\s*$", text, re.M)
    if not match:
        raise ReportError(f"{where}: no line '{pattern}'")
    return match.group(1)


def area_figures(found, path):
    area = section(found, "area", path)
    figures = {name: float(figure(area, name + " " + NUMBER + r" um\^2", path))
               for name in ("core area", "macro area", "cell area")}
    figures["utilization"] = float(figure(area, r"utilization " + NUMBER + " %", path))
    return figures


def route_violations(path):
    """Violation count of the router's last iteration."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    counts = re.findall(r"Number of violations = (\d+)", path.read_text())
    if not counts:
        raise ReportError(f"{path}: no violation count")
    return int(counts[-1])


# PRINTING
def print_timing(title, worst):
    print(title)
    for name, (slack, start, end, group) in worst.items():
        print(f"  {name:9} worst slack {slack:8.1f} ps  {start} -> {end} ({group})")


def print_area(figures):
    print(f"  core area       {figures['core area']:9.1f} um2")
    print(f"  macro area      {figures['macro area']:9.1f} um2")
    print(f"  standard cells  {figures['cell area']:9.1f} um2")
    print(f"  utilization     {figures['utilization']:9.1f} %")


def print_port_paths(pairs):
    print("port to port paths (slack, input and output delay, ps)")
    if not pairs:
        print("  none")
    for (start, end), checks in sorted(pairs.items()):
        print(f"  {start} -> {end}")
        for name in (f"{corner} {check}" for corner in CORNERS for check in CHECKS):
            if name not in checks:
                print(f"    {name:9} no path")
                continue
            slack, input_delay, output_delay = checks[name]
            print(f"    {name:9} slack {slack:8.1f}  input {input_delay:6.1f}  output {output_delay:6.1f}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="report folder of the run")
    parser.add_argument("logs", type=Path, help="log folder of the run")
    args = parser.parse_args()

    try:
        global_route_path = args.reports / GLOBAL_ROUTE_REPORT
        found = read_sections(global_route_path)
        print_timing("after global route", corner_timing(found, global_route_path))
        print_area(area_figures(found, global_route_path))

        violations = route_violations(args.logs / ROUTE_LOG)
        print(f"router violations {violations}")

        signoff_path = args.reports / SIGNOFF_REPORT
        found = read_sections(signoff_path)
        worst = corner_timing(found, signoff_path)
        routing = section(found, "routing", signoff_path)
        unrouted = int(figure(routing, r"unrouted nets (\d+)", signoff_path))
        joined = figure(routing, r"all pins joined (yes|no)", signoff_path) == "yes"
        areas = area_figures(found, signoff_path)
        ports = port_paths(found, signoff_path)
    except ReportError as error:
        print(f"layout report: {error}")
        print("layout sign-off failed")
        return 1

    print_timing("after detailed route (sign-off)", worst)
    print(f"  unrouted nets   {unrouted}")
    print(f"  all pins joined {'yes' if joined else 'no'}")
    print_area(areas)
    print_port_paths(ports)

    failures = [f"{name} slack {slack:.1f} ps" for name, (slack, *_) in worst.items() if slack < 0]
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if not joined:
        failures.append("wires that miss a pin")
    if violations:
        failures.append(f"{violations} router violations")
    for failure in failures:
        print(f"FAIL {failure}")
    print("layout sign-off " + ("failed" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
