#!/usr/bin/env python3
# =============================================================================
# run.py : unit benches and top-level tests under Verilator coverage
# =============================================================================
"""Build and run the coverage runs of the RTL under Verilator.

The runs are those of dv/coverage/runs.txt, or with --all every unit bench
and every top-level test. All top-level tests share one Verilator build of
the testbench, which holds only the tests that are run, and each run chooses
its test with +test=. Each unit bench has a build of its own. Every run
writes its own coverage file, and the files of passing runs are merged.

A failing run of a test in the known-issues list of the README is KNOWN only
when known_failure() of run_tests.py accepts its log, with the pattern of
Verilator's error lines given as --sim-error. Any other failure of a listed
test is FAIL and fails the runner, and the data of a KNOWN run is not merged.

The files that git tracks in the source folders are copied into the build
folder first and every build and run works from that copy, so all coverage
files refer to one version of the tree.
"""

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
from run_tests import read_list, read_known, known_failure, RANDOM_INIT_WORD  # noqa: E402
from job_pool import JobPool, copy_tracked  # noqa: E402

PLAN_COVERS = "dv/coverage/plan_cov.f"
TOP_FILE_LISTS = ["rtl/cbr.f", "rtl/cbr_chk.f", PLAN_COVERS, "dv/tb.f"]
MODEL_C = "dv/model/cbr_flash_model.c"
TOP_MODULE = "cbr_tb"
TOP_BUILD = "tests"
TESTS_DIR = "dv/tests"
ALL_TESTS = "dv/coverage/cbr_cov_tests.sv"
SELECT_PACKAGE = "cbr_cov_select_pkg"
UNIT_SEED = 1
WAIVERS = "dv/coverage/waivers.vlt"
RUN_TIMES = "dv/coverage/run_times.txt"
COVERAGE_RUNS = "dv/coverage/runs.txt"
BUILD_TIMES = "build_times.txt"
SNAPSHOT_DIRS = ["rtl", "dv", "sw", "formal"]

VERILATOR_OPTIONS = [
    "--binary", "--timing", "--assert", "--timescale", "1ns/1ps",
    "--coverage-line", "--coverage-user", "-Wno-fatal",
]

# The top-level testbench is C++ of about 120 MB, mostly coroutines of the
# test processes. At -O1 it compiled in about half the time of the default
# -Os, and the runs compared on both builds took less CPU time, not more. The
# unit benches compile at -O1 too (the record store bench took 739 s at -Os).
# The top-level testbench is cut into more groups than compiler jobs, so that
# no single group is left compiling at the end.
COMPILE_OPTIONS = ["-MAKEFLAGS", "OPT_FAST=-O1"]
TOP_GROUPS_PER_JOB = 3

# unit benches and runs yield to the top-level build and its long runs
UNIT_NICE = ["nice", "-n", "5"]

# Verilator stops at the first $error and prints the stop on a line of its own
# at the same place, where the error line names the file without its folder.
# Only the stop right after the closing $error of finish is dropped before a
# log is matched, so any other stop still fails the match.
VERILATOR_STOP = re.compile(r"^%Error: (\S+):(\d+): Verilog \$stop$")


class Job:
    def __init__(self, label, build_name, sources, top, plusargs, kind, file_lists=(),
                 test=None):
        self.label = label
        self.test = test
        self.test_name = test.name if test else None
        self.build_name = build_name
        self.file_lists = list(file_lists)
        self.sources = sources
        self.top = top
        self.plusargs = plusargs
        self.kind = kind
        self.build_seconds = 0.0
        self.run_seconds = 0.0
        self.ok = False
        self.status = "FAIL"
        self.reason = ""


# -----------------------------------------------------------------------------
# Bench and test lists
# -----------------------------------------------------------------------------
def read_bench(path):
    """Split a bench.f into source files, the top module and plusargs."""
    sources, plusargs, top = [], [], None
    with open(path, encoding="utf-8") as handle:
        words = shlex.split(handle.read(), comments=True)
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("--top", "--top-module"):
            top = words[index + 1]
            index += 1
        elif word.startswith("--top="):
            top = word.split("=", 1)[1]
        elif word.startswith("+"):
            plusargs.append(word)
        elif word.startswith("-"):
            sys.exit(f"{path}: option {word} has no Verilator meaning here")
        else:
            sources.append(word)
        index += 1
    return sources, top, plusargs


def plan_covers_for(sources):
    """Cover files of the test plan whose bound module is among the sources."""
    defined = set()
    for source in sources:
        if source.endswith((".sv", ".v")) and os.path.exists(source):
            text = open(source, encoding="utf-8", errors="replace").read()
            defined.update(re.findall(r"^\s*module\s+(\w+)", text, re.M))
    covers = []
    with open(PLAN_COVERS, encoding="utf-8") as handle:
        for path in handle.read().split():
            text = open(path, encoding="utf-8").read()
            targets = re.findall(r"^bind\s+(\w+)", text, re.M)
            if targets and all(target in defined for target in targets):
                covers.append(path)
    return covers


def unit_jobs(bench_paths):
    jobs = []
    for path in bench_paths:
        name = os.path.basename(os.path.dirname(path))
        sources, top, plusargs = read_bench(path)
        # the test plan's cover modules join every bench that holds their unit
        sources = sources + plan_covers_for(sources)
        plusargs = plusargs + [f"+verilator+seed+{UNIT_SEED}"]
        jobs.append(Job(f"unit_{name}", f"unit_{name}", sources, top, plusargs, "unit"))
    return jobs


def top_jobs(tests, list_path, regress=False):
    jobs = []
    for test in tests:
        plusargs = []
        for option in test.options:
            if option == RANDOM_INIT_WORD:
                plusargs += ["+verilator+rand+reset+2", f"+verilator+seed+{test.seed}"]
            elif option.startswith("+"):
                plusargs.append(option)
            else:
                sys.exit(f"{list_path}:{test.line_number}: option {option} has no "
                         "Verilator equivalent")
        plusargs += [f"+test={test.name}", f"+seed={test.seed}"]
        if regress:
            plusargs.append("+regress")
        sources = [ALL_TESTS] + [f"{TESTS_DIR}/{name}.sv" for name in top_names(tests)]
        sources.append(MODEL_C)
        jobs.append(Job(test.label, TOP_BUILD, sources, TOP_MODULE, plusargs, "top",
                        TOP_FILE_LISTS, test))
    return jobs


def top_names(tests):
    return sorted({test.name for test in tests})


def read_runs(path, tests, units):
    """Keep the tests and unit benches that the coverage run list names.

    A line names a top-level run as "name seed", with the seed of its line in
    the test list, or a unit bench as "unit name". The runs keep the order of
    the file, which is the order they start in when no earlier run left its
    times.
    """
    wanted_tests, wanted_units = {}, set()
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) != 2:
                sys.exit(f"{path}:{number}: expected 'name seed' or 'unit name'")
            if words[0] == "unit":
                wanted_units.add(f"unit_{words[1]}")
            elif words[1].isdigit():
                wanted_tests.setdefault((words[0], int(words[1])), len(wanted_tests))
            else:
                sys.exit(f"{path}:{number}: expected 'name seed' or 'unit name'")
    missing = sorted(f"{name} {seed}" for name, seed in wanted_tests
                     if not any((test.name, test.seed) == (name, seed) for test in tests))
    missing += sorted(label[len("unit_"):] for label in wanted_units
                      if not any(job.label == label for job in units))
    if missing:
        sys.exit(f"{path}: not in the test list or the unit benches: {', '.join(missing)}")
    chosen = [test for test in tests if (test.name, test.seed) in wanted_tests]
    chosen.sort(key=lambda test: wanted_tests[(test.name, test.seed)])
    return chosen, [job for job in units if job.label in wanted_units]


# -----------------------------------------------------------------------------
# One testbench for all tests
# -----------------------------------------------------------------------------
# Each test file of the snapshot is rewritten in place: its module cbr_test
# becomes cbr_test_<name>, and every initial, final and always block of it
# runs its body only when +test= names it. Edits stay on their lines, so
# messages keep the line numbers of the tree.
TOKEN = re.compile(r'//[^\n]*|/\*.*?\*/|"(?:\\.|[^"\\])*"|\b[A-Za-z_]\w*\b|.', re.S)
WAITED = ("initial",)
GATED_ONCE = ("final", "always_comb")
GATED_AFTER_EVENT = ("always", "always_ff", "always_latch")


def skip_blank(text, index):
    while index < len(text):
        match = re.match(r"\s+|//[^\n]*|/\*.*?\*/", text[index:], re.S)
        if not match:
            break
        index += match.end()
    return index


def event_control_end(text, index, where):
    """Index just past the event control that starts at text[index] == '@'."""
    index = skip_blank(text, index + 1)
    if text.startswith("*", index):
        return index + 1
    if text.startswith("(", index):
        depth = 0
        for position in range(index, len(text)):
            if text[position] == "(":
                depth += 1
            elif text[position] == ")":
                depth -= 1
                if depth == 0:
                    return position + 1
        sys.exit(f"{where}: unbalanced event control")
    match = re.match(r"[A-Za-z_][\w.]*", text[index:])
    if match:
        return index + match.end()
    sys.exit(f"{where}: event control not understood")


def gate_blocks(text, condition, where):
    """Put the condition in front of the body of every process.

    An initial block waits for the condition instead of testing it, because
    Verilator 5.052 inlines every bus task into an initial block whose body
    is an if, which made one test a C++ function of 25 MB.
    """
    pieces, last, index = [], 0, 0
    while True:
        match = TOKEN.search(text, index)
        if not match:
            break
        word = match.group(0)
        index = match.end()
        if word in WAITED:
            pieces.append(text[last:index])
            pieces.append(f" wait ({condition})")
            last = index
            continue
        if word in GATED_ONCE:
            insert = index
        elif word in GATED_AFTER_EVENT:
            start = skip_blank(text, index)
            if not text.startswith("@", start):
                # a gate on a process without an event would loop in zero time
                line = text.count("\n", 0, match.start()) + 1
                sys.exit(f"{where}:{line}: {word} without an event control cannot be gated")
            insert = event_control_end(text, start, where)
        else:
            continue
        pieces.append(text[last:insert])
        pieces.append(f" if ({condition})")
        last = index = insert
    pieces.append(text[last:])
    return "".join(pieces)


def outside_module(text):
    """Code of a test file outside its module, comments and blanks removed."""
    code = re.sub(r"//[^\n]*|/\*.*?\*/", "", text, flags=re.S)
    code = re.sub(r"\bmodule\b.*?\bendmodule\b", "", code, flags=re.S)
    return code.strip()


def rewrite_tests(tests):
    """Rename and gate the test modules of the snapshot and write the wrapper."""
    condition = f"{SELECT_PACKAGE}::chosen(COVERAGE_TEST)"
    names = top_names(tests)
    for name in names:
        path = f"{TESTS_DIR}/{name}.sv"
        if not os.path.exists(path):
            sys.exit(f"no file {path}")
        text = open(path, encoding="utf-8").read()
        headers = re.findall(r"^module\s+cbr_test\s*;", text, re.M)
        if len(headers) != 1 or len(re.findall(r"\bmodule\b", text)) != 1:
            sys.exit(f"{path}: expected exactly one 'module cbr_test;'")
        if outside_module(text):
            sys.exit(f"{path}: declarations outside module cbr_test would be shared by all tests")
        text = gate_blocks(text, condition, path)
        text = re.sub(r"^module\s+cbr_test\s*;",
                      f'module cbr_test_{name}; localparam string COVERAGE_TEST = "{name}";',
                      text, count=1, flags=re.M)
        with open(path, "w", encoding="utf-8") as handle:
            handle.write(text)

    # shared steps are included into the test modules, so they take the same gate
    for path in sorted(glob.glob(f"{TESTS_DIR}/*.svh")):
        text = open(path, encoding="utf-8").read()
        with open(path, "w", encoding="utf-8") as handle:
            handle.write(gate_blocks(text, condition, path))

    # The chosen name is kept in a string, because a random start state
    # (+verilator+rand+reset) can set any flag but leaves strings empty.
    lines = [
        "// " + "=" * 77,
        f"// {os.path.basename(ALL_TESTS)} : every top-level test in one testbench",
        "// " + "=" * 77,
        "// Generated by dv/coverage/run.py in the coverage snapshot.",
        "",
        f"package {SELECT_PACKAGE};",
        "  string selected;",
        "",
        "  function automatic bit chosen(input string name);",
        '    if (selected == "") void\'($value$plusargs("test=%s", selected));',
        "    return name == selected;",
        "  endfunction",
        "endpackage",
        "",
        "module cbr_test;",
    ]
    lines += [f"  cbr_test_{name} u_{name} ();" for name in names]
    lines += ["endmodule", ""]
    with open(ALL_TESTS, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
def build(build_name, job, compile_jobs, args, pool, started=None):
    build_dir = os.path.abspath(os.path.join(args.build, "obj", build_name))
    log_path = os.path.join(args.build, "log", f"{build_name}.build.log")
    command = ["verilator"] + VERILATOR_OPTIONS + [WAIVERS]
    # Under make's jobserver the compiler jobs take their slots from it, and
    # Verilator itself runs on the one slot of this build.
    verilator_jobs = 1 if pool.shared else compile_jobs
    command += ["-Mdir", build_dir, "-o", "sim", "-j", str(verilator_jobs)] + COMPILE_OPTIONS
    if job.kind == "top":
        command += ["--output-groups", str(TOP_GROUPS_PER_JOB * args.jobs)]
    else:
        command = UNIT_NICE + command
    # tests include their shared steps by name, as the simulator of record finds them
    command += [f"-I{TESTS_DIR}"]
    if job.top:
        command += ["--top-module", job.top]
    for file_list in job.file_lists:
        command += ["-f", file_list]
    command += job.sources
    # Verilator leaves -j out of its make call when MAKEFLAGS names a make
    # jobserver, so the compile shares the slots of make ci. Outside make
    # the variables are dropped, so that the -j above holds.
    environment = dict(os.environ)
    if not pool.shared:
        for key in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
            environment.pop(key, None)
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            with pool.slot():
                if started is not None:
                    started.set()
                result = subprocess.run(command, cwd=args.source, stdout=log,
                                        stderr=subprocess.STDOUT, env=environment,
                                        timeout=args.build_timeout, check=False)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
        except OSError as error:
            log.write(f"\ncould not start Verilator: {error}\n")
            code = -1
    seconds = time.monotonic() - start
    if code is None:
        return False, f"build time-out after {args.build_timeout} s", seconds
    if code != 0:
        return False, f"build failed, exit code {code} (log {log_path})", seconds
    return True, "", seconds


def check_log(job, text, code):
    """Pass rules of the two runners: PASS line for units, TEST PASSED for tests."""
    if job.kind == "unit":
        if code == 0 and re.search(r"^PASS", text, re.M) and not re.search(r"^FAIL", text, re.M):
            return True, ""
        failed = re.search(r"^(FAIL.*|%Error.*|.*\$fatal.*)$", text, re.M)
        return False, failed.group(0) if failed else f"exit code {code}, no PASS line"
    failed = re.search(r"^TEST FAILED .*$", text, re.M)
    if failed:
        return False, failed.group(0)
    if code != 0:
        error = re.search(r"^(%Error.*|.*\bERROR\b.*|.*Assertion failed.*)$", text, re.M)
        return False, f"exit code {code}" + (f": {error.group(0).strip()}" if error else "")
    if not re.search(rf"^TEST PASSED {re.escape(job.test_name)}$", text, re.M):
        return False, "no TEST PASSED line"
    if len(re.findall(r"\bTEST START\b", text)) != 1:
        return False, "not exactly one TEST START line"
    return True, ""


def closing_stop_dropped(text, name, sim_error):
    """The log without the stop line that follows the closing $error of finish."""
    if not sim_error:
        return text
    lines = text.splitlines()
    for index in range(1, len(lines)):
        stop = VERILATOR_STOP.match(lines[index])
        error = re.match(sim_error, lines[index - 1])
        if not stop or not error:
            continue
        place = rf"[ /]{re.escape(os.path.basename(stop.group(1)))}:{stop.group(2)}: "
        if (re.search(place, lines[index - 1])
                and error.group(1).strip().endswith(f"test {name} failed")):
            del lines[index]
            break
    return "\n".join(lines)


def run(job, args, pool, known):
    """Run one job and return its status (PASS, KNOWN or FAIL) and the reason."""
    binary = os.path.abspath(os.path.join(args.build, "obj", job.build_name, "sim"))
    data_path = os.path.abspath(os.path.join(args.build, "dat", f"{job.label}.dat"))
    log_path = os.path.join(args.build, "log", f"{job.label}.log")
    if os.path.exists(data_path):
        os.remove(data_path)
    command = [binary] + job.plusargs + [f"+verilator+coverage+file+{data_path}"]
    if job.kind == "unit":
        command = UNIT_NICE + command
    start = None
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            with pool.slot():
                start = time.monotonic()
                result = subprocess.run(command, cwd=args.source, stdout=log,
                                        stderr=subprocess.STDOUT, timeout=args.timeout,
                                        check=False)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    # the time on a slot, without the wait for it
    job.run_seconds = time.monotonic() - start
    if code is None:
        return "FAIL", f"run time-out after {args.timeout} s (log {log_path})"
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    ok, reason = check_log(job, text, code)
    if ok:
        if not os.path.exists(data_path):
            return "FAIL", f"no coverage file {data_path}"
        return "PASS", ""

    if job.test_name in known:
        entry = known[job.test_name]
        matched, detail = known_failure(job.test,
                                        closing_stop_dropped(text, job.test_name, args.sim_error),
                                        code, entry, args.sim_error)
        if matched:
            return "KNOWN", f"{detail} | {entry.signature} (log {log_path})"
        reason = f"{reason}; not the listed failure: {detail}"
    return "FAIL", f"{reason} (log {log_path})"


def last_seconds(build_dir):
    """Build and run seconds of each label in the timing table of the last run.

    A fresh clone has no table of its own and takes the committed one, so
    that the longest runs still start first in CI.
    """
    last = {}
    path = os.path.join(build_dir, "times.txt")
    if not os.path.exists(path):
        path = os.path.join(ROOT, RUN_TIMES)
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.split()
                if len(words) >= 3 and not line.startswith("#") and words[0] != "run":
                    last[words[0]] = (float(words[1]), float(words[2]))
    return last


def build_task(build_name, jobs, compile_jobs, args, pool, started=None):
    ok, reason, seconds = build(build_name, jobs[0], compile_jobs, args, pool, started)
    for job in jobs:
        job.build_seconds = seconds
        if not ok:
            job.ok, job.reason = False, reason
    return ok


def run_task(jobs, args, pool, known):
    for job in jobs:
        job.status, job.reason = run(job, args, pool, known)
        job.ok = job.status == "PASS"
    return jobs


def report(jobs, known):
    for job in jobs:
        note = " (listed as known issue, now passes)" if job.ok and job.test_name in known else ""
        print(f"{job.status:5s} {job.label:28s} build {job.build_seconds:6.1f} s  "
              f"run {job.run_seconds:7.1f} s  {job.reason}{note}", flush=True)


def schedule(units, tops, args, known):
    """Run the unit benches and the top-level build side by side, then the runs.

    Every build and run takes a slot of one pool of --jobs slots, which is
    make's jobserver under make. The top-level build takes the first slot and
    compiles on as many slots as it gets. Units and runs go longest first by
    the last run's times, so that no long run starts late.
    """
    last = last_seconds(args.build)
    units = sorted(units, key=lambda job: -sum(last.get(job.label, (60.0, 60.0))))
    tops = sorted(tops, key=lambda job: -last.get(job.label, (0.0, 60.0))[1])

    pool = JobPool(args.jobs)
    # threads only wait for slots, so there are enough for every queued task
    workers = max(1, args.jobs) + 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as executor:
        pending = {}
        if tops:
            # the unit benches wait until the top-level build holds its slot
            started = threading.Event()
            future = executor.submit(build_task, TOP_BUILD, tops, args.jobs, args, pool, started)
            pending[future] = "top build"
            while not started.wait(1.0) and not future.done():
                pass
        for job in units:
            def unit(job=job):
                if build_task(job.build_name, [job], args.build_jobs, args, pool):
                    run_task([job], args, pool, known)
                return [job]
            pending[executor.submit(unit)] = "unit"
        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind = pending.pop(future)
                if kind != "top build":
                    report(future.result(), known)
                elif future.result():
                    for job in tops:
                        pending[executor.submit(run_task, [job], args, pool, known)] = "run"
                else:
                    report(tops, known)


# -----------------------------------------------------------------------------
# Build and run stages
# -----------------------------------------------------------------------------
def build_stage(units, tops, args):
    """Build the top-level testbench and the unit benches, and record each build."""
    pool = JobPool(args.jobs)
    builds = []
    if tops:
        builds.append((TOP_BUILD, tops, args.jobs))
    builds += [(job.build_name, [job], args.build_jobs) for job in units]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(builds))) as executor:
        futures = [executor.submit(build_task, name, jobs, compile_jobs, args, pool)
                   for name, jobs, compile_jobs in builds]
        concurrent.futures.wait(futures)
    lines = []
    for name, jobs, _ in builds:
        job = jobs[0]
        result = "fail" if job.reason else "pass"
        print(f"{result.upper():5s} build {name:28s} {job.build_seconds:7.1f} s  {job.reason}",
              flush=True)
        lines.append(f"{name} {job.build_seconds:.1f} {result}\n")
    with open(os.path.join(args.build, BUILD_TIMES), "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return all(not jobs[0].reason for _, jobs, _ in builds)


def run_stage(units, tops, args, known):
    """Run every job whose build passed in the build stage, longest first."""
    builds = {}
    path = os.path.join(args.build, BUILD_TIMES)
    if os.path.exists(path):
        for line in open(path, encoding="utf-8"):
            words = line.split()
            if len(words) == 3:
                builds[words[0]] = (float(words[1]), words[2] == "pass")
    runnable = []
    for job in units + tops:
        seconds, ok = builds.get(job.build_name, (0.0, False))
        job.build_seconds = seconds
        if not ok:
            job.ok, job.reason = False, f"no passing build {job.build_name} in the build stage"
            report([job], known)
        else:
            runnable.append(job)
    last = last_seconds(args.build)
    runnable.sort(key=lambda job: -last.get(job.label, (0.0, 60.0))[1])
    pool = JobPool(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs) + 1) as executor:
        futures = [executor.submit(run_task, [job], args, pool, known) for job in runnable]
        for future in concurrent.futures.as_completed(futures):
            report(future.result(), known)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default="build/cov")
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--known", default="README.md", help="README with the known issues")
    parser.add_argument("--sim-error", default="",
                        help="regular expression of Verilator's error lines, the message in "
                             "group 1; without it no failure is known")
    parser.add_argument("--units", default="dv/unit/*/bench.f", help="glob of unit bench lists")
    parser.add_argument("-j", "--jobs", type=int, default=8,
                        help="builds and runs at a time, and compiler jobs of the top-level build")
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="compiler jobs per unit bench build")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per run")
    parser.add_argument("--build-timeout", type=int, default=3600, help="seconds per build")
    parser.add_argument("--merged", default=None, help="merged coverage file")
    parser.add_argument("--save-times", default=None,
                        help="also write the timing table here, such as " + RUN_TIMES)
    parser.add_argument("--regress", action="store_true",
                        help="full length of the long tests (+regress)")
    parser.add_argument("--all", action="store_true",
                        help="every unit bench and top-level test, not only " + COVERAGE_RUNS)
    parser.add_argument("--runs", default=COVERAGE_RUNS, help="coverage run list")
    parser.add_argument("--stage", choices=("all", "build", "run"), default="all",
                        help="build only, run the builds of an earlier build stage, or both")
    parser.add_argument("names", nargs="*", help="only these tests or unit_<bench> names")
    args = parser.parse_args()
    if args.sim_error:
        try:
            if re.compile(args.sim_error).groups < 1:
                parser.error("--sim-error needs a group for the message")
        except re.error as error:
            parser.error(f"--sim-error: {error}")

    os.chdir(ROOT)
    args.build = os.path.abspath(args.build)
    if args.save_times:
        args.save_times = os.path.abspath(args.save_times)
    known = read_known(os.path.abspath(args.known))
    for path in TOP_FILE_LISTS + [MODEL_C, WAIVERS, args.list]:
        if not os.path.exists(path):
            sys.exit(f"missing {path}")
    if not shutil.which("verilator") or not shutil.which("verilator_coverage"):
        sys.exit("verilator or verilator_coverage not found")
    for folder in ("obj", "dat", "log"):
        os.makedirs(os.path.join(args.build, folder), exist_ok=True)
    merged = os.path.abspath(args.merged or os.path.join(args.build, "merged.dat"))
    if os.path.exists(merged):
        os.remove(merged)

    # Source snapshot of the tracked files, with fresh time stamps, because an
    # object left by an earlier run can be newer than a changed source that
    # keeps its old time. The run stage works on the snapshot of the build.
    args.source = os.path.abspath(os.path.join(args.build, "src"))
    if args.stage == "run":
        if not os.path.isdir(args.source):
            sys.exit(f"no source snapshot {args.source}: the build stage has not run")
    else:
        shutil.rmtree(args.source, ignore_errors=True)
        copy_tracked(ROOT, args.source, SNAPSHOT_DIRS)
        build_times = os.path.join(args.build, BUILD_TIMES)
        if os.path.exists(build_times):
            os.remove(build_times)
    os.chdir(args.source)

    units = unit_jobs(sorted(glob.glob(args.units)))
    tests = read_list(args.list)
    if not args.all:
        if not os.path.exists(args.runs):
            sys.exit(f"missing coverage run list {args.runs}")
        tests, units = read_runs(args.runs, tests, units)
    if args.names:
        units = [job for job in units if job.label in args.names]
        tests = [test for test in tests if test.name in args.names]
    if not units and not tests:
        sys.exit("no benches or tests to run")
    tops = []
    if tests:
        if args.stage != "run":
            rewrite_tests(tests)
        tops = top_jobs(tests, args.list, args.regress)
    jobs = units + tops

    if args.stage == "build":
        return 0 if build_stage(units, tops, args) else 1
    if args.stage == "run":
        run_stage(units, tops, args, known)
    else:
        schedule(units, tops, args, known)

    # timing table for CI planning
    lines = [
        f"# Generated by dv/coverage/run.py (make coverage) from one run on "
        f"{os.cpu_count()} cores.\n",
        f"{'run':28s} {'build_s':>8s} {'run_s':>8s} result\n",
    ]
    for job in jobs:
        result = job.status.lower()
        lines.append(f"{job.label:28s} {job.build_seconds:8.1f} {job.run_seconds:8.1f} "
                     f"{result}\n")
    for path in [os.path.join(args.build, "times.txt")] + ([args.save_times]
                                                            if args.save_times else []):
        with open(path, "w", encoding="utf-8") as handle:
            handle.writelines(lines)

    passed = [job for job in jobs if job.status == "PASS"]
    failed = [job for job in jobs if job.status != "PASS"]
    unexpected = [job for job in failed if job.status != "KNOWN"]
    print(f"{len(passed)} passed, {len(failed)} failed ({len(failed) - len(unexpected)} known)")

    # merge passing runs only
    if not passed:
        print("no passing run, nothing to merge")
        return 1
    data = [os.path.join(args.build, "dat", f"{job.label}.dat") for job in passed]
    result = subprocess.run(["verilator_coverage", "--write", merged] + data, check=False)
    if result.returncode != 0 or not os.path.exists(merged):
        print("verilator_coverage could not merge the coverage files")
        return 1
    print(f"merged {len(data)} coverage files into {merged}")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
