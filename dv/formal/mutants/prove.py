#!/usr/bin/env python3
# ==============================================================================
# prove.py : equivalence proofs of surviving mutants
# ==============================================================================
"""Prove a mutant row equivalent to the RTL with the open formal tools.

For each row id the script applies the row of dv/mutants/mutants.tsv to a copy
of its file in the build folder and runs the row's proof script, Mxx.sby
(SymbiYosys on a miter), Mxx.ys (a Yosys miter written as AIGER, which ABC's
dprove then decides) or Mxx.eqy (eqy). In a .sby or .ys proof the copy's
module gets the suffix _mutant, so both versions can be read together. If the row's
line no longer holds its text, the nearest line that does is used and reported.

--control applies the row's control edit instead, a change that is known to
alter the outputs, and then expects the proof to fail. It shows that the
proof script can fail.

A proof counts only when the tool finishes and reports a pass. A time-out, a
tool error or an undecided result is a failure.
"""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

# Control edits on the same file: (lines after the row's line, old text, new text)
CONTROLS = {
    "M01": (14, "add_r  <= 1'b0;", "add_r  <= 1'b1;"),
    "M08": (0, "CORDIC_W'(2 ** MAG_IN_W - 1)", "CORDIC_W'(2 ** MAG_IN_W - 3)"),
    "M26": (0, "(SYM_W + 2)'(t_re_r[2*k+1]);", "(SYM_W + 2)'(t_re_r[2*k+1]) + (SYM_W + 2)'(1);"),
    "M39": (0, "* (2 * LO_W)'(s1_im_r[LO_W-1:0]);", "* (2 * LO_W)'(s1_im_r[LO_W-1:1]);"),
    "M40": (0, "* (2 * LO_W)'(s1_re_r[LO_W-1:0]);", "* (2 * LO_W)'(s1_re_r[LO_W-1:1]);"),
}

PASS_TEXT = {
    ".sby": re.compile(r"DONE \(PASS, rc=0\)"),
    ".eqy": re.compile(r"Successfully proved designs equivalent"),
    ".ys": re.compile(r"^Networks are equivalent\.", re.M),
}

# A control run counts only when the tool finds a difference, not on an error
DIFF_TEXT = {
    ".sby": re.compile(r"DONE \(FAIL, rc=2\)"),
    ".eqy": re.compile(r"Failed to prove equivalence of partition"),
    ".ys": re.compile(r"^Networks are not equivalent\.", re.M),
}


def read_row(ident):
    with TABLE.open() as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            if row["id"] == ident:
                return row
    return None


def find_line(source, number, old):
    """The row's line, or the nearest line that now holds its text."""
    lines = source.read_text().splitlines()
    if number <= len(lines) and old in lines[number - 1]:
        return number
    found = [index + 1 for index, line in enumerate(lines) if old in line]
    return min(found, key=lambda place: abs(place - number)) if found else None


def edit_copy(source, number, old, new, suffix, dest):
    lines = source.read_text().splitlines(keepends=True)
    if number > len(lines) or old not in lines[number - 1]:
        return False
    lines[number - 1] = lines[number - 1].replace(old, new, 1)
    text = "".join(lines)
    if suffix:
        text, count = re.subn(r"^(\s*module\s+)(\w+)", rf"\g<1>\g<2>{suffix}", text,
                              count=1, flags=re.M)
        if count != 1:
            return False
    dest.write_text(text)
    return True


def prove(ident, build, control, timeout):
    row = read_row(ident)
    if row is None:
        return "ERROR", "no such row"
    scripts = [p for p in (HERE / f"{ident}{ext}" for ext in (".sby", ".ys", ".eqy"))
               if p.exists()]
    if len(scripts) != 1:
        return "ERROR", "no proof script for this row"
    script = scripts[0]

    work = build / (ident + ("_control" if control else ""))
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    source = ROOT / row["file"]
    suffix = "_mutant" if script.suffix in (".sby", ".ys") else ""
    mutant = work / (source.stem + suffix + source.suffix)
    line = find_line(source, int(row["line"]), row["old"])
    if line is None:
        return "ERROR", f"{row['file']} no longer holds the old text"
    moved = f", text now at line {line}" if line != int(row["line"]) else ""
    if control:
        offset, old, new = CONTROLS[ident]
        line += offset
    else:
        old, new = row["old"], row["new"]
    if not edit_copy(source, line, old, new, suffix, mutant):
        return "ERROR", f"line {line} of {row['file']} does not hold the edited text"

    text = script.read_text().replace("@ROOT@", str(ROOT)).replace("@MUTANT@", str(mutant))
    job = work / script.name
    job.write_text(text)
    tool = {".sby": "sby", ".eqy": "eqy", ".ys": "yosys-abc"}[script.suffix]
    steps = [[tool, "-f", job.name]]
    if script.suffix == ".ys":
        # The miter is written by Yosys and decided by ABC's dprove
        steps = [["yosys", "-q", "-l", "miter.log", job.name],
                 [tool, "-c", "read_aiger miter.aig; strash; print_stats; dprove"]]
    log = work / "proof.log"
    try:
        with log.open("w") as out:
            for step in steps:
                result = subprocess.run(step, cwd=work, stdout=out,
                                        stderr=subprocess.STDOUT, timeout=timeout)
                if result.returncode != 0:
                    break
    except subprocess.TimeoutExpired:
        return "FAIL", f"no result within {timeout} s"
    text = log.read_text(errors="replace")
    if control:
        if DIFF_TEXT[script.suffix].search(text):
            return "PASS", "control edit told apart" + moved
        return "FAIL", f"control edit not told apart ({tool} exit {result.returncode})" + moved
    passed = result.returncode == 0 and PASS_TEXT[script.suffix].search(text)
    return ("PASS", "equivalent" + moved) if passed else \
        ("FAIL", f"{tool} exit {result.returncode}" + moved)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--build", default=str(ROOT / "build" / "formal_mutants"))
    parser.add_argument("--control", action="store_true",
                        help="apply the control edit and expect the proof to fail")
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()
    build = Path(args.build).resolve()
    failed = 0
    for ident in args.ids:
        if args.control and ident not in CONTROLS:
            print(f"ERROR    {ident}  no control edit")
            failed += 1
            continue
        status, why = prove(ident, build, args.control, args.timeout)
        print(f"{status:8s} {ident}{' control' if args.control else ''}  {why}", flush=True)
        failed += status != "PASS"
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
