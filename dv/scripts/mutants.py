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
      wall-clock time-out is no kill.
"""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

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
    for line in lines[:index]:
        if re.search(r"\bassert property\b|_a\s*:\s*assert", line):
            return True
    return False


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
    next_id = 1 + max([int(r["id"][1:]) for r in rows] or [0])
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


def run_row(row, build):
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
            return row["id"], "GONE", "the old text is no longer in the file"
        number = min(places, key=lambda place: abs(place - number))
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    env = dict(os.environ)
    result = subprocess.run([sys.executable, "dv/scripts/run_tests.py", "-j", "1",
                             "--build", str(work / "build"), row["test"]],
                            cwd=work, env=env, capture_output=True, text=True)
    text = result.stdout
    if "pre-step exit" in text or "no simulator" in text:
        return row["id"], "ERROR", "test could not run"
    if "wall-clock time-out" in text:
        return row["id"], "TIMEOUT", "wall-clock time-out, no kill"
    compile_fail = re.search(r"exit 1", text) and "Error" in _logs(work)
    if result.returncode != 0:
        if compile_fail and _compile_error(work):
            return row["id"], "NOBUILD", "mutant does not build"
        return row["id"], "KILLED", row["test"]
    return prove_equivalent(row, work)


def prove_equivalent(row, work):
    """A survivor with a proof script counts as equivalent when the proof passes
    and the same script tells the row's control edit apart."""
    proofs = ROOT / "dv" / "formal" / "mutants"
    if not any((proofs / f"{row['id']}{ext}").exists() for ext in (".sby", ".eqy")):
        return row["id"], "SURVIVED", row["test"]
    for extra in ([], ["--control"]):
        result = subprocess.run([sys.executable, str(proofs / "prove.py"), row["id"],
                                 "--build", str(work / "proof")] + extra,
                                cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            what = "control not told apart" if extra else "proof did not pass"
            return row["id"], "SURVIVED", f"{row['test']} ({what})"
    return row["id"], "EQUIVALENT", "proved by dv/formal/mutants"


def _logs(work):
    return "".join(p.read_text(errors="replace") for p in (work / "build").rglob("run.log"))


def _compile_error(work):
    text = _logs(work)
    return bool(re.search(r"(syntax error|parse error|elaboration error|undeclared)", text, re.I))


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
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, status, why in pool.map(lambda r: run_row(r, build), selected):
            results[ident] = (status, why)
            print(f"{status:8s} {ident}  {why}", flush=True)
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
    run = sub.add_parser("run")
    run.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    run.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    run.add_argument("--ids", nargs="*", default=None, help="run only these rows")
    args = parser.parse_args()
    return cmd_draw(args) if args.command == "draw" else cmd_run(args)


if __name__ == "__main__":
    sys.exit(main())
