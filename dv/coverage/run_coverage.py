#!/usr/bin/env python3
# ==============================================================================
# run_coverage.py : line, branch and cover-point coverage of the tests
# ==============================================================================
"""Only passing runs add data. A run that fails adds none, even when its
entry carries a known issue. A run listed as a known issue, by its test entry
or by dv/coverage/known_issues.txt, must fail exactly as listed, as in the
test runner."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
import known_issues  # noqa: E402
import pool  # noqa: E402
from run_tests import expected_seconds, judge  # noqa: E402

DEFAULT_LISTS = ["unit_acq", "unit_aoa", "unit_cir", "unit_fe", "unit_fp", "unit_host",
                 "unit_rake", "unit_rx", "unit_sts", "unit_tx", "top", "integ"]
DEFAULT_FLAGS = ("--binary --timing --assert --coverage-line --coverage-user "
                 "--timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --x-initial unique -O2 "
                 "-MAKEFLAGS OPT_FAST=-O1")
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
WAIVERS = ROOT / "rtl" / "lint_waivers.vlt"
COVER_LINE = re.compile(r"^cover (\S+) (\d+)\s*$")
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
BUILD_SECONDS = 300.0
KNOWN_FILE = ROOT / "dv" / "coverage" / "known_issues.txt"

# Failure reports of the testbench and of Verilator ($error, $fatal and failed
# assertions)
ERROR_LINES = known_issues.TB_ERROR_LINE + r"|^(\[\d+\] )?%(Error|Fatal)"


# ------------------------------------------------------------------------------
# Test lists
# ------------------------------------------------------------------------------
def load_tests(names):
    tests = []
    for name in names:
        path = ROOT / "dv" / "tests" / f"{name}.yaml"
        if not path.is_file():
            raise SystemExit(f"coverage: test list {path} is missing")
        for entry in yaml.safe_load(path.read_text()) or []:
            entry.setdefault("group", name)
            tests.append(entry)
    return tests


def expand(text, build):
    return text.replace("{build}", str(build)).replace("{root}", str(ROOT))


def cover_list(test):
    for arg in test.get("plusargs", []):
        if str(arg).startswith("+cover="):
            return [c for c in str(arg)[len("+cover="):].split(",") if c]
    return []


def bench_key(test):
    return test["top"]


# ------------------------------------------------------------------------------
# Build and run
# ------------------------------------------------------------------------------
def build_bench(key, filelist, top, build_root, flags, make_jobs):
    obj = build_root / "obj" / key
    obj.mkdir(parents=True, exist_ok=True)
    log = build_root / "obj" / f"{key}.log"

    # Paths relative to the root keep the command identical between runs, so
    # Verilator skips a bench whose sources did not change.
    cmd = shlex.split(os.environ.get("VERILATOR", "verilator")) + shlex.split(flags)
    cmd += [os.path.relpath(WAIVERS, ROOT), "-F", filelist, "--top-module", top,
            "-Mdir", os.path.relpath(obj, ROOT), "-j", str(make_jobs), "-o", f"V{key}"]
    start = time.time()
    with log.open("w") as out:
        out.write("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n")
        out.flush()
        code, cpu, _ = pool.run_timed(cmd, ROOT, out)
    binary = obj / f"V{key}"
    if code != 0 or not binary.is_file():
        return key, None, f"build exit {code} (see {log})", time.time() - start, cpu
    return key, binary, "", time.time() - start, cpu


def run_one(test, seed, binary, build_root, pre_cache=None):
    name = f"{test['name']}_s{seed}"
    run = build_root / "runs" / name
    run.mkdir(parents=True, exist_ok=True)
    data = run / "coverage.dat"
    if data.exists():
        data.unlink()
    log = run / "run.log"
    start = time.time()
    cpu = 0.0

    def result(status, why):
        (run / "result.txt").write_text(f"{status} {why}".rstrip() + "\n")
        return name, status, why, time.time() - start, cpu

    outcome = run / "result.txt"
    if outcome.exists():
        outcome.unlink()
    with log.open("w") as out:
        code, cpu = pool.run_pre(test.get("pre", []), run, ROOT, out, pre_cache, expand)
        if code:
            return result("FAIL", f"pre-step exit {code}")
        cmd = [str(binary)] + [expand(str(p), run) for p in test.get("plusargs", [])]
        cmd += [f"+seed={seed}", f"+verilator+seed+{seed}"]
        if test.get("randinit"):
            # Verilator draws the start state of every variable, testbench included
            cmd += ["+verilator+rand+reset+2"]
        out.write("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n")
        out.flush()
        code, used, expired = pool.run_timed(cmd, run, out, timeout=test.get("timeout", 900))
        cpu += used
    if expired:
        return result("FAIL", "wall-clock time-out")
    text = log.read_text(errors="replace")
    if code != 0:
        return result("FAIL", f"exit {code}")
    if "TEST PASSED" not in text:
        return result("FAIL", "no TEST PASSED line")
    if "TEST FAILED" in text:
        return result("FAIL", "TEST FAILED line")
    if not data.is_file():
        return result("FAIL", "no coverage data written")
    return result("PASS", "")


# ------------------------------------------------------------------------------
# Coverage data
# ------------------------------------------------------------------------------
def parse_spans(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    """Coverage points of rtl/ (macro models left out), merged over instances."""
    points = {}
    with open(path, errors="replace") as data:
        for raw in data:
            if not raw.startswith("C '"):
                continue
            body, _, count = raw.rstrip("\n").rpartition("' ")
            fields = {}
            for item in body[3:].split("\x01"):
                key, sep, value = item.partition("\x02")
                if sep:
                    fields[key] = value
            kind = fields.get("t", "")
            if kind not in ("line", "branch"):
                continue
            source = Path(os.path.normpath(ROOT / fields["f"]))
            try:
                rel = source.relative_to(ROOT).as_posix()
            except ValueError:
                continue
            if not rel.startswith("rtl/") or rel.startswith("rtl/macros/"):
                continue
            line = int(fields.get("l", "0"))
            what = fields.get("o", "")
            key = (rel, line, fields.get("n", ""), what)
            spans = parse_spans(fields.get("S", str(line))) or {line}
            hits = int(count)
            if key in points:
                points[key]["hits"] += hits
                points[key]["lines"] |= spans
            else:
                points[key] = {"hits": hits, "lines": spans,
                               "branch": what in BRANCH_KINDS}
    return points


def load_exclusions(path):
    """Entries are rtl/FILE:LINE, rtl/FILE:FIRST-LAST or rtl/FILE:/TEXT/[+N],
    then the reason. TEXT must occur on exactly one line of the file, which
    starts a range of N more lines, so that an entry follows its lines when
    the lines above them change."""
    rules = []
    if not path.is_file():
        raise SystemExit(f"coverage: exclusion list {path} is missing")
    pattern = re.compile(r"^(rtl/[^\s:]+):(?:(\d+)(?:-(\d+))?|/(.+?)/(?:\+(\d+))?)\s+(\S.*)$")
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        match = pattern.match(text)
        if not match:
            raise SystemExit(f"coverage: {path.name}:{number}: expected "
                             f"'rtl/FILE:LINE[-LINE] reason' or 'rtl/FILE:/TEXT/[+N] reason'")
        source = ROOT / match.group(1)
        if not source.is_file():
            raise SystemExit(f"coverage: {path.name}:{number}: no file {match.group(1)}")
        if match.group(4):
            found = [n for n, line in enumerate(source.read_text(errors="replace").splitlines(), 1)
                     if match.group(4) in line]
            if len(found) != 1:
                raise SystemExit(f"coverage: {path.name}:{number}: '{match.group(4)}' is on "
                                 f"{len(found)} lines of {match.group(1)}, not one")
            low = found[0]
            high = low + int(match.group(5) or 0)
        else:
            low = int(match.group(2))
            high = int(match.group(3) or low)
        rules.append({"file": match.group(1), "low": low, "high": high,
                      "reason": match.group(6), "entry": number, "used": 0,
                      "hit": 0})
    return rules


def excluded(rules, rel, lines):
    for rule in rules:
        if rule["file"] == rel and all(rule["low"] <= n <= rule["high"] for n in lines):
            return rule
    return None


def tally(points, rules):
    per_file = defaultdict(lambda: {"lines": {}, "br_total": 0, "br_hit": 0,
                                    "missed_lines": set(), "missed_branches": []})
    for (rel, line, _column, what), point in points.items():
        rule = excluded(rules, rel, point["lines"])
        if rule:
            rule["used"] += 1
            rule["hit"] += 1 if point["hits"] else 0
            continue
        entry = per_file[rel]
        for number in point["lines"]:
            entry["lines"][number] = entry["lines"].get(number, 0) + point["hits"]
        if point["branch"]:
            entry["br_total"] += 1
            if point["hits"]:
                entry["br_hit"] += 1
            else:
                entry["missed_branches"].append(f"{line}:{what}")
    for entry in per_file.values():
        entry["ln_total"] = len(entry["lines"])
        entry["ln_hit"] = sum(1 for c in entry["lines"].values() if c)
        entry["missed_lines"] = sorted(n for n, c in entry["lines"].items() if not c)
    return per_file


def earlier_result(run):
    outcome = run / "result.txt"
    if not (run / "run.log").is_file() or not outcome.is_file():
        return "FAIL", "not run"
    status, _, why = outcome.read_text().strip().partition(" ")
    if status == "PASS" and not (run / "coverage.dat").is_file():
        return "FAIL", "no coverage data written"
    return (status, why) if status in ("PASS", "FAIL") else ("FAIL", "unreadable result")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(rel):
    parts = rel.split("/")
    return parts[1] if len(parts) > 2 else "top"


def ranges(numbers):
    out = []
    for number in numbers:
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in out)


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", nargs="*", default=DEFAULT_LISTS)
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--seeds", choices=["first", "all"], default="first")
    parser.add_argument("--flags", default=os.environ.get("COV_VFLAGS", DEFAULT_FLAGS))
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--only", nargs="*", default=None,
                        help="run these entries or lists again and keep the data of the others")
    parser.add_argument("--report-only", action="store_true",
                        help="judge the data of an earlier run again")
    parser.add_argument("--pre-cache", default=None,
                        help="folder where runs with the same pre-steps share their files")
    parser.add_argument("--durations", default=str(pool.DURATIONS),
                        help="recorded run times that set the order")
    args = parser.parse_args()

    build_root = Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    rules = load_exclusions(EXCLUSIONS)
    tests = load_tests(args.lists)
    # With "first", an entry with a known issue still runs all its seeds, so
    # that a seed which passes can add its data and cover points
    runs = [(t, s) for t in tests
            for s in (t.get("seeds", [1])
                      if args.seeds == "all" or t.get("known_issue")
                      else t.get("seeds", [1])[:1])]
    failures = []
    results = {}

    def verdict(name, status, why):
        label, said = judge(status, why, build_root / "runs" / name / "run.log",
                            known.get(name), ERROR_LINES)
        return ("FAIL", said) if label == "UNEXPECTED" else (label, said)

    # Known issues of the test lists, replaced run by run by those of the
    # coverage simulator, whose random draws differ
    known = {}
    every = load_tests(sorted(p.stem for p in (ROOT / "dv" / "tests").glob("*.yaml")))
    names = {f"{t['name']}_s{s}" for t in every for s in t.get("seeds", [1])}
    try:
        for test in tests:
            for seed, expectation in known_issues.from_entry(test).items():
                known[f"{test['name']}_s{seed}"] = expectation
        own = known_issues.read_list(KNOWN_FILE)
    except ValueError as error:
        raise SystemExit(f"coverage: {error}")
    for name in sorted(set(own) - names):
        failures.append(f"{KNOWN_FILE.name} lists {name}, which is no run of dv/tests")
    known.update(own)

    # Every bench is built with two job slots, and its runs start as soon as
    # it is built
    if args.only:
        runs_now = [(t, s) for t, s in runs
                    if t["name"] in args.only or t["group"] in args.only]
    else:
        runs_now = [] if args.report_only else runs
    if runs_now:
        head = subprocess.run(["git", "log", "-1", "--format=%h %cd", "--date=iso"], cwd=ROOT,
                              stdout=subprocess.PIPE, stderr=subprocess.DEVNULL, text=True)
        dirty = subprocess.run(["git", "status", "--short", "--", "rtl"], cwd=ROOT,
                               stdout=subprocess.PIPE, stderr=subprocess.DEVNULL, text=True)
        changed = [line.split()[-1] for line in dirty.stdout.splitlines() if line.strip()]
        (build_root / "rtl_state.txt").write_text(
            f"RTL at commit {head.stdout.strip() or 'unknown'} "
            f"({time.strftime('%Y-%m-%d %H:%M UTC', time.gmtime())}), "
            f"{len(changed)} files under rtl/ changed since: {' '.join(changed) or 'none'}\n")
        benches = {}
        for test, _ in runs_now:
            benches.setdefault(bench_key(test), (test["filelist"], test["top"]))
        # A run not yet recorded in coverage takes its time in the simulator
        durations = pool.read_durations(args.durations)
        for (kind, name), value in list(durations.items()):
            if kind == "test":
                durations.setdefault(("cover", name), value)
        expected = expected_seconds(durations, "cover", runs_now)
        record = pool.Record(build_root / "durations.tsv")
        scheduler = pool.Scheduler(pool.Slots(args.jobs))
        build_slots = max(1, min(2, args.jobs))
        lock = threading.Lock()
        pool.install_stop_handlers()

        def run_job(test, seed, binary):
            try:
                name, status, why, secs, cpu = run_one(test, seed, binary, build_root,
                                                       args.pre_cache)
            except Exception as error:  # a run that cannot start fails
                name, status, why, secs, cpu = (f"{test['name']}_s{seed}", "FAIL",
                                                f"runner error: {error}", 0.0, 0.0)
            record.add("cover", name, cpu, secs, status)
            label, said = verdict(name, status, why)
            with lock:
                results[name] = (status, why)
                print(f"{label:5s} {name:48s} {secs:7.1f}s  {said}", flush=True)

        def build_job(key, flist, top):
            try:
                key, binary, why, secs, cpu = build_bench(key, flist, top, build_root,
                                                          args.flags, build_slots)
            except Exception as error:  # reported as a failed build
                binary, why, secs, cpu = None, f"runner error: {error}", 0.0, 0.0
            record.add("build", key, cpu, secs, "PASS" if binary else "FAIL")
            mine = [(t, s) for t, s in runs_now if bench_key(t) == key]
            with lock:
                if binary is None:
                    print(f"BUILD FAIL {key:39s} {secs:7.1f}s  {why}", flush=True)
                    for test, seed in mine:
                        results[f"{test['name']}_s{seed}"] = ("FAIL", "bench did not build")
                    return
                print(f"BUILT {key:44s} {secs:7.1f}s", flush=True)
            for test, seed in mine:
                scheduler.submit(expected[f"{test['name']}_s{seed}"], run_job, test, seed,
                                 binary)

        # A bench's build comes before its runs, so it starts by the length of
        # the build and of its longest run together
        for key, (flist, top) in benches.items():
            longest = max(expected[f"{t['name']}_s{s}"] for t, s in runs_now
                          if bench_key(t) == key)
            scheduler.submit(durations.get(("build", key), BUILD_SECONDS) + longest,
                             build_job, key, flist, top, weight=build_slots)
        scheduler.run()
    for test, seed in runs:
        name = f"{test['name']}_s{seed}"
        if name not in results:
            results[name] = earlier_result(build_root / "runs" / name)

    verdicts = {name: verdict(name, *result) for name, result in results.items()}
    for name, (label, said) in sorted(verdicts.items()):
        if label == "FAIL":
            failures.append(f"run {name}: {said}")

    # Merge the data of passing runs
    passed = [n for n, (s, _) in sorted(results.items()) if s == "PASS"]
    data_files = [str(build_root / "runs" / n / "coverage.dat") for n in passed]
    merged = build_root / "merged.dat"
    if not data_files:
        failures.append("no passing run wrote coverage data")
    else:
        cmd = shlex.split(os.environ.get("VERILATOR_COVERAGE", "verilator_coverage"))
        result = subprocess.run(cmd + ["--write", str(merged)] + data_files,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0 or not merged.is_file():
            failures.append(f"merge failed: {result.stdout.strip()[-400:]}")

    # Line and branch figures per file and per unit
    report = []
    per_file = tally(read_points(merged), rules) if merged.is_file() else {}
    if merged.is_file() and not per_file:
        failures.append("merged data holds no point of rtl/")
    units = defaultdict(lambda: [0, 0, 0, 0])
    header = f"{'file':44s} {'lines':>13s} {'line %':>7s} {'branches':>11s} {'branch %':>8s}"
    report += ["Line and branch coverage of rtl/ after exclusions", "", header]
    for rel in sorted(per_file):
        entry = per_file[rel]
        figures = units[unit_of(rel)]
        figures[0] += entry["ln_hit"]
        figures[1] += entry["ln_total"]
        figures[2] += entry["br_hit"]
        figures[3] += entry["br_total"]
        report.append(f"{rel:44s} {entry['ln_hit']:6d}/{entry['ln_total']:<6d} "
                      f"{percent(entry['ln_hit'], entry['ln_total']):7.1f} "
                      f"{entry['br_hit']:5d}/{entry['br_total']:<5d} "
                      f"{percent(entry['br_hit'], entry['br_total']):8.1f}")
    report += ["", f"{'unit':10s} {'lines':>13s} {'line %':>7s} {'branches':>11s} {'branch %':>8s}"]
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        total = [a + b for a, b in zip(total, figures)]
        report.append(f"{unit:10s} {figures[0]:6d}/{figures[1]:<6d} "
                      f"{percent(figures[0], figures[1]):7.1f} "
                      f"{figures[2]:5d}/{figures[3]:<5d} {percent(figures[2], figures[3]):8.1f}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    report.append(f"{'total':10s} {total[0]:6d}/{total[1]:<6d} {line_pct:7.1f} "
                  f"{total[2]:5d}/{total[3]:<5d} {branch_pct:8.1f}")
    raw = [0, 0, 0, 0]
    for entry in (tally(read_points(merged), []) if merged.is_file() else {}).values():
        raw = [a + b for a, b in zip(raw, [entry["ln_hit"], entry["ln_total"],
                                           entry["br_hit"], entry["br_total"]])]
    report.append(f"{'no excl.':10s} {raw[0]:6d}/{raw[1]:<6d} {percent(raw[0], raw[1]):7.1f} "
                  f"{raw[2]:5d}/{raw[3]:<5d} {percent(raw[2], raw[3]):8.1f}")

    # A module with procedural code but no point was built by no bench. One
    # of wiring alone carries no point and is only listed.
    unseen, wiring = [], []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        rel = path.relative_to(ROOT).as_posix()
        text = path.read_text(errors="replace")
        if rel.startswith("rtl/macros/") or rel in per_file:
            continue
        if not re.search(r"^\s*module\s", text, re.M):
            continue
        if re.search(r"\b(always|always_ff|always_comb|initial|function|task)\b", text):
            unseen.append(rel)
        else:
            wiring.append(rel)
    if per_file:
        report += ["", "Modules of wiring alone (no point): " + (" ".join(wiring) or "none"),
                   "Modules built by no bench: " + (" ".join(unseen) or "none")]
        if unseen:
            failures.append(f"{len(unseen)} modules under rtl/ were built by no bench")
    if per_file and line_pct < args.goal:
        failures.append(f"line coverage {line_pct:.1f}% is under {args.goal:.0f}%")
    if per_file and branch_pct < args.goal:
        failures.append(f"branch coverage {branch_pct:.1f}% is under {args.goal:.0f}%")

    # Exclusions
    report += ["", "Exclusions"]
    for rule in rules:
        report.append(f"  {rule['file']}:{rule['low']}-{rule['high']}  points {rule['used']}, "
                      f"hit {rule['hit']}  ({rule['reason']})")
        if merged.is_file() and per_file and not rule["used"]:
            failures.append(f"exclusion on line {rule['entry']} matches no point")

    # Cover points of the system testbench
    listed = defaultdict(list)
    for test, seed in runs:
        for point in cover_list(test):
            listed[point].append(f"{test['name']}_s{seed}")
    hits = defaultdict(int)
    for name in passed:
        log = build_root / "runs" / name / "run.log"
        for raw in log.read_text(errors="replace").splitlines():
            match = COVER_LINE.match(raw.strip())
            if match:
                hits[match.group(1)] += int(match.group(2))
    # A point listed only by runs that fail as known issues is reported as
    # missed with that reason, because the failing test is already listed
    report += ["", "Cover points listed by the tests (counts from passing runs)"]
    known_misses = []
    for point in sorted(set(listed) | set(hits)):
        state = "hit" if hits.get(point) else "MISSED"
        only_known = point in listed and all(
            verdicts.get(name, ("FAIL", ""))[0] == "KNOWN" for name in listed[point])
        if not hits.get(point) and only_known:
            state = "MISSED, listed only by known-issue runs"
        report.append(f"  {point:36s} {hits.get(point, 0):6d}  {state}"
                      f"{'' if point in listed else '  (not listed)'}")
        if point in listed and not hits.get(point):
            message = f"cover point {point} not hit (listed by {', '.join(listed[point])})"
            if only_known:
                known_misses.append(message)
            else:
                failures.append(message)

    # Missed lines and branches
    report += ["", "Lines and branches not hit"]
    for rel in sorted(per_file):
        entry = per_file[rel]
        if entry["missed_lines"]:
            report.append(f"  {rel} lines {ranges(entry['missed_lines'])}")
        if entry["missed_branches"]:
            report.append(f"  {rel} branches {' '.join(entry['missed_branches'])}")

    # Runs
    report += ["", "Runs"]
    for name, (label, said) in sorted(verdicts.items()):
        report.append(f"  {label:5s} {name:48s} {said}")

    # Which RTL was measured, as recorded when the last runs started
    state = build_root / "rtl_state.txt"
    report += ["", state.read_text().strip() if state.is_file() else "RTL state not recorded",
               f"Seeds: {args.seeds}; lists: {' '.join(args.lists)}"]

    report += ["", "Result: " + ("FAIL" if failures else "PASS")] + [f"  {f}" for f in failures]
    if known_misses:
        report += ["Unmet as known issues:"] + [f"  {m}" for m in known_misses]
    (build_root / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
