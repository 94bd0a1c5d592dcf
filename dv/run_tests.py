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

A test that fails is waived only as listed in the section "Known issues" of
the README. An entry there starts with "- ``name``: " and the reason, may go
on over indented lines, and names the failure it waives as "Signature
``text``". A failing run of a listed test counts as KNOWN only when all of
these hold:

- the simulator ended by itself with a nonzero code and the log closes with
  "TEST FAILED <name> errors=<n>" from the bench's finish;
- the log holds exactly n check lines "[<time>] ERROR <message>", at least
  one, and every message contains the text of the signature, so a watchdog
  expiry or a protocol error, which add to n without such a line, fails;
- the only error line of the simulator itself (--sim-error, the message in
  group 1) is the closing "test <name> failed" of finish, so a failed
  assertion, a $fatal or any other $error fails;
- no other line names an error, a fatal or the watchdog.

Every other failure of a listed test, or one of a test listed without a
signature, is a FAIL. A listed test that passes is marked as such. Proofs
are listed the same way with a property name as their signature, and
--known-list prints every entry as "name<TAB>signature" for formal/run.sh.
"""

import argparse
import collections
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
CHECK_LINE = re.compile(r"^\[\d+\] ERROR (.*)$")
OTHER_ERROR = re.compile(r"\b(error|fatal|watchdog)\b", re.I)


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


Known = collections.namedtuple("Known", "reason signature")


def read_known(path):
    """Entries of the known-issues list of the README: {name: Known}.

    The signature is None when the entry gives none.
    """
    if not os.path.exists(path):
        sys.exit(f"{path}: known-issues list not found")
    entries = {}
    name = None
    in_section = False
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.rstrip()
            if line.startswith("## "):
                in_section = line[3:].strip().lower() == "known issues"
                name = None
                continue
            if not in_section:
                continue
            match = re.match(r"^- ``([A-Za-z0-9_]+)``: (.+)$", line)
            if match:
                name = match.group(1)
                entries[name] = match.group(2)
            elif name and line.startswith("  ") and line.strip():
                entries[name] += " " + line.strip()
            else:
                name = None
    known = {}
    for name, text in entries.items():
        match = re.search(r"Signature ``([^`]+)``", text)
        known[name] = Known(text, match.group(1) if match else None)
    return known


def known_failure(test, text, code, entry, sim_error):
    """Return (True, detail) when the log of a failed run shows only the
    listed failure, else (False, the first thing that differs)."""
    if entry.signature is None:
        return False, "listed without a signature"
    if not sim_error:
        return False, "no --sim-error pattern, the failures cannot be matched"
    if code is None or code <= 0:
        return False, f"exit code {code}"
    closing = re.findall(rf"^TEST FAILED {re.escape(test.name)} errors=(\d+)$", text, re.M)
    if len(closing) != 1:
        return False, "no closing TEST FAILED line of finish"
    count = int(closing[0])

    messages = [match.group(1) for match in map(CHECK_LINE.match, text.splitlines()) if match]
    if not messages:
        return False, "no failed check"
    if len(messages) != count:
        return False, f"errors={count} but {len(messages)} failed checks"
    for message in messages:
        if entry.signature not in message:
            return False, f"other check failed: {message}"

    closing_error = f"test {test.name} failed"
    simulator = []
    for line in text.splitlines():
        if CHECK_LINE.match(line):
            continue
        match = re.match(sim_error, line)
        if match:
            simulator.append(match.group(1).strip())
        elif OTHER_ERROR.search(line):
            return False, f"other error line: {line.strip()}"
    others = [message for message in simulator if not message.endswith(closing_error)]
    if others:
        return False, f"simulator error: {others[0]}"
    if len(simulator) != 1:
        return False, f"{len(simulator)} closing errors of finish"
    return True, f"{count} checks failed as listed"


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


def run_one(test, args, pool, known):
    """Return (test, status, reason, seconds) with status PASS, FAIL or KNOWN."""
    test, ok, reason, elapsed, text, code = simulate(test, args, pool)
    if ok:
        return test, "PASS", reason, elapsed
    if test.name not in known or text is None:
        return test, "FAIL", reason, elapsed
    matched, detail = known_failure(test, text, code, known[test.name], args.sim_error)
    if matched:
        return test, "KNOWN", f"{detail} | {known[test.name].signature}", elapsed
    return test, "FAIL", f"{reason}; not the listed failure: {detail}", elapsed


def simulate(test, args, pool):
    log_path = os.path.join(args.build, f"{test.label}.log")
    folder = run_folder(os.path.join(args.build, "run", test.label), ROOT)
    try:
        command = command_for(test, args)
    except ValueError as error:
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(f"{error}\n")
        return test, False, f"{SIM_NOT_STARTED}: {error}", 0.0, None, None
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
            return test, False, SIM_NOT_STARTED, time.monotonic() - start, None, None
    elapsed = time.monotonic() - start
    if code is None:
        return test, False, f"time-out after {args.timeout} s", elapsed, None, None
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    passed_line = re.search(rf"^TEST PASSED {re.escape(test.name)}$", text, re.M)
    failed_line = re.search(r"^TEST FAILED .*$", text, re.M)
    if failed_line:
        return test, False, failed_line.group(0), elapsed, text, code
    if code != 0:
        first_error = re.search(r"^(.*:\s*error:.*|\s*(ERROR|%Error|Error|FATAL|Fatal)\b.*)$", text,
                                re.M)
        detail = f": {first_error.group(0).strip()}" if first_error else ""
        return test, False, f"exit code {code}{detail}", elapsed, text, code
    if not passed_line:
        return test, False, "no TEST PASSED line", elapsed, text, code
    return test, True, "", elapsed, text, code


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", help="simulator command prefix; SEED is replaced by the seed")
    parser.add_argument("--sim-error", default="",
                        help="regular expression of the simulator's error lines, the message "
                             "in group 1")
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
    parser.add_argument("--known-list", action="store_true",
                        help="print the known-issues entries as name<TAB>signature and stop")
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()
    if args.known_list:
        for name, entry in read_known(args.known).items():
            print(f"{name}\t{entry.signature or ''}")
        return 0
    if not args.sim:
        parser.error("--sim is required")
    if args.sim_error:
        try:
            if re.compile(args.sim_error).groups < 1:
                parser.error("--sim-error needs a group for the message")
        except re.error as error:
            parser.error(f"--sim-error: {error}")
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
        futures = [workers.submit(run_one, test, args, pool, known) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, status, reason, elapsed = future.result()
            ok = status == "PASS"
            results.append(f"{test.label:32s} {elapsed:8.1f} {'pass' if ok else 'fail'}\n")
            if ok:
                passed += 1
                note = " (listed as known issue, now passes)" if test.name in known else ""
                print(f"PASS  {test.label:32s} {elapsed:7.1f} s{note}", flush=True)
            elif status == "KNOWN":
                known_failed += 1
                print(f"KNOWN {test.label:32s} {reason}", flush=True)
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
