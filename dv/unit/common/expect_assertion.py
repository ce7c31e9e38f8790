#!/usr/bin/env python3
# ==============================================================================
# expect_assertion.py : run a bench that one named assertion must fail
# ==============================================================================
"""Run one simulation that must end on a failed assertion.

The run passes only if the simulator exits non-zero, the named assertion
(instance path and label) appears in its log, none of the --absent names
appears, and the bench's own checks printed TEST PASSED. The simulator
command comes from the environment, as for run_tests.py. The log is written
to the build folder and a one-line verdict to stdout.
"""

import argparse
import os
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--assertion", required=True)
    parser.add_argument("--absent", action="append", default=[])
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()

    sim = shlex.split(os.environ.get("SIM", ""))
    if not sim:
        print("expect_assertion: no simulator command in SIM")
        return 1
    cmd = list(sim)
    cmd += shlex.split(os.environ.get("SIM_FLAGS", ""))
    cmd += ["-F", str(ROOT / args.filelist)]
    cmd += [os.environ.get("SIM_TOP_OPT", "--top"), args.top]
    cmd += [os.environ.get("SIM_SEED_OPT", "--seed"), args.seed]
    cmd += args.plusargs

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    log_path = build / "expected_failure.log"
    try:
        result = subprocess.run(cmd, cwd=build, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True,
                                errors="replace", timeout=args.timeout)
    except subprocess.TimeoutExpired:
        print("expect_assertion: wall-clock time-out")
        return 1
    log = result.stdout
    log_path.write_text("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n" + log)

    # The verdict line must not repeat the bench's pass or fail lines, because
    # the runner reads them from the same log.
    faults = []
    if result.returncode == 0:
        faults.append("simulator exited 0")
    if args.assertion not in log:
        faults.append(f"{args.assertion} not reported")
    for name in args.absent:
        if name in log:
            faults.append(f"{name} reported")
    if "TEST PASSED" not in log or "TEST FAILED" in log:
        faults.append("the bench's own checks did not pass")
    if faults:
        print(f"expect_assertion: {'; '.join(faults)} (log {log_path})")
        return 1
    print(f"expect_assertion: {args.assertion} reported as expected (log {log_path})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
