#!/usr/bin/env python3
# =============================================================================
# run_units.py : run the unit benches
# =============================================================================
"""Run each unit bench named by its bench.f file list.

A bench.f holds the sources and the --top option of one bench, with paths from
the repository root. A bench passes when the simulator exits 0, the log holds a
line starting with PASS and no line starting with FAIL. Each bench runs in a
folder of its own under the build folder.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
from job_pool import JobPool, run_folder  # noqa: E402

BUILD_ERROR = re.compile(r"^\S+:\d+: error:", re.M)


def run_bench(bench, args, pool):
    name = os.path.basename(os.path.dirname(bench))
    log_path = os.path.join(args.build, f"{name}.log")
    folder = run_folder(os.path.join(args.build, "run", name), ROOT)
    command = shlex.split(args.sim) + ["-f", bench, "--seed", args.seed]
    try:
        with pool.slot():
            result = subprocess.run(command, cwd=folder, capture_output=True, text=True,
                                    timeout=args.timeout)
        log = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        log = (expired.stdout or b"").decode(errors="replace") + "\nTIMEOUT\n"
        code = -1
    except OSError as error:
        log = f"could not start the simulator: {error}\n"
        code = -1
    with open(log_path, "w", encoding="utf-8") as handle:
        handle.write(log)
    ok = (code == 0 and re.search(r"^PASS", log, re.M)
          and not re.search(r"^FAIL", log, re.M))
    return name, bool(ok), log, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default="build/unit")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("-j", "--jobs", type=int, default=1, help="benches at a time")
    parser.add_argument("benches", nargs="+")
    args = parser.parse_args()

    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    benches = [os.path.relpath(os.path.abspath(bench), ROOT) for bench in args.benches]
    pool = JobPool(args.jobs)
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as workers:
        futures = [workers.submit(run_bench, bench, args, pool) for bench in benches]
        for future in concurrent.futures.as_completed(futures):
            name, ok, log, log_path = future.result()
            if ok:
                passed += 1
                print(f"PASS unit {name}", flush=True)
            else:
                failed += 1
                tag = "BUILD-ERROR" if BUILD_ERROR.search(log) else "FAIL"
                print(f"{tag} unit {name} (log {log_path})", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
