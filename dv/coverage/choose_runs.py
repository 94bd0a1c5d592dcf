#!/usr/bin/env python3
# =============================================================================
# choose_runs.py : pick short coverage runs from per-run data
# =============================================================================
"""Pick a short set of top-level runs that keeps the coverage of all runs.

Reads the coverage file and log of every run of a make coverage-all build
and adds runs, most new points per simulated cycle first, until the lines,
the branches and the cover properties of the test plan reach the given
figures. A test not yet picked costs --test-cost cycles more, for its share
of the testbench build. The result is printed as lines of
dv/coverage/runs.txt, longest run first.
"""

import argparse
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv"))
import report  # noqa: E402
from run_tests import read_list  # noqa: E402

# a point of the plan outweighs any number of lines
PLAN_WEIGHT = 100


def plan_properties(plan_path):
    names = set()
    for _, entries in report.read_plan(plan_path):
        for entry in entries:
            if not entry.startswith("test:"):
                module, _, label = entry.partition(".")
                names.add((module, label))
    return names


def run_points(data_path, properties):
    """Points hit by one run, and every line and branch point it holds."""
    hit, present = set(), set()
    for point, count in report.read_points(data_path).items():
        if point.kind not in ("line", "branch") or not report.selected(
                point.file, ["rtl/"], ["rtl/chk/"]):
            continue
        keys = [("line", point.file, line) for line in
                (point.lines or ({point.line} if point.kind == "line" else set()))]
        if point.kind == "branch":
            keys.append(("branch", point.file, point.line, point.comment))
        present.update(keys)
        if count > 0:
            hit.update(keys)
    for key, count in report.read_user_covers(data_path).items():
        if key in properties and count > 0:
            hit.add(("cover",) + key)
    return hit, present


def run_cycles(log_path):
    if not os.path.exists(log_path):
        return None
    found = re.findall(r"^cycles=(\d+)", open(log_path, encoding="utf-8",
                                                errors="replace").read(), re.M)
    return int(found[-1]) if found else None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default="build/cov", help="build folder of make coverage-all")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv/tests/list.txt"))
    parser.add_argument("--plan", default=os.path.join(ROOT, "doc/verification.rst"))
    parser.add_argument("--max-cycles", type=int, default=1_000_000,
                        help="longest run that may be picked, unless named by --need")
    parser.add_argument("--test-cost", type=int, default=300_000)
    parser.add_argument("--need", default="", help="runs picked first, comma-separated labels")
    parser.add_argument("--line", type=float, required=True, help="line figure to reach, percent")
    parser.add_argument("--branch", type=float, required=True,
                        help="branch figure to reach, percent")
    args = parser.parse_args()

    properties = plan_properties(args.plan)
    tests = read_list(args.list)
    hits, cycles, present = {}, {}, set()
    for test in tests:
        data = os.path.join(args.build, "dat", f"{test.label}.dat")
        count = run_cycles(os.path.join(args.build, "log", f"{test.label}.log"))
        if not os.path.exists(data) or count is None:
            continue
        hits[test.label], points = run_points(data, properties)
        present |= points
        cycles[test.label] = count
    if not hits:
        sys.exit(f"no coverage file with a cycles line under {args.build}")
    lines = sum(1 for key in present if key[0] == "line")
    branches = sum(1 for key in present if key[0] == "branch")

    def figures(covered):
        return (100.0 * sum(1 for key in covered if key[0] == "line") / lines,
                100.0 * sum(1 for key in covered if key[0] == "branch") / branches,
                sum(1 for key in covered if key[0] == "cover"))

    chosen = [label for label in args.need.split(",") if label]
    for label in chosen:
        if label not in hits:
            sys.exit(f"no coverage data of {label}")
    covered = set().union(*(hits[label] for label in chosen)) if chosen else set()
    names = {label.rsplit("_", 1)[0] for label in chosen}

    def worth(label):
        new = hits[label] - covered
        weight = len(new) + PLAN_WEIGHT * sum(1 for key in new if key[0] == "cover")
        extra = 0 if label.rsplit("_", 1)[0] in names else args.test_cost
        return weight / (cycles[label] + extra)

    while True:
        line_figure, branch_figure, reached = figures(covered)
        if line_figure >= args.line and branch_figure >= args.branch \
                and reached == len(properties):
            break
        open_runs = [label for label in hits if label not in chosen
                     and cycles[label] <= args.max_cycles and hits[label] - covered]
        if not open_runs:
            print(f"# stopped: no further run adds a point", file=sys.stderr)
            break
        best = max(open_runs, key=worth)
        chosen.append(best)
        covered |= hits[best]
        names.add(best.rsplit("_", 1)[0])

    line_figure, branch_figure, reached = figures(covered)
    print(f"# {len(chosen)} runs, {sum(cycles[label] for label in chosen):,} cycles: "
          f"lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
          f"plan cover properties {reached}/{len(properties)}", file=sys.stderr)
    # longest first, the order in which the coverage runs start
    order = sorted((test for test in tests if test.label in chosen),
                   key=lambda test: -cycles[test.label])
    width = max(len(test.name) for test in order)
    for test in order:
        print(f"{test.name:{width}s}  {test.seed}")
    return 0 if reached == len(properties) else 1


if __name__ == "__main__":
    sys.exit(main())
