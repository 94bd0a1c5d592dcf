#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines of one unit into the table
# =============================================================================
"""Draw one-line faults for a unit and append them to table.csv.

Lines are drawn once with shuf. Each drawn line gets the first operator of the
fixed list that applies to it. Rows are only ever appended.
"""

import argparse
import csv
import os
import re
import subprocess
import sys

TABLE = os.path.join(os.path.dirname(__file__), "table.csv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"\+ 1", "- 1"),
    (r"- 1", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~(?=[A-Za-z_(])", ""),
    (r"!(?=[A-Za-z_(])", ""),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"),
    (r"\^", "&"),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|busy|done|grant|req|en|count|_q\b)")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|logic\s+\w+;|localparam|parameter|typedef|\)|\(|end|begin|always|assert|assume|cover|for\s*\()")


def candidates(path):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            body = text.split("//")[0]
            if not body.strip() or SKIP.match(body) or "rst_n" in body:
                continue
            line = text.rstrip("\n")
            changed = mutate(line)
            if changed is not None and changed.strip() != line.strip():
                rows.append((number, line))
    return rows


def mutate(text):
    body, sep, comment = text.partition("//")
    lead = ""
    match = re.match(r"^(\s*\w[\w\[\]\.:]*\s*<=)(.*)$", body)
    if match:
        lead, body = match.group(1), match.group(2)
    for pattern, replacement in OPERATORS:
        new_body, count = re.subn(pattern, replacement, body, count=1)
        if count:
            return lead + new_body + sep + comment
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="test that runs the mutants of this unit")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    control, data = [], []
    for path in args.files:
        for number, text in candidates(path):
            entry = f"{path}\t{number}\t{text}"
            (control if CONTROL.search(text) else data).append(entry)

    half = args.count // 2
    picks = []
    for pool, want in ((control, args.count - half), (data, half)):
        if not pool:
            continue
        drawn = subprocess.run(["shuf", "-n", str(want)], input="\n".join(pool) + "\n",
                               capture_output=True, text=True, check=True).stdout.splitlines()
        picks += drawn
    if len(picks) < args.count:
        rest = [entry for entry in control + data if entry not in picks]
        picks += subprocess.run(["shuf", "-n", str(args.count - len(picks))],
                                input="\n".join(rest) + "\n", capture_output=True,
                                text=True, check=True).stdout.splitlines()

    exists = os.path.exists(TABLE)
    rows = list(csv.DictReader(open(TABLE))) if exists else []
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    with open(TABLE, "a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        if not exists:
            writer.writeheader()
        for entry in picks:
            path, number, text = entry.split("\t", 2)
            new = mutate(text)
            if new is None:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            writer.writerow({"id": f"M{next_id:02d}", "unit": args.unit, "file": path,
                             "line": number, "kind": kind, "old": text.strip(),
                             "new": new.strip(), "test": args.test})
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
