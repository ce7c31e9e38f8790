#!/usr/bin/env python3
# ==============================================================================
# run_tests.py : run the simulation test lists in parallel
# ==============================================================================
"""Run the tests of dv/tests/*.yaml and print one line per run.

The simulator command comes from the environment (SIM, SIM_FLAGS, SIM_TOP_OPT,
SIM_SEED_OPT, SIM_RANDINIT), which the Makefile exports from the tool include.
"""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parents[2]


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


def expand(text, build):
    return text.replace("{build}", str(build)).replace("{root}", str(ROOT))


def run_one(test, seed, build_root, sim_timeout):
    name = f"{test['name']}_s{seed}"
    build = build_root / name
    build.mkdir(parents=True, exist_ok=True)
    log = build / "run.log"
    start = time.time()
    with log.open("w") as out:
        for step in test.get("pre", []):
            cmd = expand(step, build)
            out.write(f"$ {cmd}\n")
            out.flush()
            result = subprocess.run(cmd, shell=True, cwd=ROOT, stdout=out,
                                    stderr=subprocess.STDOUT)
            if result.returncode != 0:
                return name, "FAIL", f"pre-step exit {result.returncode}", time.time() - start
        sim = shlex.split(os.environ.get("SIM", ""))
        if not sim:
            return name, "FAIL", "no simulator command in SIM", 0.0
        cmd = list(sim)
        cmd += shlex.split(os.environ.get("SIM_FLAGS", ""))
        cmd += ["-F", str(ROOT / test["filelist"])]
        cmd += [os.environ.get("SIM_TOP_OPT", "--top"), test["top"]]
        cmd += [os.environ.get("SIM_SEED_OPT", "--seed"), str(seed)]
        if test.get("randinit"):
            opt = os.environ.get("SIM_RANDINIT", "").replace("{seed}", str(seed))
            cmd += shlex.split(opt) + [test["randinit"]]
        cmd += [expand(p, build) for p in test.get("plusargs", [])]
        cmd += [f"+seed={seed}"]
        out.write("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n")
        out.flush()
        try:
            result = subprocess.run(cmd, cwd=build, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=test.get("timeout", sim_timeout))
        except subprocess.TimeoutExpired:
            return name, "FAIL", "wall-clock time-out", time.time() - start
    text = log.read_text(errors="replace")
    if result.returncode != 0:
        return name, "FAIL", f"exit {result.returncode}", time.time() - start
    if "TEST PASSED" not in text:
        return name, "FAIL", "no TEST PASSED line", time.time() - start
    if "TEST FAILED" in text:
        return name, "FAIL", "TEST FAILED line", time.time() - start
    return name, "PASS", "", time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="test names or list names")
    parser.add_argument("--lists", nargs="*", default=None)
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    lists = args.lists or sorted(str(p) for p in (ROOT / "dv" / "tests").glob("*.yaml"))
    tests = load_tests(lists, args.select)
    if not tests:
        print("no tests selected")
        return 1
    runs = [(t, s) for t in tests for s in t.get("seeds", [1])]
    build_root = Path(args.build).resolve()
    known = {f"{t['name']}_s{s}": t.get("known_issue") for t, s in runs}

    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, s, build_root, args.timeout) for t, s in runs]
        for future in concurrent.futures.as_completed(futures):
            name, status, why, secs = future.result()
            if status == "FAIL" and known.get(name):
                expected += 1
                print(f"KNOWN {name:48s} {secs:7.1f}s  {why} ({known[name]})", flush=True)
                continue
            if status == "PASS":
                passed += 1
            else:
                failed += 1
            print(f"{status:5s} {name:48s} {secs:7.1f}s  {why}", flush=True)
    if expected:
        print(f"{expected} known issues failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
