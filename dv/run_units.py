#!/usr/bin/env python3
# =============================================================================
# run_units.py : run the unit benches
# =============================================================================
"""Run each unit bench named by its bench.f file list.

A bench.f holds the sources and the --top option of one bench, with paths from
the repository root. A bench passes when the simulator exits 0, the log holds a
line starting with PASS and no line starting with FAIL.
"""

import argparse
import os
import re
import shlex
import subprocess
import sys

BUILD_ERROR = re.compile(r"^\S+:\d+: error:", re.M)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default="build/unit")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("benches", nargs="+")
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    passed = failed = 0
    for bench in args.benches:
        name = os.path.basename(os.path.dirname(bench))
        log_path = os.path.join(args.build, f"{name}.log")
        command = shlex.split(args.sim) + ["-f", bench, "--seed", args.seed]
        try:
            result = subprocess.run(command, capture_output=True, text=True,
                                    timeout=args.timeout)
            log = result.stdout + result.stderr
            code = result.returncode
        except subprocess.TimeoutExpired as expired:
            log = (expired.stdout or b"").decode() + "\nTIMEOUT\n"
            code = -1
        open(log_path, "w").write(log)
        ok = (code == 0 and re.search(r"^PASS", log, re.M)
              and not re.search(r"^FAIL", log, re.M))
        if ok:
            passed += 1
            print(f"PASS unit {name}")
        else:
            failed += 1
            tag = "BUILD-ERROR" if BUILD_ERROR.search(log) else "FAIL"
            print(f"{tag} unit {name} (log {log_path})")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
