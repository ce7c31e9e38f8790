#!/usr/bin/env python3
# =============================================================================
# synth_report.py : synthesis and timer summary per top
# =============================================================================
"""Summarize one synthesis run, or tabulate the unit runs (--table)."""

import json
import re
import sys
from collections import defaultdict
from pathlib import Path

FLOP_MEMORY_BITS = 4096
WORST_PATHS = 10
LATCH_CELL = re.compile(r"^D[HL]Lx\d")
FLOP_CELL = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
INSTANCE = re.compile(r"^\s*(\S+)\s+\\?(\S+)\s*\($")
INDEX = re.compile(r"\[\d+\]")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def field(text, name, path):
    match = re.search(rf"^{name}\s+(\S+)", text, re.M)
    if not match:
        raise ReportError(f"{path}: no '{name}' line")
    return match.group(1)


# -----------------------------------------------------------------------------
# Worst setup paths
# -----------------------------------------------------------------------------
def setup_paths(text):
    paths = []
    for block in re.split(r"\n(?=Endpoint )", text):
        head = re.match(r"Endpoint (\S+), slack (\S+)", block)
        if not head:
            continue
        start = re.search(r"^Startpoint ([^,\s]+)", block, re.M)
        if not start:
            raise ReportError(f"path to {head.group(1)} has no start point")
        depth = len(re.findall(r"^\s+\S+\s+\S+\s+[v^].*->.*\(", block, re.M))
        paths.append({
            "end": head.group(1),
            "start": start.group(1),
            "slack": float(head.group(2)),
            "depth": depth,
        })
    return paths


def layout_slack(text):
    met = re.search(r"met with (\S+) ps to spare", text)
    if met:
        return float(met.group(1))
    reached = re.search(r"period comes to (\S+) ps under a clock of (\S+) ps", text)
    if reached:
        return float(reached.group(2)) - float(reached.group(1))
    missed = re.search(r"missed by (\S+) ps", text)
    if missed:
        return -float(missed.group(1))
    raise ReportError(f"slack not understood in: {text}")


def worst_by_module(paths):
    """Worst path into each module (two levels of instance), worst first."""
    worst = {}
    for path in paths:
        module = ".".join(path["end"].split(".")[:-1][:2]) or "top"
        if module not in worst or path["slack"] < worst[module]["slack"]:
            worst[module] = path
    ranked = sorted(worst.values(), key=lambda p: p["slack"])
    failing = [p for p in ranked if p["slack"] < 0]
    return (failing or ranked)[:WORST_PATHS]


# -----------------------------------------------------------------------------
# Latches and flop arrays in the netlist
# -----------------------------------------------------------------------------
def netlist_storage(text):
    latches = []
    groups = defaultdict(int)
    for line in text.splitlines():
        match = INSTANCE.match(line)
        if not match:
            continue
        cell, name = match.groups()
        if LATCH_CELL.match(cell):
            latches.append(name)
        elif FLOP_CELL.match(cell):
            path, _, leaf = name.split("$")[0].rpartition(".")
            groups[f"{path}.{INDEX.sub('', leaf)}" if path else INDEX.sub("", leaf)] += 1
    large = {name: bits for name, bits in groups.items() if bits > FLOP_MEMORY_BITS}
    return latches, large


# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
def summarize(top, folder):
    folder = Path(folder)
    results_path = folder / f"{top}.results.rpt"
    results = read(results_path)
    log = read(folder / f"{top}.log")
    slack_path = folder / f"{top}.slack.rpt"
    slack = read(slack_path)
    sta_path = folder / f"{top}.sta_summary"
    sta = read(sta_path)
    paths = setup_paths(read(folder / f"{top}.setup.rpt"))
    internal = setup_paths(read(folder / f"{top}.setup_internal.rpt"))
    latches, large = netlist_storage(read(folder / f"{top}.v"))

    # Any constraint that was not applied, or any other warning of the timer,
    # stops the summary, because the slacks would then mislead
    dropped = re.findall(r"\[SDC-\d+\].*", log)
    timer_log = read(folder / f"{top}.sta.log")
    dropped += [line for line in re.findall(r"\[(?:WARNING|ERROR) [^\]]+\].*", timer_log)
                if "LPN-0068" not in line]
    if dropped:
        raise ReportError(f"{top}: constraint or timer warnings: {dropped[:3]}")

    sta_match = re.search(
        r"setup WNS (\S+) ps TNS (\S+) ps hold WNS (\S+) ps TNS (\S+) ps", sta)
    if not sta_match:
        raise ReportError(f"{sta_path}: no slack line")
    estimate = re.search(r"\[FLOW-040\] (.*)", log)
    if not estimate:
        raise ReportError(f"{top}: the log has no layout estimate (FLOW-040)")
    estimate_slack = layout_slack(estimate.group(1))
    speed = re.search(r"\[FLOW-041\].*some (\S+) ps to spare", log)
    out_of_reach = re.search(r"\[FLOW-042\] (.*)", log)

    summary = {
        "top": top,
        "cells": int(field(results, "cells", results_path)),
        "registers": int(field(results, "registers", results_path)),
        "area": float(field(results, "area", results_path)),
        "setup_wns": float(field(slack, "worst slack", slack_path)),
        "setup_tns": float(field(slack, "total negative slack", slack_path)),
        "timer_setup_wns": float(sta_match.group(1)),
        "timer_setup_tns": float(sta_match.group(2)),
        "hold_wns": float(sta_match.group(3)),
        "hold_tns": float(sta_match.group(4)),
        "estimate": estimate.group(1),
        "estimate_slack": estimate_slack,
        "speed_spare": float(speed.group(1)) if speed else None,
        "out_of_reach": out_of_reach.group(1) if out_of_reach else "",
        "latch_warnings": re.findall(r"\[SV-22[67]\].*", log),
        "loop_warnings": re.findall(r"\[WIR-003\].*", log),
        "undriven_warnings": re.findall(r"\[WIR-001\].*", log),
        "latch_cells": latches,
        "flop_memories": large,
        "worst_paths": worst_by_module(paths),
        "worst_internal_paths": worst_by_module(internal),
    }
    if not paths or summary["setup_wns"] > 1e29 or summary["hold_wns"] > 1e29:
        raise ReportError(f"{top}: no timed path")

    lines = [
        f"{top}: cells {summary['cells']}, registers {summary['registers']}, "
        f"area {summary['area']:.1f} um2",
        f"{top}: setup WNS {summary['setup_wns']:.1f} ps TNS {summary['setup_tns']:.1f} ps "
        f"(synthesis timing, slow corner)",
        f"{top}: setup WNS {summary['timer_setup_wns']:.1f} ps, "
        f"hold WNS {summary['hold_wns']:.1f} ps TNS {summary['hold_tns']:.1f} ps "
        f"(timer, slow corner, ideal clock, no wires)",
        f"{top}: layout estimate slack {estimate_slack:.1f} ps",
        f"{top}: latches {len(latches) + len(summary['latch_warnings'])}, "
        f"loops {len(summary['loop_warnings'])}, "
        f"undriven {len(summary['undriven_warnings'])}, "
        f"flop arrays over {FLOP_MEMORY_BITS} bits {len(large)}",
    ]
    if summary["out_of_reach"]:
        lines.append(f"{top}: clock out of reach (FLOW-042)")
    for name, bits in sorted(large.items()):
        lines.append(f"  flop array {name}: {bits} bits")
    for warning in summary["latch_warnings"] + summary["loop_warnings"]:
        lines.append(f"  {warning}")
    for title, key in (("all paths", "worst_paths"),
                       ("register to register", "worst_internal_paths")):
        lines.append(f"worst setup path into each module, {title}")
        lines.append(f"{'slack':>9}  {'depth':>5}  start -> end")
        for path in summary[key]:
            lines.append(f"{path['slack']:9.1f}  {path['depth']:5d}  "
                         f"{path['start']} -> {path['end']}")

    text = "\n".join(lines) + "\n"
    (folder / f"{top}.summary.txt").write_text(text)
    (folder / f"{top}.summary.json").write_text(json.dumps(summary, indent=1))
    print(text, end="")

    clean = (estimate_slack >= 0 and summary["setup_wns"] >= 0
             and summary["timer_setup_wns"] >= 0 and not latches and not large
             and not summary["latch_warnings"] and not summary["loop_warnings"])
    return 0 if clean else 1


# -----------------------------------------------------------------------------
# Unit table
# -----------------------------------------------------------------------------
def table(folder, units):
    print(f"{'unit':<6} {'cells':>8} {'area um2':>10} {'WNS ps':>8} {'TNS ps':>9} "
          f"{'timer WNS':>9} {'hold WNS':>8} {'estimate':>8}")
    for unit in units:
        path = Path(folder) / unit / f"mub_{unit}.summary.json"
        if not path.is_file():
            print(f"{unit:<6} no result")
            continue
        s = json.loads(path.read_text())
        print(f"{unit:<6} {s['cells']:>8} {s['area']:>10.1f} {s['setup_wns']:>8.1f} "
              f"{s['setup_tns']:>9.1f} {s['timer_setup_wns']:>9.1f} {s['hold_wns']:>8.1f} "
              f"{s['estimate_slack']:>8.1f}")
    return 0


def main(argv):
    try:
        if argv[:1] == ["--table"]:
            return table(argv[1], argv[2:])
        if len(argv) != 2:
            raise ReportError("usage: synth_report.py TOP FOLDER | --table FOLDER UNIT..")
        return summarize(argv[0], argv[1])
    except (ReportError, ValueError) as error:
        print(f"synth_report.py: {error}", file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
