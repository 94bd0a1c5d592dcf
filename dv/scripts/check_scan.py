#!/usr/bin/env python3
# =============================================================================
# check_scan.py : margin scan edges against double-precision interpolation
# =============================================================================
"""Check the interpolated edges of dumped margin scans in double precision.

Each dump file holds one or more scans:

    SCAN <label> <nominal>
    LOG <code> <fail_program> <fail_erase>      one line per step-log entry
    EDGE <name> <found> <at_nominal> <position>  P1, P16, E1 and E16
    END

For every found edge the bracket is rebuilt from the step log: on the program
side a is the highest logged code with F_P < K and b the lowest with F_P >= K,
on the erase side a is the lowest logged code with F_E < K and b the highest
with F_E >= K, and b must be next to a. The edge a + d (K - F(a)) / (F(b) -
F(a)) is evaluated in float64 and the reported position, in sixteenths of a
step, must lie within 1/16 step of it.
"""

import argparse
import sys

import numpy as np

EDGES = {"P1": (1, +1), "P16": (16, +1), "E1": (1, -1), "E16": (16, -1)}
TOLERANCE = 1.0 / 16.0


class DumpError(Exception):
    pass


def parse(path):
    scans = []
    current = None
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words or words[0].startswith("#"):
                continue
            where = f"{path}:{number}"
            try:
                if words[0] == "SCAN" and len(words) == 3 and current is None:
                    current = {"label": words[1], "nominal": int(words[2]), "log": [],
                               "edges": {}, "where": where}
                elif words[0] == "LOG" and len(words) == 4 and current is not None:
                    current["log"].append(tuple(int(word) for word in words[1:]))
                elif words[0] == "EDGE" and len(words) == 5 and current is not None:
                    if words[1] not in EDGES or words[1] in current["edges"]:
                        raise DumpError(f"{where}: bad edge name {words[1]}")
                    current["edges"][words[1]] = tuple(int(word) for word in words[2:])
                elif words[0] == "END" and len(words) == 1 and current is not None:
                    if set(current["edges"]) != set(EDGES) or not current["log"]:
                        raise DumpError(f"{where}: scan {current['label']} is incomplete")
                    scans.append(current)
                    current = None
                else:
                    raise DumpError(f"{where}: cannot parse: {raw.rstrip()}")
            except ValueError as error:
                raise DumpError(f"{where}: {error}") from error
    if current is not None:
        raise DumpError(f"{path}: scan {current['label']} has no END")
    return scans


def bracket(codes, counts, criterion, direction):
    below = codes[counts < criterion]
    reached = codes[counts >= criterion]
    if direction > 0:
        a = below.max() if below.size else None
        b = reached.min() if reached.size else None
    else:
        a = below.min() if below.size else None
        b = reached.max() if reached.size else None
    if a is None or b is None or b != a + direction:
        return None
    return int(a), int(b)


def check_scan(scan, errors, rows):
    log = np.array(scan["log"], dtype=np.int64)
    codes = log[:, 0]
    nominal = scan["nominal"]
    label = scan["label"]
    if codes[0] != nominal:
        errors.append(f"{label}: first log entry is code {codes[0]}, not nominal {nominal}")
    if np.unique(codes).size != codes.size:
        errors.append(f"{label}: a code is logged twice")
    for name, (criterion, direction) in EDGES.items():
        found, at_nominal, position = scan["edges"][name]
        counts = log[:, 1] if direction > 0 else log[:, 2]
        nominal_count = counts[0]
        tag = f"{label} {name}"
        if not found:
            if nominal_count >= criterion:
                errors.append(f"{tag}: not found, but F(nominal) {nominal_count} reaches K")
            elif bracket(codes, counts, criterion, direction) is not None:
                errors.append(f"{tag}: not found, but the log brackets the edge")
            continue
        if at_nominal:
            if nominal_count < criterion or position != 16 * nominal:
                errors.append(f"{tag}: at nominal with F(nominal) {nominal_count} and "
                              f"position {position}")
            continue
        if nominal_count >= criterion:
            errors.append(f"{tag}: F(nominal) {nominal_count} reaches K but not at nominal")
            continue
        ends = bracket(codes, counts, criterion, direction)
        if ends is None:
            errors.append(f"{tag}: found, but the log holds no adjacent bracket")
            continue
        a, b = ends
        fail_a = int(counts[codes == a][0])
        fail_b = int(counts[codes == b][0])
        rows.append((tag, a, fail_a, fail_b, criterion, direction, position))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dumps", nargs="+", help="scan dump files")
    args = parser.parse_args()

    errors = []
    rows = []
    scan_count = 0
    for path in args.dumps:
        try:
            scans = parse(path)
        except (OSError, DumpError) as error:
            errors.append(str(error))
            continue
        if not scans:
            errors.append(f"{path}: no scan")
        for scan in scans:
            check_scan(scan, errors, rows)
        scan_count += len(scans)

    worst = 0.0
    if rows:
        a = np.array([row[1] for row in rows], dtype=np.float64)
        fail_a = np.array([row[2] for row in rows], dtype=np.float64)
        fail_b = np.array([row[3] for row in rows], dtype=np.float64)
        criterion = np.array([row[4] for row in rows], dtype=np.float64)
        direction = np.array([row[5] for row in rows], dtype=np.float64)
        reported = np.array([row[6] for row in rows], dtype=np.float64) / 16.0
        exact = a + direction * (criterion - fail_a) / (fail_b - fail_a)
        error = np.abs(reported - exact)
        worst = float(error.max())
        for index in np.nonzero(error > TOLERANCE)[0]:
            errors.append(f"{rows[index][0]}: position {reported[index]:.4f} steps, "
                          f"double precision {exact[index]:.6f}")

    for message in errors:
        print(f"ERROR {message}")
    print(f"check_scan: {scan_count} scans, {len(rows)} interpolated edges, "
          f"largest difference {worst:.6f} steps, {len(errors)} errors")
    if errors or scan_count == 0:
        print("FAIL check_scan")
        return 1
    print("PASS check_scan")
    return 0


if __name__ == "__main__":
    sys.exit(main())
