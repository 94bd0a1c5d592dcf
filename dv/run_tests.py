#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs the top-level test list in parallel
# =============================================================================
"""Run the top-level tests of dv/tests/list.txt.

Each list line is "name seed [options]". The options are passed to the
simulator as they are, except the word "random-init", which is replaced by the
--random-init template. In both templates the word SEED becomes the seed.
With --regress every run gets +regress, the full length of the long tests.
Each run starts in a folder of its own under the build folder, and the
result of every run is written to results.txt there.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
from job_pool import JobPool, run_folder  # noqa: E402

FILE_LISTS = ["rtl/cbr.f", "rtl/cbr_chk.f", "dv/tb.f"]
MODEL_C = "dv/model/cbr_flash_model.c"
RANDOM_INIT_WORD = "random-init"
SIM_NOT_STARTED = "simulator did not start"


class Test:
    def __init__(self, name, seed, options, line_number):
        self.name = name
        self.seed = seed
        self.options = options
        self.line_number = line_number
        self.random_init = RANDOM_INIT_WORD in options

    @property
    def label(self):
        return f"{self.name}_{self.seed}"


def read_list(path):
    tests = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            words = shlex.split(line)
            if len(words) < 2 or not words[1].isdigit():
                sys.exit(f"{path}:{number}: expected 'name seed [options]': {raw.rstrip()}")
            tests.append(Test(words[0], int(words[1]), words[2:], number))
    return tests


def read_known(path):
    """Failing tests of the known-issues list of the README.

    The list is the section headed "Known issues". A line of the form
    "- ``name``: reason" names a test by the name it has in the test list.
    """
    known = {}
    if not os.path.exists(path):
        sys.exit(f"{path}: known-issues list not found")
    in_section = False
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.rstrip()
            if line.startswith("## "):
                in_section = line[3:].strip().lower() == "known issues"
                continue
            if not in_section:
                continue
            match = re.match(r"^- ``([A-Za-z0-9_]+)``: (.+)$", line)
            if match:
                known[match.group(1)] = match.group(2)
    return known


def command_for(test, args):
    command = shlex.split(args.sim.replace("SEED", str(test.seed)))
    for file_list in args.file_lists:
        command += ["-f", file_list]
    command += [f"dv/tests/{test.name}.sv", MODEL_C]
    for option in test.options:
        if option == RANDOM_INIT_WORD:
            if not args.random_init:
                raise ValueError("random-init requested but --random-init is not set")
            command += shlex.split(args.random_init.replace("SEED", str(test.seed)))
        else:
            command.append(option)
    command += [f"+test={test.name}", f"+seed={test.seed}"]
    if args.regress:
        command.append("+regress")
    return command


def run_one(test, args, pool):
    log_path = os.path.join(args.build, f"{test.label}.log")
    folder = run_folder(os.path.join(args.build, "run", test.label), ROOT)
    try:
        command = command_for(test, args)
    except ValueError as error:
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(f"{error}\n")
        return test, False, f"{SIM_NOT_STARTED}: {error}", 0.0
    # the time on a slot, without the wait for it
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            with pool.slot():
                start = time.monotonic()
                result = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                        timeout=args.timeout, check=False)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
        except OSError as error:
            log.write(f"\ncould not start the simulator: {error}\n")
            return test, False, SIM_NOT_STARTED, time.monotonic() - start
    elapsed = time.monotonic() - start
    if code is None:
        return test, False, f"time-out after {args.timeout} s", elapsed
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    passed_line = re.search(rf"^TEST PASSED {re.escape(test.name)}$", text, re.M)
    failed_line = re.search(r"^TEST FAILED .*$", text, re.M)
    if failed_line:
        return test, False, failed_line.group(0), elapsed
    if code != 0:
        first_error = re.search(r"^(.*:\s*error:.*|\s*(ERROR|%Error|Error|FATAL|Fatal)\b.*)$", text,
                                re.M)
        detail = f": {first_error.group(0).strip()}" if first_error else ""
        return test, False, f"exit code {code}{detail}", elapsed
    if not passed_line:
        return test, False, "no TEST PASSED line", elapsed
    return test, True, "", elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", required=True,
                        help="simulator command prefix; SEED is replaced by the seed")
    parser.add_argument("--random-init", default="",
                        help="options for a random start state; SEED is replaced by the seed")
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--known", default="README.md")
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--file-list", dest="file_lists", action="append",
                        help="file list to compile (repeatable), default: " + " ".join(FILE_LISTS))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--regress", action="store_true",
                        help="full length of the long tests (+regress)")
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()
    if not args.file_lists:
        args.file_lists = FILE_LISTS

    os.chdir(ROOT)
    for path in args.file_lists + [MODEL_C]:
        if not os.path.exists(path):
            sys.exit(f"missing {path}")
    tests = read_list(args.list)
    if args.names:
        tests = [test for test in tests if test.name in args.names]
    if not tests:
        sys.exit("no tests to run")
    for test in tests:
        if not os.path.exists(f"dv/tests/{test.name}.sv"):
            sys.exit(f"{args.list}:{test.line_number}: no file dv/tests/{test.name}.sv")
    known = read_known(args.known)
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    pool = JobPool(args.jobs)

    results_path = os.path.join(args.build, "results.txt")
    if os.path.exists(results_path):
        os.remove(results_path)
    results = []
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as workers:
        futures = [workers.submit(run_one, test, args, pool) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, ok, reason, elapsed = future.result()
            results.append(f"{test.label:32s} {elapsed:8.1f} {'pass' if ok else 'fail'}\n")
            if ok:
                passed += 1
                note = " (listed as known issue, now passes)" if test.name in known else ""
                print(f"PASS  {test.label:32s} {elapsed:7.1f} s{note}", flush=True)
            elif test.name in known and not reason.startswith(SIM_NOT_STARTED):
                known_failed += 1
                print(f"KNOWN {test.label:32s} {reason} | {known[test.name]}", flush=True)
            else:
                failed += 1
                print(f"FAIL  {test.label:32s} {reason} (log {args.build}/{test.label}.log)",
                      flush=True)
    with open(results_path, "w", encoding="utf-8") as handle:
        handle.write(f"{'run':32s} {'run_s':>8s} result\n")
        handle.writelines(sorted(results))
    print(f"{known_failed} known")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
