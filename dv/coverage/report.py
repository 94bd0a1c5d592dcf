#!/usr/bin/env python3
# =============================================================================
# report.py : line and branch coverage of the RTL per file
# =============================================================================
"""Line and branch coverage of the RTL from a merged Verilator coverage file.

Points of every instance of a module are counted together, so a point is hit
when any instance hit it. A line is covered when a line or branch point whose
line set holds it was hit. Verilator puts the header line of an enclosing
block or generate loop into the sets of the points nested in it, and that
header runs whenever any of them does. An empty else arm has no line of its
own and counts as a branch only.

The cover properties of the test plan are checked on the coverage data. The
plan points that name tests are checked with --plan-tests on the results of
the top-level test run, because the coverage runs are a subset of the list.
"""

import argparse
import collections
import filecmp
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
POINT = re.compile(r"^C '(.*)' (\d+)$")
FIELD_SEPARATOR = "\x01"
VALUE_SEPARATOR = "\x02"

Point = collections.namedtuple("Point", "file line kind comment lines")
Exclusion = collections.namedtuple("Exclusion", "file first last reason number")


# -----------------------------------------------------------------------------
# Input
# -----------------------------------------------------------------------------
def parse_set(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return frozenset(lines)


def read_points(path):
    """Return {Point: count} with the instances of a module summed."""
    counts = collections.Counter()
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                sys.exit(f"{path}:{number}: unparsed line: {text[:80]!r}")
            fields = {}
            for field in match.group(1).split(FIELD_SEPARATOR):
                if not field:
                    continue
                if VALUE_SEPARATOR not in field:
                    sys.exit(f"{path}:{number}: unparsed field {field!r}")
                key, value = field.split(VALUE_SEPARATOR, 1)
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    sys.exit(f"{path}:{number}: point without field {key}")
            line = int(fields["l"])
            lines = parse_set(fields["S"]) if "S" in fields else frozenset()
            point = Point(os.path.normpath(fields["f"]), line, fields["t"],
                          (fields.get("o", ""), fields.get("n", "")), lines)
            counts[point] += int(match.group(2))
    return counts


def read_user_covers(path):
    """Return {(module, label): count} of the cover properties."""
    counts = collections.Counter()
    with open(path, encoding="utf-8", errors="strict") as handle:
        for raw in handle:
            match = POINT.match(raw.rstrip("\n"))
            if not match:
                continue
            fields = dict(field.split(VALUE_SEPARATOR, 1)
                          for field in match.group(1).split(FIELD_SEPARATOR) if field)
            if fields.get("t") == "user" and fields.get("page", "").startswith("v_user/"):
                module = fields["page"][len("v_user/"):]
                counts[(module, fields.get("o", ""))] += int(match.group(2))
    return counts


def read_plan(path):
    """Cover points of the test plan: [(point, [names])] from its cover table.

    The table is the first one under the heading "Cover points". Its first
    column names the point and its last column lists cover properties as
    module.label and tests as test:name, separated by commas.
    """
    if not os.path.exists(path):
        sys.exit(f"missing test plan {path}")
    lines = open(path, encoding="utf-8").read().splitlines()
    heading = [number for number, text in enumerate(lines)
               if text.strip().lower().endswith("cover points")
               and number + 1 < len(lines) and set(lines[number + 1].strip()) == {"="}]
    if not heading:
        sys.exit(f"{path}: no section headed 'Cover points'")
    rules = [number for number in range(heading[0] + 2, len(lines))
             if re.fullmatch(r"=+( +=+)+", lines[number].strip())]
    if len(rules) < 3:
        sys.exit(f"{path}: the cover point table is not a simple table")
    first, header_end, last = rules[0], rules[1], rules[2]
    starts = [match.start() for match in re.finditer(r"=+", lines[first])]
    rows = []
    for text in lines[header_end + 1:last]:
        if not text.strip():
            continue
        point, names = text[:starts[1]].strip(), text[starts[-1]:].strip()
        if point or not rows:
            rows.append([point, names])
        else:
            rows[-1][1] += " " + names
    plan = []
    for point, names in rows:
        words = [word.strip("` ") for word in names.replace(",", " ").split()]
        plan.append((point, [word for word in words if word]))
    return plan


def read_passed_runs(path):
    """Labels of the runs that passed, from a result table whose last column
    is the result and whose first line is a header."""
    passed = set()
    if not os.path.exists(path):
        sys.exit(f"missing result table {path}")
    for line in open(path, encoding="utf-8").read().splitlines()[1:]:
        words = line.split()
        if len(words) >= 2 and not line.startswith("#") and words[-1] == "pass":
            passed.add(words[0])
    return passed


def check_plan(plan, covers, passed, kind):
    """Return the points checked, the number reached and a problem line for
    each miss. kind is "cover" for the cover properties and "test" for the
    tests that the points name."""
    problems = []
    reached = checked = 0
    for point, names in plan:
        if not names:
            problems.append(f"cover point '{point}': names no cover property or test")
            continue
        names = [name for name in names if name.startswith("test:") == (kind == "test")]
        if not names:
            continue
        checked += 1
        missed = []
        for name in names:
            if name.startswith("test:"):
                test = name[len("test:"):]
                if not any(label == test or re.fullmatch(rf"{re.escape(test)}_\d+", label)
                           for label in passed):
                    missed.append(f"no passing run of {test}")
                continue
            module, _, label = name.partition(".")
            if (module, label) not in covers:
                missed.append(f"no cover property {name} in the data")
            elif covers[(module, label)] == 0:
                missed.append(f"{name} not reached")
        problems += [f"cover point '{point}': {reason}" for reason in missed]
        reached += 0 if missed else 1
    return checked, reached, problems


def plan_tests_only(args):
    """Check the plan points that name tests against a top-level test run."""
    plan = read_plan(args.plan)
    checked, reached, problems = check_plan(plan, {}, read_passed_runs(args.plan_tests), "test")
    print(f"test plan points named by tests: {reached}/{checked} with a passing run")
    for problem in problems:
        print(f"ERROR {problem}")
    if problems:
        return 1
    print("PASS every test that a plan point names passed")
    return 0


def read_exclusions(path, source):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 3)
            if len(words) < 4:
                sys.exit(f"{path}:{number}: expected 'file first[-last] anchor reason'")
            span = words[1].split("-", 1)
            if not all(part.isdigit() for part in span):
                sys.exit(f"{path}:{number}: bad line range {words[1]}")
            first, last = int(span[0]), int(span[-1])
            copy = os.path.join(source, words[0])
            if not os.path.exists(copy):
                sys.exit(f"{path}:{number}: no file {words[0]}")

            # the anchor catches a range left behind by an edit of the file
            with open(copy, encoding="utf-8") as handle:
                lines = handle.read().splitlines()
            if first < 1 or first > last or last > len(lines) or words[2] not in lines[first - 1]:
                sys.exit(f"{path}:{number}: line {first} of {words[0]} does not hold "
                         f"'{words[2]}'")
            exclusions.append(Exclusion(os.path.normpath(words[0]), first, last, words[3],
                                        number))
    return exclusions


def read_file_list(path):
    if not os.path.exists(path):
        sys.exit(f"missing file list {path}")
    with open(path, encoding="utf-8") as handle:
        return [os.path.normpath(word) for word in handle.read().split()
                if not word.startswith(("-", "+"))]


# -----------------------------------------------------------------------------
# Measures
# -----------------------------------------------------------------------------
class FileCoverage:
    def __init__(self):
        self.line_hits = {}
        self.branches = {}

    def add(self, point, count):
        if point.kind not in ("line", "branch"):
            return
        # an implied else has no line of its own
        lines = point.lines or ({point.line} if point.kind == "line" else set())
        for line in lines:
            self.line_hits[line] = self.line_hits.get(line, False) or count > 0
        if point.kind == "branch":
            self.branches[point] = count > 0

    def uncovered_lines(self):
        return sorted(line for line, hit in self.line_hits.items() if not hit)

    def uncovered_branches(self):
        return sorted((point for point, hit in self.branches.items() if not hit),
                      key=lambda point: (point.line, point.comment))


def selected(path, prefixes, skips):
    return (any(path.startswith(prefix) for prefix in prefixes)
            and not any(path.startswith(skip) for skip in skips))


def apply_exclusions(files, exclusions):
    problems = []
    for exclusion in exclusions:
        coverage = files.get(exclusion.file)
        span = range(exclusion.first, exclusion.last + 1)
        removed_lines = [line for line in span if coverage and line in coverage.line_hits]
        removed_branches = [point for point in (coverage.branches if coverage else {})
                            if point.line in span]
        where = f"exclusion line {exclusion.number} ({exclusion.file} " \
                f"{exclusion.first}-{exclusion.last})"
        if not removed_lines and not removed_branches:
            problems.append(f"{where} matches no coverage point")
            continue
        hit = [line for line in removed_lines if coverage.line_hits[line]]
        hit += [point.line for point in removed_branches if coverage.branches[point]]
        if hit:
            problems.append(f"{where} is hit at line {min(hit)}, so it is reachable")
        for line in removed_lines:
            del coverage.line_hits[line]
        for point in removed_branches:
            del coverage.branches[point]
    return problems


def areas(lines, instrumented):
    """Group uncovered lines, bridging lines that carry no point."""
    groups = []
    for line in lines:
        if groups:
            previous = groups[-1][-1]
            between = range(previous + 1, line)
            if not any(gap in instrumented for gap in between):
                groups[-1].append(line)
                continue
        groups.append([line])
    return groups


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("data", nargs="?", help="merged coverage file")
    parser.add_argument("--line", type=float, help="line threshold, percent")
    parser.add_argument("--branch", type=float, help="branch threshold, percent")
    parser.add_argument("--plan-tests", default=None,
                        help="result table of a top-level test run: check only the plan "
                             "points that name tests")
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv/coverage/exclusions.txt"))
    parser.add_argument("--uncovered", default="build/cov/uncovered.txt")
    parser.add_argument("--include", action="append", default=None,
                        help="path prefix to report (repeatable), default rtl/")
    parser.add_argument("--skip", action="append", default=None,
                        help="path prefix to leave out (repeatable), default rtl/chk/")
    parser.add_argument("--source", default=None,
                        help="source snapshot of the run, default src next to the data file")
    parser.add_argument("--file-list", default="rtl/cbr.f",
                        help="file list whose files without any point are named")
    parser.add_argument("--largest", type=int, default=20, help="largest uncovered areas shown")
    parser.add_argument("--plan", default=os.path.join(ROOT, "doc/verification.rst"),
                        help="test plan with the cover point table")
    args = parser.parse_args()
    if args.plan_tests:
        return plan_tests_only(args)
    if args.data is None or args.line is None or args.branch is None:
        parser.error("a coverage file, --line and --branch are needed")
    prefixes = args.include or ["rtl/"]
    skips = args.skip or ["rtl/chk/"]

    if not os.path.exists(args.data):
        sys.exit(f"missing coverage file {args.data}")
    source = args.source or os.path.join(os.path.dirname(os.path.abspath(args.data)), "src")
    if not os.path.isdir(source):
        sys.exit(f"missing source snapshot {source}")
    counts = read_points(args.data)
    files = collections.defaultdict(FileCoverage)
    covers = collections.Counter()
    for point, count in counts.items():
        if point.kind not in ("line", "branch"):
            covers[(point.file, point.line, point.comment)] += count
        if selected(point.file, prefixes, skips):
            files[point.file].add(point, count)
    if not files:
        sys.exit(f"{args.data}: no line or branch point under {' '.join(prefixes)}")
    instrumented = {path: set(coverage.line_hits) for path, coverage in files.items()}

    problems = apply_exclusions(files, read_exclusions(args.exclusions, source))

    # line numbers are those of the snapshot
    for path in sorted(files):
        copy, current = os.path.join(source, path), os.path.join(ROOT, path)
        if not os.path.exists(copy):
            problems.append(f"{path} is missing from the snapshot {source}")
        elif not os.path.exists(current) or not filecmp.cmp(copy, current, shallow=False):
            problems.append(f"{path} changed since the coverage run")

    # per-file table
    print(f"{'file':40s} {'lines':>13s} {'line %':>7s} {'branches':>13s} {'br %':>7s}")
    total_lines = total_line_hits = total_branches = total_branch_hits = 0
    for path in sorted(files):
        coverage = files[path]
        lines = len(coverage.line_hits)
        line_hits = sum(coverage.line_hits.values())
        branches = len(coverage.branches)
        branch_hits = sum(coverage.branches.values())
        total_lines += lines
        total_line_hits += line_hits
        total_branches += branches
        total_branch_hits += branch_hits
        print(f"{path:40s} {line_hits:6d}/{lines:<6d} {percent(line_hits, lines):7.1f} "
              f"{branch_hits:6d}/{branches:<6d} {percent(branch_hits, branches):7.1f}")
    for path in sorted(set(read_file_list(os.path.join(source, args.file_list))) - set(files)):
        if selected(path, prefixes, skips):
            print(f"{path:40s} {'no line or branch point':>37s}")
    line_total = percent(total_line_hits, total_lines)
    branch_total = percent(total_branch_hits, total_branches)
    print(f"{'total':40s} {total_line_hits:6d}/{total_lines:<6d} {line_total:7.1f} "
          f"{total_branch_hits:6d}/{total_branches:<6d} {branch_total:7.1f}")

    # uncovered lines and branches
    all_areas = []
    os.makedirs(os.path.dirname(os.path.abspath(args.uncovered)), exist_ok=True)
    with open(args.uncovered, "w", encoding="utf-8") as out:
        for path in sorted(files):
            coverage = files[path]
            for group in areas(coverage.uncovered_lines(), instrumented[path]):
                span = f"{group[0]}" if len(group) == 1 else f"{group[0]}-{group[-1]}"
                out.write(f"line   {path}:{span} ({len(group)} lines)\n")
                all_areas.append((len(group), path, span))
            for point in coverage.uncovered_branches():
                out.write(f"branch {path}:{point.line} {point.comment[0]} "
                          f"(point {point.comment[1]})\n")
        for (path, line, comment), count in sorted(covers.items()):
            if count == 0:
                out.write(f"cover  {path}:{line} {comment[0]}\n")
    if covers:
        hit = sum(1 for count in covers.values() if count)
        print(f"cover points (all files): {hit}/{len(covers)} hit")
    print(f"uncovered lines, branches and cover points listed in {args.uncovered}")

    # cover properties of the test plan
    plan = read_plan(args.plan)
    checked, reached, plan_problems = check_plan(plan, read_user_covers(args.data), set(),
                                                 "cover")
    print(f"test plan points with cover properties: {reached}/{checked} reached "
          f"(the other {len(plan) - checked} name tests only, checked by make test-plan)")
    problems += plan_problems

    if args.largest and all_areas:
        print(f"largest uncovered areas:")
        for size, path, span in sorted(all_areas, key=lambda area: (-area[0], area[1]))[
                :args.largest]:
            print(f"  {size:4d}  {path}:{span}")

    # verdict
    status = 0
    for problem in problems:
        print(f"ERROR {problem}")
        status = 1
    if line_total < args.line:
        print(f"FAIL line coverage {line_total:.1f}% below {args.line:g}%")
        status = 1
    if branch_total < args.branch:
        print(f"FAIL branch coverage {branch_total:.1f}% below {args.branch:g}%")
        status = 1
    if status == 0:
        print(f"PASS line {line_total:.1f}%, branch {branch_total:.1f}%")
    return status


if __name__ == "__main__":
    sys.exit(main())
