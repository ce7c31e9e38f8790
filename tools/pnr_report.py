#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : table and verdict of the layout checks
# =============================================================================

import argparse
import collections
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# fakeregfile_128x64 in um, with its signal pins on the left edge in R0
MACRO_SIZE = (8.36, 33.6)
PIN_GROUPS = {"rdata_out": "read data", "wdata_in": "write data", "raddr_in": "read address",
              "waddr_in": "write address", "wmask_in": "write mask"}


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


def def_macros_and_nets(path):
    """Placed macros (x, y, orientation) and the macro pins of each net, from a DEF."""
    text = path.read_text()
    units = int(re.search(r"UNITS DISTANCE MICRONS (\d+)", text).group(1))
    components = text[text.index("\nCOMPONENTS "):text.index("\nEND COMPONENTS")]
    macros = {}
    for match in re.finditer(r"- (\S+) (fakeregfile\S*)[^;]*?\+ (?:PLACED|FIXED) \( (-?\d+) (-?\d+) \) (\S+)",
                             components):
        name, _, x, y, orient = match.groups()
        macros[name.replace("\\", "")] = (int(x) / units, int(y) / units, orient)
    nets = text[text.index("\nNETS "):text.index("\nEND NETS")]
    net_pins = {}
    for block in re.split(r"\n\s*- ", nets)[1:]:
        name = block.split(None, 1)[0].replace("\\", "")
        pins = [(inst.replace("\\", ""), pin) for inst, pin in
                re.findall(r"\( (\S+) (\S+) \)", block.split("+ ROUTED")[0])]
        net_pins[name] = [(inst, pin) for inst, pin in pins if inst in macros]
    return macros, net_pins


def drc_breakdown(report, def_file):
    """Router violations by rule and layer, by place and, at a pin edge, by
    macro, pin group and what the wire touches."""
    text = report.read_text()
    markers = re.findall(r"violation type: (.*?)\n\s*srcs: (.*?)\n\s*bbox = \(\s*([-\d.]+),\s*([-\d.]+)\s*\) - "
                         r"\(\s*([-\d.]+),\s*([-\d.]+)\s*\) on Layer (\S+)", text)
    if len(markers) != drc_markers(report):
        raise ValueError(f"{report}: {drc_markers(report)} violations, {len(markers)} parsed")
    macros, net_pins = def_macros_and_nets(def_file)
    width, height = MACRO_SIZE
    counts = {key: collections.Counter() for key in ("rule", "place", "macro", "pins", "touch")}
    for rule, sources, x0, y0, x1, y1, layer in markers:
        x, y = (float(x0) + float(x1)) / 2, (float(y0) + float(y1)) / 2
        counts["rule"][f"{rule} on {layer}"] += 1
        place = "away from the macros"
        nearest = None
        for name, (mx, my, orient) in macros.items():
            dx = max(mx - x, 0.0, x - mx - width)
            dy = max(my - y, 0.0, y - my - height)
            if dx < 3.0 and dy < 0.5 and (nearest is None or dx < nearest[0]):
                pin_x = mx if orient in ("N", "FS") else mx + width
                nearest = (dx, name, abs(x - pin_x) < 3.0)
        if nearest is not None:
            place = "pin edge" if nearest[2] else "back edge"
        counts["place"][place] += 1
        if place != "pin edge":
            continue
        counts["macro"][nearest[1]] += 1
        nets = [word[4:].replace("\\", "") for word in sources.split() if word.startswith("net:")]
        groups = {PIN_GROUPS.get(pin.split("[")[0], "clock and enables")
                  for net in nets for _, pin in net_pins.get(net, [])}
        counts["pins"][", ".join(sorted(groups)) or "no macro pin"] += 1
        signals = [net for net in nets if net not in ("VDD", "VSS")]
        if len(signals) < len(nets):
            touch = "power strap of the macro"
        elif "inst:" in sources:
            touch = "obstruction of the macro"
        elif len(signals) > 1:
            touch = "another signal wire"
        else:
            touch = "the same wire"
        counts["touch"][touch] += 1
    return len(markers), counts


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


def slack_text(value):
    if value is None:
        return "-"
    return f"{value:.1f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--gate", action="store_true", help="include the netlist simulations")
    parser.add_argument("--drc", action="store_true", help="sort each unit's router violations")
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
            *(slack_text(slacks[key])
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

    if args.drc:
        titles = {"rule": "rule and layer", "place": "place", "macro": "pin edge, by macro",
                  "pins": "pin edge, by pin group", "touch": "pin edge, by what the wire meets"}
        for unit in args.units:
            reports = args.build / unit / "flow" / "reports" / "asap7" / f"mub_{unit}" / "base"
            results = args.build / unit / "flow" / "results" / "asap7" / f"mub_{unit}" / "base"
            report, def_file = reports / "5_route_drc.rpt", results / "6_final.def"
            if not (report.is_file() and def_file.is_file()):
                misses.append(f"mub_{unit}: no violation report or routed DEF to sort")
                continue
            total, counts = drc_breakdown(report, def_file)
            lines.append(f"violations of mub_{unit}: {total}")
            for key, title in titles.items():
                lines.append(f"  {title}")
                lines += [f"    {count:6d}  {name}" for name, count in counts[key].most_common()]

    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.gate:
        (args.build / "pnr_summary.txt").write_text(text)
        (args.build / "pnr_summary.json").write_text(json.dumps({"units": rows, "gate": gates}, indent=1))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
