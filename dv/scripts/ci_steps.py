#!/usr/bin/env python3
# ==============================================================================
# ci_steps.py : run the CI steps side by side and summarize them
# ==============================================================================
"""step    runs one make target with its output in a log, and records its exit
        code, wall time and processor time (user and system, children
        included).
summary prints the logs in step order, then a table of the steps and the
        counts of tests, mutants, proofs and cover points, and fails when a
        step failed.
durations merges the run records of a build folder into the durations table.
"""

import argparse
import fcntl
import json
import os
import re
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import pool  # noqa: E402

SUMMARY_LINE = re.compile(r"^(\d+) passed, (\d+) failed$")


# ------------------------------------------------------------------------------
# One step
# ------------------------------------------------------------------------------
def cmd_step(args):
    folder = Path(args.dir)
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / f"{args.name}.log"
    start = time.time()
    with log.open("w") as out:
        proc = subprocess.Popen(args.argv, stdout=out, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(proc.pid, 0)
    code = os.waitstatus_to_exitcode(status)
    wall = time.time() - start
    cpu = usage.ru_utime + usage.ru_stime
    (folder / f"{args.name}.status").write_text(json.dumps(
        {"exit": code, "wall": round(wall, 1), "cpu": round(cpu, 1)}) + "\n")
    with open(folder / "print.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        print(f"ci: {args.name} {'passed' if code == 0 else 'FAILED'} after {wall:.0f} s "
              f"({cpu:.0f} processor seconds)", flush=True)
    return 0


# ------------------------------------------------------------------------------
# Counts read from the step logs
# ------------------------------------------------------------------------------
def last_match(pattern, text):
    found = re.findall(pattern, text, re.M)
    return found[-1] if found else None


def counts(folder, steps):
    text = {s: (folder / f"{s}.log").read_text(errors="replace")
            if (folder / f"{s}.log").is_file() else "" for s in steps}
    lines = []
    if "test-model" in steps:
        found = last_match(r"^=*\s*(\d+ passed.*?)\s*=*$", text["test-model"])
        lines.append(f"model tests (pytest)   {found or 'no summary line'}")
    if "test-sim" in steps:
        found = last_match(r"^(\d+) passed, (\d+) failed$", text["test-sim"])
        known = last_match(r"^(\d+) known issues failed as listed$", text["test-sim"])
        unexpected = last_match(r"^(\d+) known issues passed unexpectedly$",
                                text["test-sim"])
        lines.append("simulation tests       " + (
            f"{found[0]} passed, {found[1]} failed" if found else "no summary line")
            + (f", {known} known issues" if known else "")
            + (f", {unexpected} known issues passed (counted as failed)" if unexpected else ""))
    if "mutants" in steps:
        status = re.findall(r"^(KILLED|EQUIVALENT|SURVIVED|TIMEOUT|ERROR|NOBUILD|GONE)\s+M\d+",
                            text["mutants"], re.M)
        tally = {s: status.count(s) for s in sorted(set(status))}
        lines.append(f"mutants                {len(status)} run: " + (", ".join(
            f"{n} {s.lower()}" for s, n in tally.items()) or "none"))
    if "formal" in steps:
        proofs = re.findall(r"^formal ([\w-]+): (\w+)(,.*| \(known issue.*)?$",
                            text["formal"], re.M)
        passed = sum(1 for _, s, rest in proofs if s == "PASS" and not rest)
        known = sum(1 for _, _, rest in proofs if rest.startswith(" (known issue"))
        unexpected = sum(1 for _, s, rest in proofs if s == "PASS" and rest)
        sva = last_match(r"^(\d+) passed, (\d+) failed$", text["formal"])
        lines.append(f"proofs                 {passed} of {len(proofs)} passed"
                     + (f", {known} known issues" if known else "")
                     + (f", {unexpected} known issues passed" if unexpected else "")
                     + "; SVA reruns "
                     + (f"{sva[0]} passed, {sva[1]} failed" if sva else "no summary line"))
    if "coverage" in steps:
        points = re.findall(r"^  (\S+)\s+(\d+)  (hit|MISSED)", text["coverage"], re.M)
        hit = sum(1 for p in points if p[2] == "hit")
        total = last_match(r"^total\s+(\d+/\d+)\s+([\d.]+)\s+(\d+/\d+)\s+([\d.]+)$",
                           text["coverage"])
        lines.append(f"cover points           {hit} of {len(points)} hit")
        lines.append("line and branch        " + (
            f"lines {total[0]} ({total[1]}%), branches {total[2]} ({total[3]}%)"
            if total else "no total line"))
    return lines


def cmd_summary(args):
    folder = Path(args.dir)
    failed = []
    rows = []
    for step in args.steps:
        log = folder / f"{step}.log"
        status_file = folder / f"{step}.status"
        print(f"\n==== {step} " + "=" * max(0, 73 - len(step)))
        print(log.read_text(errors="replace").rstrip("\n") if log.is_file()
              else f"{log} is missing")
        if status_file.is_file():
            status = json.loads(status_file.read_text())
        else:
            status = {"exit": None, "wall": 0.0, "cpu": 0.0}
        if status["exit"] != 0:
            failed.append(step)
        rows.append((step, status))

    print("\n==== summary " + "=" * 66)
    print(f"{'step':12s} {'result':>7s} {'wall s':>8s} {'processor s':>12s}")
    for step, status in rows:
        result = "PASS" if status["exit"] == 0 else ("MISSING" if status["exit"] is None
                                                      else "FAIL")
        print(f"{step:12s} {result:>7s} {status['wall']:8.0f} {status['cpu']:12.0f}")
    total_cpu = sum(s["cpu"] for _, s in rows)
    print(f"{'total':12s} {'':>7s} {'':>8s} {total_cpu:12.0f}")
    print()
    for line in counts(folder, args.steps):
        print(line)
    print()
    print("CI: " + ("PASS" if not failed else "FAIL in " + " ".join(failed)))
    return 1 if failed else 0


# ------------------------------------------------------------------------------
# Durations table
# ------------------------------------------------------------------------------
def cmd_durations(args):
    table = pool.read_durations(args.out)
    fresh = {}
    for record in args.records:
        path = Path(record)
        if not path.is_file():
            continue
        for raw in path.read_text().splitlines():
            fields = raw.split("\t")
            if len(fields) < 5 or fields[0] == "mutant" or fields[4] == "FAIL":
                continue
            fresh[(fields[0], fields[1])] = float(fields[2])
    if not fresh:
        print("durations: no run records found")
        return 1
    # A row keeps only the run that killed it last
    killed = {name.split(":")[0] for kind, name in fresh if kind == "kill"}
    table = {key: value for key, value in table.items()
             if not (key[0] == "kill" and key[1].split(":")[0] in killed)}
    table.update(fresh)
    lines = ["# Processor seconds of each run, the longest started first. Written by",
             "# make durations (dv/scripts/ci_steps.py) from the records of the last runs."]
    lines += [f"{kind}\t{name}\t{value:.1f}" for (kind, name), value in sorted(table.items())]
    Path(args.out).write_text("\n".join(lines) + "\n")
    print(f"durations: {len(fresh)} records merged, {len(table)} in {args.out}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    step = sub.add_parser("step")
    step.add_argument("--dir", required=True)
    step.add_argument("name")
    step.add_argument("argv", nargs=argparse.REMAINDER)
    summary = sub.add_parser("summary")
    summary.add_argument("--dir", required=True)
    summary.add_argument("steps", nargs="+")
    durations = sub.add_parser("durations")
    durations.add_argument("--out", default=str(pool.DURATIONS))
    durations.add_argument("records", nargs="+")
    args = parser.parse_args()
    if args.command == "step":
        args.argv = args.argv[1:] if args.argv[:1] == ["--"] else args.argv
        return cmd_step(args)
    return {"summary": cmd_summary, "durations": cmd_durations}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
