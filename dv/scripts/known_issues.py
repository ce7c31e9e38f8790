#!/usr/bin/env python3
# ==============================================================================
# known_issues.py : expected failures and how a log is judged against them
# ==============================================================================
"""A known issue names the failure it expects as regular expressions. A log
shows exactly that failure when every expression matches a line of it and
every failure report in it matches one of the expressions.

formal  prints the result of each proof from its status and log, against
        dv/formal/known_issues.txt, and fails unless every proof passed or
        failed exactly as listed.
"""

import argparse
import re
import sys
from pathlib import Path

# Failure lines of the system testbench (mub_tb_pkg fail)
TB_ERROR_LINE = r"^\d+ ERROR "

# Failed properties in a proof log
PROOF_ERROR_LINE = r"Assert failed in |failed assertion "

LIST_LINE = re.compile(r"^(\S+)\s+((?:/(?:[^/\\]|\\.)+/\s+)+)(\S.*)$")
ENTRY_KEYS = {"seeds", "log", "reason"}


class Expectation:
    def __init__(self, reason, patterns, where):
        self.reason = reason
        self.where = where
        self.patterns = []
        for text in patterns:
            try:
                self.patterns.append(re.compile(str(text), re.M))
            except re.error as error:
                raise ValueError(f"{where}: pattern /{text}/: {error}") from None


# ------------------------------------------------------------------------------
# Readers
# ------------------------------------------------------------------------------
def from_entry(test):
    """Expectation of each listed seed of a test list entry."""
    value = test.get("known_issue")
    if value is None:
        return {}
    where = f"{test['name']}: known_issue"
    items = value if isinstance(value, list) else [value]
    seeds = test.get("seeds", [1])
    found = {}
    for item in items:
        if not isinstance(item, dict) or set(item) != ENTRY_KEYS:
            raise ValueError(f"{where} must hold seeds, log and reason")
        if not isinstance(item["reason"], str) or not item["reason"].strip():
            raise ValueError(f"{where}: empty reason")
        if not isinstance(item["log"], list) or not item["log"]:
            raise ValueError(f"{where}: log must list at least one pattern")
        if not isinstance(item["seeds"], list) or not item["seeds"]:
            raise ValueError(f"{where}: seeds must list at least one seed")
        expectation = Expectation(item["reason"].strip(), item["log"], where)
        for seed in item["seeds"]:
            if seed not in seeds:
                raise ValueError(f"{where}: seed {seed} is not a seed of the entry")
            if seed in found:
                raise ValueError(f"{where}: seed {seed} listed twice")
            found[seed] = expectation
    return found


def read_list(path):
    """Lines of NAME /PATTERN/ [/PATTERN/ ...] REASON. A slash inside a
    pattern is written \\/."""
    found = {}
    path = Path(path)
    if not path.is_file():
        return found
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path.name}:{number}"
        match = LIST_LINE.match(text)
        if not match:
            raise ValueError(f"{where}: expected 'NAME /PATTERN/ ... REASON'")
        if match.group(1) in found:
            raise ValueError(f"{where}: {match.group(1)} listed twice")
        patterns = [p.replace("\\/", "/")
                    for p in re.findall(r"/((?:[^/\\]|\\.)+)/", match.group(2))]
        found[match.group(1)] = Expectation(match.group(3), patterns, where)
    return found


# ------------------------------------------------------------------------------
# Judging a log
# ------------------------------------------------------------------------------
def failure_reports(text, error_line):
    """Each failure line with the indented lines that continue it."""
    start = re.compile(error_line)
    reports = []
    open_report = False
    for line in text.splitlines():
        if start.search(line):
            reports.append(line)
            open_report = True
        elif open_report and line[:1].isspace() and line.strip():
            reports[-1] += "\n" + line
        else:
            open_report = False
    return reports


def difference(text, expectation, error_line):
    """None when the log shows exactly the listed failure, else the first
    difference found."""
    for report in failure_reports(text, error_line):
        if not any(p.search(report) for p in expectation.patterns):
            return "unlisted failure: " + report.splitlines()[0].strip()[:160]
    for pattern in expectation.patterns:
        if not pattern.search(text):
            return f"no line matches /{pattern.pattern}/"
    return None


# ------------------------------------------------------------------------------
# Proof results
# ------------------------------------------------------------------------------
def cmd_formal(args):
    try:
        known = read_list(args.list)
    except ValueError as error:
        print(f"formal: {error}")
        return 1
    folder = Path(args.list).parent
    unknown = sorted(n for n in known if not (folder / n / f"{n}.sby").is_file())
    failed = bool(unknown)
    for name in unknown:
        print(f"formal: {name} in {Path(args.list).name} is no proof")
    for proof in args.proofs:
        status_file = Path(args.build) / f"{proof}.status"
        status = status_file.read_text().split()[0] if status_file.is_file() else "MISSING"
        log_file = Path(args.build) / f"{proof}.log"
        text = log_file.read_text(errors="replace") if log_file.is_file() else ""
        expectation = known.get(proof)
        if expectation is None:
            print(f"formal {proof}: {status}")
            failed |= status != "PASS"
        elif status == "PASS":
            print(f"formal {proof}: PASS, but listed as a known issue")
            failed = True
        elif status != "FAIL":
            print(f"formal {proof}: {status}, not the listed failure")
            failed = True
        else:
            why = difference(text, expectation, PROOF_ERROR_LINE)
            if why:
                print(f"formal {proof}: FAIL, not the listed failure: {why}")
                failed = True
            else:
                print(f"formal {proof}: FAIL (known issue: {expectation.reason})")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    formal = sub.add_parser("formal")
    formal.add_argument("--build", required=True)
    formal.add_argument("--list", required=True)
    formal.add_argument("proofs", nargs="+")
    args = parser.parse_args()
    return cmd_formal(args)


if __name__ == "__main__":
    sys.exit(main())
