#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : table and verdict of the layout checks
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def read_done(path):
    """Exit status and seconds written by a step of pnr.mk, or None."""
    if not path.is_file():
        return None
    words = path.read_text().split()
    if len(words) != 2:
        return None
    return int(words[0]), int(words[1])


def read_summary(path):
    values = {}
    if not path.is_file():
        return values
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        values[key] = value.strip()
    return values


def route_violations(log):
    """The router's last count of violations, or None if it never gave one."""
    if not log.is_file():
        return None
    counts = re.findall(r"Number of violations = (\d+)", log.read_text())
    return int(counts[-1]) if counts else None


def drc_markers(report):
    if not report.is_file():
        return None
    return sum(1 for line in report.read_text().splitlines()
               if line.startswith("violation type"))


def eq_verdict(log):
    if not log.is_file():
        return ""
    for line in log.read_text().splitlines():
        if "Verdict:" in line:
            return line.split("Verdict:", 1)[1].strip()
    return ""


def unit_row(build, unit):
    top = f"mub_{unit}"
    base = build / unit
    results = base / "flow" / "results" / "asap7" / top / "base"
    reports = base / "flow" / "reports" / "asap7" / top / "base"
    logs = base / "flow" / "logs" / "asap7" / top / "base"
    misses = []

    flow = read_done(base / "flow.done")
    summary = read_summary(reports / "layout_summary.txt")
    estimated = False
    if not summary:
        summary = read_summary(reports / "layout_estimate.txt")
        estimated = bool(summary)
    violations = route_violations(logs / "5_2_route.log")
    markers = drc_markers(reports / "5_route_drc.rpt")
    eq = read_done(base / "eq.done")

    if flow is None:
        misses.append("layout not run")
        summary = {}
    elif flow[0] != 0:
        misses.append(f"layout flow exit {flow[0]}")
    if flow is not None and not summary:
        misses.append("no layout summary")
    if estimated:
        misses.append("slack only on placement-estimated wires")
    if flow is None:
        pass
    elif violations is None:
        misses.append("no router violation count")
    elif violations != 0 or (markers or 0) != 0:
        misses.append(f"{violations} router DRC violations")
    if summary and summary.get("open_nets", "1") != "0":
        misses.append(f"{summary.get('open_nets', '?')} nets not routed")

    slacks = {}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            key = f"{check}_wns_{corner}"
            try:
                slacks[key] = float(summary[key])
            except (KeyError, ValueError):
                slacks[key] = None
                if summary:
                    misses.append(f"no {check} slack at {corner}")
                continue
            if slacks[key] < 0.0:
                misses.append(f"{check} slack {slacks[key]:.1f} ps at {corner}")

    if eq is None:
        misses.append("equivalence not run")
    elif eq[0] != 0:
        misses.append(f"equivalence exit {eq[0]}")

    return {
        "unit": top,
        "cells": summary.get("cells", "-"),
        "macros": summary.get("macros", "-"),
        "die_um": summary.get("die_um", "-"),
        "open_nets": summary.get("open_nets", "-"),
        "drc": "-" if violations is None else violations,
        "slacks": slacks,
        "estimated": estimated,
        "flow_s": "-" if flow is None else flow[1],
        "eq": "-" if eq is None else ("equal" if eq[0] == 0 else f"exit {eq[0]}"),
        "eq_s": "-" if eq is None else eq[1],
        "eq_verdict": eq_verdict(base / "eq" / "eqcheck.log"),
        "misses": misses,
    }


def gate_row(build, name, folder):
    done = read_done(build / folder / "sim.done")
    log = build / folder / "sim.log"
    text = log.read_text(errors="replace") if log.is_file() else ""
    misses = []
    if done is None:
        misses.append("not run")
    elif done[0] != 0 or "TEST PASSED" not in text or "TEST FAILED" in text:
        misses.append(f"failed (exit {done[0]})")
    return {"check": name, "seconds": "-" if done is None else done[1], "misses": misses}


def slack_text(value, estimated=False):
    if value is None:
        return "-"
    return f"{value:.1f}" + ("e" if estimated else "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--gate", action="store_true", help="include the netlist simulations")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = [unit_row(args.build, unit) for unit in args.units]
    header = ("unit", "cells", "macros", "die (um)", "open", "DRC",
              "setup WC", "hold WC", "setup BC", "hold BC", "flow s", "equivalence", "eq s")
    lines = ["%-9s %7s %6s %16s %5s %4s %9s %8s %9s %8s %7s %11s %5s" % header]
    for row in rows:
        slacks = row["slacks"]
        lines.append("%-9s %7s %6s %16s %5s %4s %9s %8s %9s %8s %7s %11s %5s" % (
            row["unit"], row["cells"], row["macros"], row["die_um"].replace(" ", ""),
            row["open_nets"], row["drc"],
            *(slack_text(slacks[key], row["estimated"])
              for key in ("setup_wns_WC", "hold_wns_WC", "setup_wns_BC", "hold_wns_BC")),
            row["flow_s"], row["eq"], row["eq_s"]))

    gates = []
    if args.gate:
        gates.append(gate_row(args.build, "top_regs on the synthesized mub_top", "gate_test"))
        gates.append(gate_row(args.build, "reset from X of the synthesized mub_top", "gate_xstart"))
        for gate in gates:
            lines.append("%-42s %s (%s s)" % (gate["check"],
                                              "; ".join(gate["misses"]) or "passed",
                                              gate["seconds"]))

    misses = [f"{row['unit']}: {miss}" for row in rows for miss in row["misses"]]
    misses += [f"{gate['check']}: {miss}" for gate in gates for miss in gate["misses"]]
    lines += [f"miss {miss}" for miss in misses]

    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.gate:
        (args.build / "pnr_summary.txt").write_text(text)
        (args.build / "pnr_summary.json").write_text(json.dumps({"units": rows, "gate": gates}, indent=1))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
