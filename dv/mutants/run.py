#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""Run the deliberate test bugs of table.csv.

Each row is applied to a private copy of the repository tree and the row's
test is run there. The mutant is killed when the test fails. A mutant whose
copy does not build is reported as a build error, never as a kill.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))


def apply(copy, row):
    path = os.path.join(copy, row["file"])
    lines = open(path).read().split("\n")
    # The line may have moved since the draw; take the nearest copy of its text.
    drawn = int(row["line"]) - 1
    places = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return False
    index = min(places, key=lambda number: abs(number - drawn))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return True


def read_known(path):
    """Surviving mutants listed in the known-issues section of the README."""
    known = set()
    in_section = False
    for line in open(path, encoding="utf-8"):
        if line.startswith("## "):
            in_section = line[3:].strip().lower() == "known issues"
            continue
        match = re.match(r"^- ``(M[0-9]+)``: ", line)
        if in_section and match:
            known.add(match.group(1))
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--waived", default=os.path.join(HERE, "waived.txt"))
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = list(csv.DictReader(open(os.path.join(HERE, "table.csv"))))
    waived = set()
    if os.path.exists(args.waived):
        waived = {line.split(":")[0].strip() for line in open(args.waived)
                  if line.strip() and not line.startswith("#")}
    known = read_known(os.path.join(ROOT, "README.md"))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]

    killed = survived = broken = 0
    for row in rows:
        copy = os.path.join(os.path.abspath(args.build), row["id"])
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
        if not apply(copy, row):
            print(f"{row['id']} LINE-GONE {row['file']}:{row['line']}")
            broken += 1
            continue
        test = row["test"]
        if test.startswith("unit:"):
            command = [sys.executable, "dv/run_units.py", "--sim", args.sim, "--build",
                       "build/unit", f"dv/unit/{test[5:]}/bench.f"]
        else:
            command = [sys.executable, "dv/run_tests.py", "--sim", args.sim, "--build",
                       "build/tests", test]
        result = subprocess.run(command, cwd=copy, capture_output=True, text=True)
        log = result.stdout + result.stderr
        if "BUILD-ERROR" in log:
            print(f"{row['id']} BUILD-ERROR {test}")
            broken += 1
        elif result.returncode != 0:
            print(f"{row['id']} KILLED {test}")
            killed += 1
        else:
            if row["id"] in waived:
                tag = "SURVIVED-WAIVED"
            elif row["id"] in known:
                tag = "SURVIVED-KNOWN"
            else:
                tag = "SURVIVED"
                survived += 1
            print(f"{row['id']} {tag} {test}")
        shutil.rmtree(copy, ignore_errors=True)

    print(f"mutants: {killed} killed, {survived} survived, {broken} not run")
    print(f"{killed} passed, {survived + broken} failed")
    return 0 if survived == 0 and broken == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
