#!/usr/bin/env python3
# ==============================================================================
# run_tests.py : run the simulation test lists in parallel
# ==============================================================================
"""Run the tests of dv/tests/*.yaml and print one line per run.

The simulator command comes from the environment (SIM, SIM_FLAGS, SIM_TOP_OPT,
SIM_SEED_OPT, SIM_RANDINIT), which the Makefile exports from the tool include,
and so does SIM_ERROR_LINE, the pattern of the simulator's own failure lines.
Runs start longest first, by the processor seconds that dv/scripts/durations.tsv
records for them.

A seed listed in an entry's known_issue must fail exactly as listed (see
known_issues.py). It then counts as a known issue. It fails the run when it
fails in any other way or passes.
"""

import argparse
import os
import re
import shlex
import sys
import threading
import time
from pathlib import Path

import yaml

sys.path.insert(0, str(Path(__file__).resolve().parent))
import known_issues  # noqa: E402
import pool  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
DEFAULT_SECONDS = 30.0


def load_tests(lists, selection):
    tests = []
    for path in lists:
        entries = yaml.safe_load(Path(path).read_text()) or []
        for entry in entries:
            entry.setdefault("group", Path(path).stem)
            tests.append(entry)
    if selection:
        tests = [t for t in tests
                 if any(s == t["name"] or s == t["group"] for s in selection)]
    return tests


def expander(root):
    def expand(text, build):
        return str(text).replace("{build}", str(build)).replace("{root}", str(root))
    return expand


def sim_command(test, seed, build, root):
    sim = shlex.split(os.environ.get("SIM", ""))
    if not sim:
        return None
    expand = expander(root)
    cmd = list(sim)
    cmd += shlex.split(os.environ.get("SIM_FLAGS", ""))
    cmd += ["-F", str(Path(root) / test["filelist"])]
    cmd += [os.environ.get("SIM_TOP_OPT", "--top"), test["top"]]
    cmd += [os.environ.get("SIM_SEED_OPT", "--seed"), str(seed)]
    if test.get("randinit"):
        opt = os.environ.get("SIM_RANDINIT", "").replace("{seed}", str(seed))
        cmd += shlex.split(opt) + [test["randinit"]]
    cmd += [expand(p, build) for p in test.get("plusargs", [])]
    cmd += [f"+seed={seed}"]
    return cmd


def run_one(test, seed, build_root, sim_timeout, root=ROOT, pre_cache=None, group=None):
    """One seed of one entry. Returns (name, status, why, seconds, processor
    seconds)."""
    name = f"{test['name']}_s{seed}"
    build = Path(build_root) / name
    build.mkdir(parents=True, exist_ok=True)
    log = build / "run.log"
    start = time.time()
    cpu = 0.0

    def result(status, why):
        return name, status, why, time.time() - start, cpu

    with log.open("w") as out:
        code, cpu = pool.run_pre(test.get("pre", []), build, root, out, pre_cache,
                                 expander(root))
        if code:
            return result("FAIL", f"pre-step exit {code}")
        cmd = sim_command(test, seed, build, root)
        if cmd is None:
            return result("FAIL", "no simulator command in SIM")
        out.write("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n")
        out.flush()
        code, used, expired = pool.run_timed(cmd, build, out, group=group,
                                             timeout=test.get("timeout", sim_timeout))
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
    return result("PASS", "")


# Failures that leave a whole log to judge
FINISHED = re.compile(r"^(exit -?\d+|no TEST PASSED line|TEST FAILED line)$")


def error_lines():
    """Failure lines of the testbench and of the simulator, or None when the
    simulator's pattern is not set."""
    own = os.environ.get("SIM_ERROR_LINE", "")
    return f"{known_issues.TB_ERROR_LINE}|{own}" if own else None


def judge(status, why, log, expectation, errors):
    """KNOWN, UNEXPECTED (a listed seed that passed), or the run's own
    status, with the reason."""
    if expectation is None:
        return status, why
    if status == "PASS":
        return "UNEXPECTED", "passed, but listed as a known issue"
    if not FINISHED.match(why):
        return "FAIL", f"{why}, not the listed failure"
    if errors is None:
        return "FAIL", f"{why}, no SIM_ERROR_LINE to judge the listed failure"
    text = Path(log).read_text(errors="replace") if Path(log).is_file() else ""
    difference = known_issues.difference(text, expectation, errors)
    if difference:
        return "FAIL", f"{why}, not the listed failure: {difference}"
    return "KNOWN", f"{why} ({expectation.reason})"


def expected_seconds(durations, kind, runs):
    """Recorded processor seconds of each run; a run without a record takes
    the mean of its bench, or a fixed guess."""
    per_bench = {}
    for test, seed in runs:
        value = durations.get((kind, f"{test['name']}_s{seed}"))
        if value is not None:
            per_bench.setdefault(test["top"], []).append(value)
    guess = {k: sum(v) / len(v) for k, v in per_bench.items()}
    return {f"{t['name']}_s{s}": durations.get((kind, f"{t['name']}_s{s}"),
                                               guess.get(t["top"], DEFAULT_SECONDS))
            for t, s in runs}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="test names or list names")
    parser.add_argument("--lists", nargs="*", default=None)
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--pre-cache", default=None,
                        help="folder where runs with the same pre-steps share their files")
    parser.add_argument("--durations", default=str(pool.DURATIONS),
                        help="recorded run times that set the order")
    args = parser.parse_args()

    lists = args.lists or sorted(str(p) for p in (ROOT / "dv" / "tests").glob("*.yaml"))
    tests = load_tests(lists, args.select)
    if not tests:
        print("no tests selected")
        return 1
    runs = [(t, s) for t in tests for s in t.get("seeds", [1])]
    build_root = Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    known, broken = {}, {}
    for test in tests:
        try:
            for seed, expectation in known_issues.from_entry(test).items():
                known[f"{test['name']}_s{seed}"] = expectation
        except ValueError as error:
            broken[test["name"]] = str(error)
    errors = error_lines()
    expected = expected_seconds(pool.read_durations(args.durations), "test", runs)
    record = pool.Record(build_root / "durations.tsv")
    pool.install_stop_handlers()

    counts = {"passed": 0, "failed": 0, "known": 0, "unexpected": 0}
    lock = threading.Lock()

    def job(test, seed):
        try:
            name, status, why, secs, cpu = run_one(test, seed, build_root, args.timeout,
                                                   pre_cache=args.pre_cache)
        except Exception as error:  # a run that cannot start fails
            name, status, why, secs, cpu = (f"{test['name']}_s{seed}", "FAIL",
                                            f"runner error: {error}", 0.0, 0.0)
        record.add("test", name, cpu, secs, status)
        label, why = judge(status, why, Path(build_root) / name / "run.log",
                           known.get(name), errors)
        with lock:
            if label == "KNOWN":
                counts["known"] += 1
            elif label == "UNEXPECTED":
                counts["unexpected"] += 1
                counts["failed"] += 1
                label = "FAIL"
            else:
                counts["passed" if label == "PASS" else "failed"] += 1
            print(f"{label:5s} {name:48s} {secs:7.1f}s  {why}", flush=True)

    # An entry whose known issue cannot be read is not run
    for test, seed in runs:
        if test["name"] in broken:
            counts["failed"] += 1
            name = f"{test['name']}_s{seed}"
            print(f"FAIL  {name:48s} {0.0:7.1f}s  {broken[test['name']]}", flush=True)
    runs = [(t, s) for t, s in runs if t["name"] not in broken]

    scheduler = pool.Scheduler(pool.Slots(args.jobs))
    for test, seed in runs:
        scheduler.submit(expected[f"{test['name']}_s{seed}"], job, test, seed)
    scheduler.run()
    if counts["known"]:
        print(f"{counts['known']} known issues failed as listed")
    if counts["unexpected"]:
        print(f"{counts['unexpected']} known issues passed unexpectedly")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
