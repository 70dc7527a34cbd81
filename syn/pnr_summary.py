#!/usr/bin/env python3
# =============================================================================
# pnr_summary.py : layout summary and sign-off checks of one unit
# =============================================================================
"""Print the layout figures of one unit and fail on any miss.

A figure that cannot be read from the reports is a failure, the same as a
figure that misses its limit.
"""

import glob
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SDC = Path(__file__).resolve().parent / "constraint.sdc"


class Summary:
    def __init__(self):
        self.rows = []
        self.misses = []

    def row(self, name, value):
        self.rows.append((name, value))

    def miss(self, text):
        self.misses.append(text)


def read_figures(path, summary):
    figures = {}
    ports = []
    if not path.is_file():
        summary.miss(f"no figures file {path}")
        return figures, ports
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key == "port":
            ports.append(value.split())
        elif key == "clock":
            figures.setdefault("clock", []).append(value.split())
        else:
            figures[key] = value
    return figures, ports


def number(figures, key, summary):
    value = figures.get(key)
    if value is None:
        summary.miss(f"{key} missing from the figures")
        return None
    try:
        return float(value)
    except ValueError:
        summary.miss(f"{key} is not a number ({value})")
        return None


def one_file(pattern, summary):
    found = glob.glob(pattern)
    if len(found) != 1:
        summary.miss(f"expected one file for {pattern}, found {len(found)}")
        return None
    return Path(found[0])


# -----------------------------------------------------------------------------
# Individual checks
# -----------------------------------------------------------------------------
def check_clock(figures, summary):
    match = re.search(r"^set period\s+(\S+)", SDC.read_text(), re.M)
    if not match:
        summary.miss(f"no period in {SDC}")
        return
    stated = float(match.group(1))
    clocks = figures.get("clock", [])
    if len(clocks) != 1:
        summary.miss(f"expected one clock, found {len(clocks)}")
        return
    name, period = clocks[0][0], float(clocks[0][1])
    summary.row("clock", f"{name} {period:g} ps")
    if period != stated:
        summary.miss(f"clock period {period:g} ps, stated {stated:g} ps")


def check_area(figures, summary):
    for key, label in (("cells", "cells"), ("macros", "macros"),
                       ("cell_area", "cell area (um2)"), ("core_area", "core area (um2)"),
                       ("utilization", "utilization (%)"), ("registers", "registers")):
        value = number(figures, key, summary)
        if value is not None:
            summary.row(label, f"{value:g}")


def check_routing(figures, results, logs, summary):
    nets = number(figures, "nets", summary)
    unrouted = number(figures, "unrouted", summary)
    if nets is not None and unrouted is not None:
        summary.row("routed nets", f"{nets - unrouted:g} of {nets:g}")
        if nets == 0:
            summary.miss("no signal nets found")
        if unrouted != 0:
            summary.miss(f"{unrouted:g} unrouted nets")

    route_log = one_file(str(logs / "5_2_route.log"), summary)
    if route_log is None:
        return
    counts = re.findall(r"Number of violations = (\d+)", route_log.read_text())
    if not counts:
        summary.miss(f"no violation count in {route_log}")
        return
    drc = int(counts[-1])
    summary.row("router DRC violations", str(drc))
    if drc != 0:
        summary.miss(f"{drc} router DRC violations")


def check_timing(figures, summary):
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            wns = number(figures, f"{kind}_wns_{corner}", summary)
            tns = number(figures, f"{kind}_tns_{corner}", summary)
            if wns is None or tns is None:
                continue
            summary.row(f"{kind} WNS / TNS {corner} (ps)", f"{wns:+.1f} / {tns:.1f}")
            if wns < 0:
                summary.miss(f"negative {kind} slack at {corner} ({wns:+.1f} ps)")
        for end in ("inputs", "outputs"):
            figure_row(figures, summary, f"hold_wns_{corner}_{end}", f"hold WNS {corner}, {end} (ps)")
        latency = figures.get(f"clock_latency_{corner}", "none").split()
        if len(latency) != 2:
            summary.miss(f"no clock latency at {corner}")
        else:
            summary.row(f"clock latency {corner}, earliest and latest (ps)", " ".join(latency))
        figure_row(figures, summary, f"reference_latency_{corner}",
                   f"clock latency {corner}, reference sink (ps)")
        for group in ("clk", "feedthrough"):
            figure_row(figures, summary, f"setup_wns_{corner}_{group}",
                       f"setup WNS {corner}, group {group} (ps)")


def figure_row(figures, summary, key, label):
    value = figures.get(key)
    if value is None:
        summary.miss(f"{key} missing from the figures")
    else:
        summary.row(label, value)


def check_electrical(figures, summary):
    for key, label in (("max_slew_violations", "max slew violations"),
                       ("max_cap_violations", "max capacitance violations")):
        value = number(figures, key, summary)
        if value is None:
            continue
        summary.row(label, f"{value:g}")
        if value != 0:
            summary.miss(f"{value:g} {label}")


def check_reset(figures, summary):
    loads = number(figures, "reset_port_loads", summary)
    if loads is not None:
        summary.row("loads on the rst_n port net", f"{loads:g}")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            key = f"reset_{kind}_wns_{corner}"
            value = figures.get(key)
            if value is None:
                summary.miss(f"{key} missing from the figures")
            elif value == "none":
                summary.miss(f"no timed {kind} path from rst_n at {corner}")
            else:
                summary.row(f"rst_n {kind} WNS {corner} (ps)", value)


def check_port_delays(ports, results, summary):
    sdc = one_file(str(results / "6_final.sdc"), summary)
    if sdc is None:
        return
    if not ports:
        summary.miss("no ports in the figures")
        return
    text = sdc.read_text()
    delayed = {
        "input": set(re.findall(r"^set_input_delay .*\[get_ports \{(.+?)\}\]", text, re.M)),
        "output": set(re.findall(r"^set_output_delay .*\[get_ports \{(.+?)\}\]", text, re.M)),
    }
    clocks = set(re.findall(r"^create_clock .*\[get_ports \{(.+?)\}\]", text, re.M))
    # The figures escape the brackets of an interface array port, the SDC does not
    bare = [name for direction, name in ports
            if name.replace("\\", "") not in clocks
            and name.replace("\\", "") not in delayed.get(direction, set())]
    summary.row("ports without a delay", str(len(bare)))
    if bare:
        summary.miss(f"{len(bare)} ports without a delay, first {bare[0]}")

    # Every port delay counts from the one reference sink of the clock tree step
    lines = re.findall(r"^set_(?:input|output)_delay .*$", text, re.M)
    references = {re.search(r"-reference_pin \[get_pins \{(.+?)\}\]", line).group(1)
                  for line in lines if "-reference_pin" in line}
    plain = sum("-reference_pin" not in line for line in lines)
    summary.row("port delays from", " ".join(sorted(references)) or "the clock pin")
    if plain or len(references) != 1:
        summary.miss(f"{plain} of {len(lines)} port delays without a reference sink, "
                     f"{len(references)} reference sinks")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    if len(sys.argv) != 2:
        sys.exit("usage: pnr_summary.py OUT")
    out = Path(sys.argv[1])
    summary = Summary()

    results = one_file(str(out / "results/asap7/*/base"), summary)
    logs = one_file(str(out / "logs/asap7/*/base"), summary)
    figures, ports = read_figures(out / "figures.txt", summary)

    check_clock(figures, summary)
    check_area(figures, summary)
    if results is not None and logs is not None:
        check_routing(figures, results, logs, summary)
        check_port_delays(ports, results, summary)
    check_timing(figures, summary)
    check_electrical(figures, summary)
    check_reset(figures, summary)

    width = max(len(name) for name, _ in summary.rows) if summary.rows else 0
    for name, value in summary.rows:
        print(f"{name:<{width}}  {value}")
    for text in summary.misses:
        print(f"MISS  {text}")
    print("layout FAIL" if summary.misses else "layout PASS")
    return 1 if summary.misses else 0


if __name__ == "__main__":
    sys.exit(main())
