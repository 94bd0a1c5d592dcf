#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""Run the deliberate test bugs of table.csv.

Each row is applied to a private copy of the files that git tracks, made in
the build folder, and the row's test is run there. The mutant is killed when that test fails on its own
checks. A copy that does not build, a run stopped by the wall-clock limit of
the runner and a test that already fails on the product are not kills; they
are counted as not run, with the reason.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
from job_pool import JobPool, copy_tracked  # noqa: E402

MAX_WAIVED = 2
BUILD_ERROR = re.compile(r"^\S+:\d+: error:", re.M)


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def apply(copy, row):
    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return False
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


def read_waived(path):
    """Waived ids with their reasons."""
    waived = {}
    if not os.path.exists(path):
        return waived
    for line in open(path, encoding="utf-8"):
        if line.strip() and not line.startswith("#"):
            key, _, reason = line.partition(":")
            waived[key.strip()] = reason.strip()
    return waived


def read_proofs(path):
    """Ids whose equivalence run ended with the verdict equivalent."""
    proven = set()
    if not os.path.exists(path):
        return proven
    for line in open(path, encoding="utf-8"):
        words = line.split()
        if len(words) >= 2 and re.fullmatch(r"M[0-9]+", words[0]) and words[1] == "equivalent":
            proven.add(words[0])
    return proven


# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
def command_for(test, sim, random_init, sim_error, limit):
    """Runner command in the copy; it runs one test on the slot of this row."""
    if test.startswith("unit:"):
        return [sys.executable, "dv/run_units.py", "--sim", sim, "--build", "build/unit",
                "--timeout", str(limit), f"dv/unit/{test[5:]}/bench.f"], \
            f"build/unit/{test[5:]}.log"
    return [sys.executable, "dv/run_tests.py", "--sim", sim, "--random-init", random_init,
            "--sim-error", sim_error, "--build", "build/tests", "--timeout", str(limit),
            test], None


def classify(copy, test, result, unit_log):
    """Return (tag, reason) for one finished run."""
    output = result.stdout + result.stderr
    log = ""
    if unit_log and os.path.exists(os.path.join(copy, unit_log)):
        log = open(os.path.join(copy, unit_log), errors="replace").read()
    else:
        for name in sorted(os.listdir(os.path.join(copy, "build", "tests"))
                           if os.path.isdir(os.path.join(copy, "build", "tests")) else []):
            if name.endswith(".log"):
                log += open(os.path.join(copy, "build", "tests", name), errors="replace").read()

    if "BUILD-ERROR" in output or BUILD_ERROR.search(log):
        return "NOT-RUN", "the copy does not build"
    if re.search(r"^TIMEOUT$", log, re.M) or "time-out after" in output:
        return "NOT-RUN", "wall-clock time-out of the runner"
    if re.search(r"^KNOWN ", output, re.M):
        return "NOT-RUN", "the test is a known failure of the product"
    if ("simulator did not start" in output
            or re.search(r"^(missing |no tests to run|no file )", output, re.M)):
        return "NOT-RUN", "the test could not start"
    if result.returncode != 0:
        return "KILLED", ""
    return "SURVIVED", ""


def run_one(row, args, pool):
    """Apply one row to its own copy and run its test: (id, tag, test, reason)."""
    ident, test = row["id"], row["test"]
    copy = os.path.join(os.path.abspath(args.build), ident)
    shutil.rmtree(copy, ignore_errors=True)
    copy_tracked(ROOT, copy)
    if not apply(copy, row):
        shutil.rmtree(copy, ignore_errors=True)
        return ident, "LINE-GONE", test, f"{row['file']}:{row['line']}"

    command, unit_log = command_for(test, args.sim, args.random_init, args.sim_error,
                                   args.timeout)
    with pool.slot():
        result = subprocess.run(command, cwd=copy, capture_output=True, text=True)
    tag, reason = classify(copy, test, result, unit_log)
    with open(os.path.join(args.build, f"{ident}.log"), "w", encoding="utf-8") as log:
        log.write(result.stdout + result.stderr)
        if unit_log and os.path.exists(os.path.join(copy, unit_log)):
            log.write(open(os.path.join(copy, unit_log), errors="replace").read())
    shutil.rmtree(copy, ignore_errors=True)
    return ident, tag, test, reason


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--random-init", default="",
                        help="options for a random start state, as the test target gives them")
    parser.add_argument("--sim-error", default="",
                        help="pattern of the simulator's error lines, as the test target gives it")
    parser.add_argument("--waived", default=os.path.join(HERE, "waived.txt"))
    parser.add_argument("--proofs", default=os.path.join(HERE, "equivalence.txt"))
    parser.add_argument("-j", "--jobs", type=int, default=1, help="mutants at a time")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test run")
    parser.add_argument("--copy-only", metavar="DIR",
                        help="write the mutated tree of one id to DIR and stop")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = list(csv.DictReader(open(os.path.join(HERE, "table.csv"))))
    waived = read_waived(args.waived)
    proven = read_proofs(args.proofs)
    if args.ids:
        missing = set(args.ids) - {row["id"] for row in rows}
        if missing:
            sys.exit(f"no such mutant: {' '.join(sorted(missing))}")
        rows = [row for row in rows if row["id"] in args.ids]

    # mutated tree for the equivalence run
    if args.copy_only:
        if len(rows) != 1:
            sys.exit("--copy-only takes exactly one id")
        shutil.rmtree(args.copy_only, ignore_errors=True)
        copy_tracked(ROOT, args.copy_only)
        if not apply(args.copy_only, rows[0]):
            sys.exit(f"{rows[0]['id']}: line gone")
        return 0

    if not args.sim:
        sys.exit("--sim is required to run mutants")
    os.makedirs(args.build, exist_ok=True)
    counts = dict.fromkeys(["KILLED", "SURVIVED", "WAIVED", "NOT-RUN", "LINE-GONE"], 0)
    problems = []
    pool = JobPool(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as workers:
        futures = [workers.submit(run_one, row, args, pool) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            ident, tag, test, reason = future.result()

            # A waiver holds only for a survivor whose equivalence run passed.
            if tag == "SURVIVED" and ident in waived:
                if ident in proven:
                    tag, reason = "WAIVED", waived[ident]
                else:
                    reason = "waived, but no passing equivalence run is recorded"
            if tag == "SURVIVED":
                problems.append(f"{ident} survived {test}")
            if tag == "NOT-RUN":
                problems.append(f"{ident} not run: {reason}")
            counts[tag] += 1
            print(f"{ident:4s} {tag:10s} {test:16s} {reason}", flush=True)

    if counts["WAIVED"] > MAX_WAIVED:
        problems.append(f"{counts['WAIVED']} mutants waived, at most {MAX_WAIVED} are allowed")

    print(f"mutants: {len(rows)} rows, {counts['KILLED']} killed, {counts['SURVIVED']} survived, "
          f"{counts['WAIVED']} waived, {counts['NOT-RUN']} not run, "
          f"{counts['LINE-GONE']} line gone")
    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
