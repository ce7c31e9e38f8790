#!/usr/bin/env python3
# ==============================================================================
# mutants.py : draw, apply and run one-line RTL mutants
# ==============================================================================
"""One-line RTL faults for judging the tests.

draw  picks lines once with shuf across the named units and writes new rows of
      dv/mutants/mutants.tsv (old text, new text, class, test). Rows already in
      the table are never redrawn or changed.
run   applies each row of the units listed in dv/mutants/active.txt to a copy
      of the repository and runs that row's test there. A test that fails,
      including by its cycle watchdog, kills the mutant. A build error or a
      wall-clock time-out is no kill. A seed listed as a known issue kills
      the mutant when it passes or fails other than as listed.
"""

import argparse
import csv
import os
import random
import re
import shutil
import subprocess
import sys
import threading
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import known_issues  # noqa: E402
import pool  # noqa: E402
import run_tests  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ACTIVE = ROOT / "dv" / "mutants" / "active.txt"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# Fixed operator list, tried in this order from a drawn start
OPERATORS = [
    ("eq-ne",      r"==",                 "!="),
    ("ne-eq",      r"!=",                 "=="),
    ("and-or",     r"&&",                 "||"),
    ("or-and",     r"\|\|",               "&&"),
    ("one-zero",   r"1'b1",               "1'b0"),
    ("zero-one",   r"1'b0",               "1'b1"),
    ("add-sub",    r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("sub-add",    r"(?<=[\w)\]]) - (?=[\w(])",  " + "),
    ("lt-le",      r"(?<=[\w)\]]) < (?=[\w(])",  " <= "),
    ("gt-ge",      r"(?<=[\w)\]]) > (?=[\w(])",  " >= "),
    ("not-drop",   r"!(?=[\w(])",         ""),
    ("inv-drop",   r"~(?=[\w(])",         ""),
    ("band-bor",   r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
    ("bor-band",   r"(?<=[\w)\]]) \| (?=[\w(~])", " & "),
    ("const-inc",  r"(?<=[^\w'.\[*:])([1-9][0-9]*)(?=[^\w'.\]:*])", None),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|\w*state\w*|\w*valid\w*|\w*ready\w*|\w*_en\w*|\w*start\w*|\w*done\w*|"
    r"\w*last\w*|\w*first\w*|\w*abort\w*|\w*busy\w*|\w*err\w*|\w*full\w*|\w*empty\w*|"
    r"\w*flag\w*|\w*pending\w*|\w*armed?\w*)\b")

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|typedef|"
                  r"input|output|logic|assert|cover|assume|\w+_a\s*:|end|begin|else\s*$)")


CONTROL_FORMS = re.compile(r"(1'b[01]|==|!=|&&|\|\||\bif\s*\()")
ASSIGN_OR_TEST = re.compile(r"(<=|[^=!<>]=[^=]|\bif\s*\(|\?)")
RESET_OR_LOOP = re.compile(r"(i_rst_n|\bfor\s*\(|\bwhile\b)")


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def in_assertion_tail(lines, index):
    # The checker's own counters sit under the Assertions title ahead of the
    # first assertion, and are no RTL either
    inside = False
    for line in lines[:index]:
        if re.search(r"\bassert property\b|_a\s*:\s*assert", line):
            return True
        if re.match(r"^\s*// Assertions\s*$", line):
            inside = True
        elif re.match(r"^endmodule", line):
            inside = False
    return inside


def candidates(unit):
    found = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        lines = path.read_text().splitlines()
        for number, text in enumerate(lines, start=1):
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code):
                continue
            if in_assertion_tail(lines, number - 1):
                continue
            if not ASSIGN_OR_TEST.search(code) or RESET_OR_LOOP.search(code):
                continue
            ops = [op for op in OPERATORS if re.search(op[1], code)]
            if not ops:
                continue
            control = CONTROL_WORDS.search(code) or CONTROL_FORMS.search(code)
            kind = "control" if control else "data"
            found.append((str(path.relative_to(ROOT)), number, kind, code))
    return found


def shuf(items, count, seed):
    """Draw with coreutils shuf from a seeded byte stream."""
    source = ROOT / "build" / "mutants" / f"shuf-seed-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    generator = random.Random(seed)
    source.write_bytes(bytes(generator.getrandbits(8) for _ in range(1 << 16)))
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True)
    return [items[int(x)] for x in result.stdout.split()]


def mutate(code, pick):
    ops = [op for op in OPERATORS if re.search(op[1], code)]
    name, pattern, replacement = ops[pick % len(ops)]
    match = re.search(pattern, code)
    if replacement is None:
        new = code[:match.start()] + str(int(match.group(1)) + 1) + code[match.end():]
    else:
        new = code[:match.start()] + replacement + code[match.end():]
    return name, new


def cmd_draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = max([1 + int(r["id"][1:]) for r in rows] + [args.first_id])
    tests = dict(item.split("=", 1) for item in args.test)
    for unit in args.units:
        pool = [c for c in candidates(unit) if (c[0], str(c[1])) not in taken]
        control = [c for c in pool if c[2] == "control"]
        data = [c for c in pool if c[2] == "data"]
        half = args.control if args.control is not None else args.count // 2
        chosen = shuf(control, min(half, len(control)), args.seed) + \
            shuf(data, min(args.count - half, len(data)), args.seed + 1)
        for index, (path, number, kind, code) in enumerate(chosen):
            name, new = mutate(code, args.seed + index)
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path,
                         "line": str(number), "class": kind, "operator": name,
                         "old": code.strip(), "new": new.strip(),
                         "test": tests.get(unit, f"unit_{unit}")})
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


def make_copy(row, build):
    """A copy of the repository with the row applied, or None when the row's
    text is gone."""
    work = build / row["id"]
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or row["old"] not in lines[number - 1]:
        # Edits above the line move it: take the nearest line with the same text
        places = [i + 1 for i, text in enumerate(lines) if row["old"] in text]
        if not places:
            return None
        number = min(places, key=lambda place: abs(place - number))
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return work


def prove_equivalent(row, work):
    """A survivor with a proof script counts as equivalent when the proof passes
    and the same script tells the row's control edit apart."""
    proofs = ROOT / "dv" / "formal" / "mutants"
    if not any((proofs / f"{row['id']}{ext}").exists() for ext in (".sby", ".ys", ".eqy")):
        return row["id"], "SURVIVED", row["test"]
    for extra in ([], ["--control"]):
        result = subprocess.run([sys.executable, str(proofs / "prove.py"), row["id"],
                                 "--build", str(work / "proof")] + extra,
                                cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            what = "control not told apart" if extra else "proof did not pass"
            return row["id"], "SURVIVED", f"{row['test']} ({what})"
    return row["id"], "EQUIVALENT", "proved by dv/formal/mutants"


COMPILE_ERROR = re.compile(r"(syntax error|parse error|elaboration error|undeclared)", re.I)


class Mutant:
    """The runs of one row. The first failing run kills the mutant, and its
    other runs are then dropped or stopped."""

    def __init__(self, row, work, runs, killer, expected):
        self.row = row
        self.work = work
        self.runs = runs
        self.killer = killer
        self.expected = expected
        self.left = len(runs)
        self.outcomes = []
        self.status = None
        self.lock = threading.Lock()


def classify(status, why, log):
    """NOBUILD, ERROR, TIMEOUT, KILLED or None for a run that passed."""
    if status == "PASS":
        return None
    if why.startswith(("pre-step exit", "no simulator", "runner error")):
        return "ERROR"
    if why == "wall-clock time-out":
        return "TIMEOUT"
    text = log.read_text(errors="replace") if log.is_file() else ""
    return "NOBUILD" if COMPILE_ERROR.search(text) else "KILLED"


def known_outcome(test, seed, status, why, log, errors):
    """A seed listed as a known issue that fails exactly as listed counts as
    passed, and one that passes counts as failed."""
    try:
        expectation = known_issues.from_entry(test).get(seed)
    except ValueError as error:
        return "FAIL", f"runner error: {error}"
    if expectation is None:
        return status, why
    if errors is None and run_tests.FINISHED.match(why):
        return "FAIL", "runner error: no SIM_ERROR_LINE to judge the listed failure"
    label, judged = run_tests.judge(status, why, log, expectation, errors)
    if label == "KNOWN":
        return "PASS", ""
    if label == "UNEXPECTED":
        return "FAIL", judged
    return status, why


def cmd_run(args):
    rows = read_table()
    if not rows:
        print("no mutant table")
        return 1
    active = set(ACTIVE.read_text().split()) if ACTIVE.exists() else set()
    selected = [r for r in rows if r["unit"] in active]
    if args.ids:
        selected = [r for r in selected if r["id"] in args.ids]
    if not selected:
        print("no unit is active for mutants")
        return 1
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    durations = pool.read_durations(args.durations)
    killers = {name.split(":", 1)[0]: name.split(":", 1)[1]
               for kind, name in durations if kind == "kill"}
    record = pool.Record(build / "durations.tsv")
    scheduler = pool.Scheduler(pool.Slots(args.jobs))
    results = {}
    lock = threading.Lock()
    errors = run_tests.error_lines()
    pool.install_stop_handlers()

    def decide(mutant, status, why):
        with mutant.lock:
            if mutant.status is not None:
                return False
            mutant.status = status
        scheduler.cancel(mutant.row["id"])
        pool.stop_group(mutant.row["id"])
        with lock:
            results[mutant.row["id"]] = (status, why)
            print(f"{status:8s} {mutant.row['id']}  {why}", flush=True)
        return True

    def prove_job(mutant):
        ident, status, why = prove_equivalent(mutant.row, mutant.work)
        decide(mutant, status, why)

    def run_job(mutant, test, seed, first):
        if mutant.status is not None:
            return
        try:
            name, status, why, secs, cpu = run_tests.run_one(
                test, seed, mutant.work / "build", args.timeout, root=mutant.work,
                pre_cache=args.pre_cache, group=mutant.row["id"])
        except Exception as error:  # no kill: the run never ran
            name, status, why, secs, cpu = (f"{test['name']}_s{seed}", "FAIL",
                                            f"runner error: {error}", 0.0, 0.0)
        if mutant.status is not None:
            return
        record.add("mutant", f"{mutant.row['id']}:{name}", cpu, secs, status)
        status, why = known_outcome(test, seed, status, why,
                                    mutant.work / "build" / name / "run.log", errors)
        outcome = classify(status, why, mutant.work / "build" / name / "run.log")
        if outcome == "KILLED":
            if decide(mutant, "KILLED", f"{mutant.row['test']} ({name})"):
                record.add("kill", f"{mutant.row['id']}:{name}", cpu, secs, "KILLED")
            return
        if outcome == "NOBUILD":
            decide(mutant, "NOBUILD", "mutant does not build")
            return
        with mutant.lock:
            if outcome:
                mutant.outcomes.append(outcome)
            mutant.left -= 1
            left = mutant.left
        if first:
            for other, other_seed in mutant.runs:
                if (other, other_seed) != (test, seed):
                    scheduler.submit(mutant.expected[f"{other['name']}_s{other_seed}"],
                                     run_job, mutant, other, other_seed, False,
                                     group=mutant.row["id"])
        if left == 0:
            if "ERROR" in mutant.outcomes:
                decide(mutant, "ERROR", "test could not run")
            elif "TIMEOUT" in mutant.outcomes:
                decide(mutant, "TIMEOUT", "wall-clock time-out, no kill")
            else:
                scheduler.submit(1e6, prove_job, mutant)

    def start_job(row):
        work = make_copy(row, build)
        if work is None:
            with lock:
                results[row["id"]] = ("GONE", "the old text is no longer in the file")
                print(f"{'GONE':8s} {row['id']}  the old text is no longer in the file",
                      flush=True)
            return
        lists = sorted(str(p) for p in (work / "dv" / "tests").glob("*.yaml"))
        tests = run_tests.load_tests(lists, [row["test"]])
        runs = [(t, s) for t in tests for s in t.get("seeds", [1])]
        if not runs:
            with lock:
                results[row["id"]] = ("ERROR", f"no test selected by {row['test']}")
                print(f"{'ERROR':8s} {row['id']}  no test selected by {row['test']}", flush=True)
            return
        mutant = Mutant(row, work, runs, killers.get(row["id"]),
                        run_tests.expected_seconds(durations, "test", runs))
        # The run that killed this row last time goes first, else the shortest
        names = {f"{t['name']}_s{s}": (t, s) for t, s in runs}
        first = names.get(mutant.killer) or min(runs, key=lambda r: mutant.expected[
            f"{r[0]['name']}_s{r[1]}"])
        total = sum(mutant.expected.values())
        scheduler.submit(total, run_job, mutant, first[0], first[1], True, group=row["id"])

    # Copies first, then each row's likeliest killer, longest row first
    for row in selected:
        scheduler.submit(2e6, start_job, row)
    scheduler.run()

    waiver_file = ACTIVE.with_name("waived.txt")
    waived = {line.split()[0] for line in waiver_file.read_text().splitlines()
              if line.strip()} if waiver_file.exists() else set()
    if len(waived) > 2:
        print("more than two waived rows")
        return 1
    killed = sum(1 for s, _ in results.values() if s in ("KILLED", "EQUIVALENT"))
    survived = [i for i, (s, _) in results.items() if s in ("SURVIVED", "TIMEOUT", "ERROR")]
    unwaived = [i for i in survived if i not in waived]
    print(f"{killed} passed, {len(unwaived)} failed")
    return 1 if unwaived else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw = sub.add_parser("draw")
    draw.add_argument("--units", nargs="+", required=True)
    draw.add_argument("--count", type=int, default=4)
    draw.add_argument("--control", type=int, default=None, help="rows in control logic")
    draw.add_argument("--seed", type=int, default=1)
    draw.add_argument("--test", nargs="*", default=[], help="unit=test-or-list")
    draw.add_argument("--first-id", type=int, default=1,
                      help="lowest number of a new row, above those of rows that left")
    run = sub.add_parser("run")
    run.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    run.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    run.add_argument("--ids", nargs="*", default=None, help="run only these rows")
    run.add_argument("--timeout", type=int, default=900)
    run.add_argument("--pre-cache", default=None,
                     help="folder where runs with the same pre-steps share their files")
    run.add_argument("--durations", default=str(pool.DURATIONS),
                     help="recorded run times that set the order")
    args = parser.parse_args()
    return cmd_draw(args) if args.command == "draw" else cmd_run(args)


if __name__ == "__main__":
    sys.exit(main())
