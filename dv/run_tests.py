#!/usr/bin/env python3
"""Mudskipper-PMU test runner."""

import argparse
import heapq
import itertools
import json
import os
import re
import select
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import traceback
import zlib
from concurrent.futures import Future, ThreadPoolExecutor, as_completed, wait
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
FAIL_MARKERS = ("TEST FAILED", "%Error", "%Fatal")
PASS_MARKER = "TEST PASSED"

# Failure lines: a testbench check's "ERROR: " line and a script check's
# "name: FAIL " line. A known issue can excuse these and nothing else.
CHECK_FAILURE = re.compile(r"^(ERROR: |[\w.]+: FAIL\b)")
SIMULATOR_FAILURE = re.compile(r"%Error|%Fatal")
SCRIPT_CRASH = "Traceback (most recent call last)"
TESTBENCH_VERDICT = re.compile(r"^TEST FAILED \((\d+) errors\)$")
SCRIPT_VERDICT = re.compile(r"^[\w.]+: FAILED$")
REGEX_SPECIALS = set("\\.^$*+?()[]{}|")
VERILATOR_OPTIONS = [
    "--main", "--exe", "--timing", "--assert", "-Wno-fatal",
    "--x-initial", "unique", "--x-assign", "unique", "-O2",
]
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user",
                    "dv/coverage/rtl_only.vlt"]

# C++ optimization of the generated model. At -Os, gcc spends most of a
# top-level testbench compile on a few functions of several megabytes, so
# the model is compiled at -O1 and its run-once code at -O0.
CXX_OPT = "-O1"
COMPILE_SECONDS = "compile_seconds.json"
TEST_SECONDS = "test_seconds.json"
UNTIMED = 1e12
COVER_LIST = "cover.f"
BUILD_NAMES = ("large", "small")


@dataclass
class Test:
    name: str
    kind: str
    testlist: Path
    line: int
    filelist: str = ""
    top: str = ""
    script: str = ""
    args: list = field(default_factory=list)
    error: str = ""
    outcome: str = ""
    status: str = ""
    reason: str = ""
    seconds: float = 0.0
    cpu_seconds: float = 0.0
    rc: int = 0
    text: str = None
    unexcused: list = field(default_factory=list)

    @property
    def seed(self):
        return (zlib.crc32(self.name.encode()) & 0x7FFFFFFF) or 1


class Console:
    """Serializes progress lines from worker threads."""

    def __init__(self):
        self.lock = threading.Lock()

    def say(self, text):
        with self.lock:
            print(text, flush=True)


def cpu_count():
    # Count only the CPUs this process may run on, so that a run pinned with
    # taskset starts no more compiles and tests than it has cores.
    if hasattr(os, "sched_getaffinity"):
        return len(os.sched_getaffinity(0)) or 1
    return os.cpu_count() or 1


def sanitize(text):
    return re.sub(r"[^A-Za-z0-9]+", "_", text).strip("_")


def relative(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def parse_testlist(path):
    tests = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        try:
            words = shlex.split(raw, comments=True)
        except ValueError as error:
            words = ["?", f"{relative(path)}:{number}", str(error)]
        if not words:
            continue
        kind = words[0]
        name = words[1] if len(words) > 1 else f"{relative(path)}:{number}"
        test = Test(name=name, kind=kind, testlist=path, line=number)
        if kind == "sv" and len(words) >= 4:
            test.filelist, test.top = words[2], words[3]
            test.args = words[4:]
            bad = [word for word in test.args if not word.startswith("+")]
            if bad:
                test.error = f"not a plusarg: {' '.join(bad)}"
        elif kind == "verilator" and len(words) >= 3:
            # Verilator options added to every compile of one file list
            test.name = f"{relative(path)}:{number}"
            test.filelist = words[1]
            test.args = words[2:]
            if not test.args[0].startswith("-"):
                test.error = f"not a Verilator option: {test.args[0]}"
        elif kind == "py" and len(words) >= 3:
            test.script = words[2]
            test.args = words[3:]
        else:
            test.error = f"malformed line {number} of {relative(path)}"
        tests.append(test)
    return tests


def discover(dv_dir):
    """Returns the testlists, their tests and the options of each file list.

    A malformed option line stays in the tests, so that it fails.
    """
    testlists = sorted(dv_dir.rglob("testlist"), key=lambda p: str(p))
    tests, options = [], {}
    for test in [t for path in testlists for t in parse_testlist(path)]:
        if test.kind == "verilator" and not test.error:
            if test.filelist in options:
                test.error = f"second option line for {test.filelist}"
            elif not (ROOT / test.filelist).is_file():
                test.error = f"missing file {test.filelist}"
            else:
                options[test.filelist] = test.args
                continue
        tests.append(test)
    return testlists, tests, options


def source_bytes(filelist, seen=None):
    """Sums the sizes of the sources that a file list names."""
    seen = set() if seen is None else seen
    path = ROOT / filelist
    if path in seen or not path.is_file():
        return 0
    seen.add(path)
    words = [word for line in path.read_text(errors="replace").splitlines()
             for word in line.split("//", 1)[0].split()]
    total = 0
    nested = False
    for word in words:
        if nested:
            total += source_bytes(word, seen)
        elif not word.startswith(("-", "+")) and (ROOT / word).is_file():
            total += (ROOT / word).stat().st_size
        nested = word == "-f"
    return total


def check_files(tests):
    seen = {}
    for test in tests:
        if test.name in seen:
            test.error = test.error or (
                f"name also used in {relative(seen[test.name].testlist)}")
        seen.setdefault(test.name, test)
        needed = test.filelist if test.kind == "sv" else test.script
        if needed and not (ROOT / needed).is_file():
            test.error = test.error or f"missing file {needed}"


@dataclass
class KnownIssue:
    name: str
    reason: str
    misses: list = field(default_factory=list)


def parse_known_issues(text, origin="known issues"):
    """Reads entries of a test name and reason, each with its miss lines."""
    issues, problems = {}, []
    issue = None
    for number, raw in enumerate(text.splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        where = f"{origin}:{number}"
        if raw[0].isspace():
            keyword, _, pattern = line.partition(":")
            if issue is None or keyword != "miss" or not pattern.strip():
                problems.append(f"{where}: not a miss line of an entry")
                continue
            try:
                issue.misses.append(re.compile(pattern.strip()))
            except re.error as error:
                problems.append(f"{where}: bad pattern ({error})")
            continue
        parts = line.split(None, 1)
        issue = None
        if len(parts) < 2:
            problems.append(f"{where}: no reason given")
        elif parts[0] in issues:
            problems.append(f"{where}: second entry for {parts[0]}")
        else:
            issue = KnownIssue(parts[0], parts[1])
            issues[parts[0]] = issue

    # Cover points are judged by the coverage report, on their reason alone
    for issue in issues.values():
        if not issue.misses and not issue.name.startswith("cover."):
            problems.append(f"{origin}: {issue.name} names no miss")
    return issues, problems


def read_known_issues(path):
    if not path.is_file():
        return {}, []
    return parse_known_issues(path.read_text(), relative(path))


def miss_pattern(line):
    """Escapes a failure line into a miss line that matches it alone."""
    return "".join("\\" + c if c in REGEX_SPECIALS else c for c in line)


def failure_lines(text):
    return [line.strip() for line in (text or "").splitlines()
            if CHECK_FAILURE.match(line.strip())]


def unexcused(test, issue):
    """Lists what of a failed test its known issue does not excuse.

    The test must have run to its own verdict, and every failure line must
    match one of the entry's misses. A miss that matches no line is stale.
    """
    if test.outcome != "fail":
        return [f"{test.outcome}: {test.reason}"]
    text = test.text or ""
    lines = [line.strip() for line in text.splitlines()]
    problems = [f"simulator: {line}" for line in lines
                if SIMULATOR_FAILURE.search(line)]
    if SCRIPT_CRASH in text:
        problems.append("script crashed")
    failures = failure_lines(text)
    if test.kind == "sv":
        verdicts = [TESTBENCH_VERDICT.match(line) for line in lines]
        verdicts = [int(m.group(1)) for m in verdicts if m]
        if test.rc != 0 or len(verdicts) != 1:
            problems.append(f"no closing verdict (exit {test.rc})")
        elif verdicts[0] != len(failures):
            problems.append(f"{verdicts[0]} errors counted, "
                            f"{len(failures)} printed")
    elif test.rc != 1 or not any(SCRIPT_VERDICT.match(l) for l in lines):
        problems.append(f"no closing verdict (exit {test.rc})")
    if not failures:
        problems.append("no failure line printed")
    problems += [f"line not excused: {line}" for line in failures
                 if not any(m.fullmatch(line) for m in issue.misses)]
    problems += [f"named miss not seen: {m.pattern}" for m in issue.misses
                 if not any(m.fullmatch(line) for line in failures)]
    return problems


def classify(test, issue):
    """Sets the status of a run test, given its known issue or None."""
    test.unexcused = []
    if test.outcome == "pass":
        test.status = "XPASS" if issue else "PASS"
        if issue:
            test.reason = "listed as a known issue but passed"
    elif issue:
        test.unexcused = unexcused(test, issue)
        if test.unexcused:
            test.status = "FAIL"
            more = len(test.unexcused) - 1
            test.reason = (f"{test.reason}; not excused by its known issue: "
                           f"{test.unexcused[0]}"
                           + (f" (and {more} more)" if more else ""))
        else:
            test.status = "XFAIL"
            test.reason = f"{test.reason}; known issue: {issue.reason}"
    else:
        test.status = "FAIL"


def kill_group(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def wait_process(process, timeout):
    """Reaps a process; returns its exit status, processor time and timeout.

    The processor time is that of the process and every child it waited for.
    """
    deadline = time.monotonic() + timeout
    delay = 0.01
    timed_out = False
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if time.monotonic() > deadline:
            timed_out = True
            kill_group(process)
            pid, status, usage = os.wait4(process.pid, 0)
            break
        time.sleep(delay)
        delay = min(0.5, delay * 2)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime, timed_out


def run_command(command, log_path, timeout, env=None, append=False,
                pass_fds=(), cpu=None):
    """Runs a command from the repository root into a log.

    Returns the exit code, the log text and whether the limit was hit, and
    adds the processor time to the list cpu.
    """
    log_path.parent.mkdir(parents=True, exist_ok=True)
    with open(log_path, "a" if append else "w") as log:
        log.write("$ " + shlex.join(str(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(
            [str(word) for word in command], cwd=ROOT, env=env,
            stdin=subprocess.DEVNULL, stdout=log, stderr=subprocess.STDOUT,
            start_new_session=True, pass_fds=pass_fds)
        _, seconds, timed_out = wait_process(process, timeout)
        if cpu is not None:
            cpu.append(seconds)
        if timed_out:
            log.write(f"\nrunner: wall-clock limit of {timeout} s reached\n")
    return process.returncode, log_path.read_text(errors="replace"), timed_out


class JobServer:
    """Compile slots shared by the make of every model.

    Each make takes one job of its own and the others from the pipe, so a
    long compile uses every slot that the short ones leave free.
    """

    def __init__(self, jobs):
        self.read_fd, self.write_fd = os.pipe()
        os.set_blocking(self.read_fd, False)
        self.slots = max(0, jobs - 1)
        os.write(self.write_fd, b"+" * self.slots)

    def environment(self):
        env = dict(os.environ)
        env["MAKEFLAGS"] = (f"-j{self.slots + 1} --jobserver-auth="
                            f"{self.read_fd},{self.write_fd}")
        env.pop("MFLAGS", None)
        return env

    def fds(self):
        return (self.read_fd, self.write_fd)

    def take(self, needed):
        """Waits for a free slot while needed() holds; None once it doesn't.

        The read waits in select and reads only a pipe that select found
        readable, because with a single job the pipe never holds a slot and
        a blocking read would wait forever once the compiles end. Another
        thread or make can take the slot between the two calls, so a read
        that would block is retried.
        """
        while needed():
            ready, _, _ = select.select([self.read_fd], [], [], 1.0)
            if not ready:
                continue
            try:
                token = os.read(self.read_fd, 1)
            except BlockingIOError:
                continue
            if token:
                return token
        return None

    def give(self, token):
        os.write(self.write_fd, token)

    def close(self):
        os.close(self.read_fd)
        os.close(self.write_fd)


class TestPool:
    """Runs tests on a fixed number of threads, the longest expected first."""

    def __init__(self, workers):
        self.queue = []
        self.order = itertools.count()
        self.condition = threading.Condition()
        self.closed = False
        self.threads = [threading.Thread(target=self.work, daemon=True)
                        for _ in range(workers)]
        for thread in self.threads:
            thread.start()

    def submit(self, function, expected):
        future = Future()
        with self.condition:
            heapq.heappush(self.queue,
                           (-expected, next(self.order), future, function))
            self.condition.notify()
        return future

    def work(self):
        while True:
            with self.condition:
                while not self.queue and not self.closed:
                    self.condition.wait()
                if not self.queue:
                    return
                _, _, future, function = heapq.heappop(self.queue)
            if not future.set_running_or_notify_cancel():
                continue
            try:
                future.set_result(function())
            except BaseException as error:
                traceback.print_exc()
                future.set_exception(error)

    def shutdown(self):
        with self.condition:
            self.closed = True
            self.condition.notify_all()
        for thread in self.threads:
            thread.join()


class Runner:
    def __init__(self, options, filelist_options):
        self.options = options
        self.filelist_options = filelist_options
        self.console = Console()
        self.build_dir = options.build_dir.resolve()
        self.log_dir = self.build_dir / "logs"
        self.coverage_dir = self.build_dir / "coverage"
        self.binaries = {}
        self.compile_errors = {}
        self.compiles = {}
        self.compile_seconds = {}
        self.compile_cpu = 0.0
        self.expected_seconds = {}
        self.jobserver = None
        self.compiling = False
        self.finished = 0
        self.total = 0
        self.count_lock = threading.Lock()

    def model_dir(self, filelist, top):
        suffix = "_cov" if self.options.coverage else ""
        return self.build_dir / (sanitize(f"{filelist}_{top}") + suffix)

    def compile_pair(self, pair, jobserver):
        filelist, top = pair
        model = self.model_dir(filelist, top)
        incdir = relative(ROOT / Path(filelist).parent)
        extra = self.filelist_options.get(filelist, [])
        command = ["verilator", *VERILATOR_OPTIONS, *extra]
        command += [f"+incdir+{incdir}", "-f", filelist]
        if self.options.coverage:
            command += COVERAGE_OPTIONS
            covers = Path(filelist).parent / COVER_LIST
            if (ROOT / covers).is_file():
                command += ["-f", str(covers)]
        command += ["--top-module", top, "--Mdir", relative(model)]
        log_path = self.log_dir / f"compile.{model.name}.log"
        note = f" with {' '.join(extra)}" if extra else ""
        self.console.say(f"compile  {filelist} {top}{note}")
        start = time.monotonic()
        cpu = []
        env = dict(os.environ)
        env.pop("MAKEFLAGS", None)
        rc, text, timed_out = run_command(
            command, log_path, self.options.compile_timeout, env, cpu=cpu)

        # Build the model's C++ in the shared compile slots
        if rc == 0 and not timed_out:
            variables = [f"OPT_FAST={self.options.cxx_opt}", "OPT_SLOW=-O0",
                         f"OPT_GLOBAL={self.options.cxx_opt}"]
            if shutil.which("ccache"):
                variables.append("OBJCACHE=ccache")
            make = ["make", "-C", relative(model), "-f", f"V{top}.mk",
                    f"V{top}", *variables]

            # Make does not see a change of flags, so rebuild on one
            stamp = model / "make_variables.txt"
            wanted = " ".join(variables) + "\n"
            if not stamp.is_file() or stamp.read_text() != wanted:
                for pattern in ("*.o", "*.gch", "*.a", f"V{top}"):
                    for path in model.glob(pattern):
                        path.unlink()
                stamp.write_text(wanted)
            left = max(1.0, self.options.compile_timeout
                       - (time.monotonic() - start))
            rc, text, timed_out = run_command(
                make, log_path, left, jobserver.environment(), append=True,
                pass_fds=jobserver.fds(), cpu=cpu)
        seconds = time.monotonic() - start
        with self.count_lock:
            self.compile_cpu += sum(cpu)

        # Keep the time of the last real build, not of an up-to-date check
        if "is up to date" not in text and "Nothing to be done" not in text:
            self.compile_seconds[pair] = seconds
        binary = model / f"V{top}"
        if rc == 0 and not timed_out and binary.is_file():
            self.binaries[pair] = binary
            self.console.say(
                f"compiled {filelist} {top} ({seconds:.1f} s, "
                f"{sum(cpu):.1f} s of processor time)")
        else:
            why = "timed out" if timed_out else f"exit {rc}"
            self.compile_errors[pair] = (
                f"compile failed ({why}), see {relative(log_path)}")
            self.console.say(f"COMPILE FAILED {filelist} {top} ({why}), "
                             f"log {relative(log_path)}")

    def read_seconds(self, name):
        try:
            return json.loads((self.build_dir / name).read_text())
        except (OSError, ValueError):
            return {}

    def write_seconds(self, name, values):
        if not values:
            return
        seconds = self.read_seconds(name)
        seconds.update({key: round(value, 1) for key, value in values.items()})
        path = self.build_dir / name
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(json.dumps(seconds, indent=2, sort_keys=True) + "\n")

    def write_compile_seconds(self):
        self.write_seconds(COMPILE_SECONDS, {
            f"{filelist} {top}": value
            for (filelist, top), value in self.compile_seconds.items()})

    def write_test_seconds(self, tests):
        self.write_seconds(TEST_SECONDS, {
            test.name: test.seconds for test in tests
            if test.outcome in ("pass", "fail")})

    def compile_order(self, pairs):
        """Puts the longest compiles first.

        A compile with no time from an earlier run in this build folder
        could be long, so it goes ahead of the timed ones. Untimed
        compiles go by the size of their sources, the large build first.
        """
        seconds = self.read_seconds(COMPILE_SECONDS)

        def key(pair):
            known = seconds.get(f"{pair[0]} {pair[1]}")
            if known is None:
                return (0, -source_bytes(pair[0]),
                        "large" not in " ".join(pair), pair)
            return (1, -known, False, pair)

        return sorted(pairs, key=key)

    def start_compiles(self, tests):
        """Starts every compile, longest first; tests wait only for their own."""
        pairs = self.compile_order({(t.filelist, t.top) for t in tests
                                    if t.kind == "sv" and not t.error})
        self.compiles = {}
        if not pairs or self.options.sim_command:
            return None
        workers = max(1, min(len(pairs), self.options.jobs))
        self.jobserver = JobServer(self.options.jobs)
        self.compiling = True
        pool = ThreadPoolExecutor(max_workers=workers)
        for pair in pairs:
            self.compiles[pair] = pool.submit(
                self.compile_pair, pair, self.jobserver)
        for future in self.compiles.values():
            future.add_done_callback(self.compile_done)
        return pool

    def compile_done(self, _):
        with self.count_lock:
            if all(future.done() for future in self.compiles.values()):
                self.compiling = False

    def sim_command(self, test):
        values = {
            "filelist": test.filelist,
            "top": test.top,
            "seed": str(test.seed),
            "incdir": relative(ROOT / Path(test.filelist).parent),
            "build_dir": str(self.build_dir),
            "work": str(self.build_dir / "sim" / sanitize(test.name)),
        }
        plusargs = test.args + [f"+build_dir={self.build_dir}"]
        command = []
        for word in shlex.split(self.options.sim_command):
            if word == "{plusargs}":
                command += plusargs
            else:
                command.append(word.format(**values))
        Path(values["work"]).mkdir(parents=True, exist_ok=True)
        return command

    def sv_command(self, test):
        pair = (test.filelist, test.top)
        if self.options.sim_command:
            return self.sim_command(test), None
        if pair in self.compile_errors:
            return None, self.compile_errors[pair]
        if pair not in self.binaries:
            return None, "compile did not finish"
        command = [self.binaries[pair], *test.args,
                   "+verilator+rand+reset+2",
                   f"+verilator+seed+{test.seed}",
                   f"+build_dir={self.build_dir}"]
        if self.options.coverage:
            data = self.coverage_path(test)
            data.parent.mkdir(parents=True, exist_ok=True)
            command.append(f"+verilator+coverage+file+{data}")
        return command, None

    def coverage_path(self, test):
        return (self.coverage_dir / build_of(test)
                / f"{sanitize(test.name)}.dat")

    def run_test(self, test):
        # Share the compile slots while models are still being built
        token = None
        if self.compiling:
            token = self.jobserver.take(lambda: self.compiling)
        try:
            self.run_test_in_slot(test)
        finally:
            if token:
                self.jobserver.give(token)

    def run_test_in_slot(self, test):
        self.console.say(f"start    {test.name}")
        start = time.monotonic()
        try:
            self.execute(test)
        except Exception as error:  # a runner fault must still fail the test
            test.outcome, test.reason = "error", f"runner fault: {error!r}"
        test.seconds = time.monotonic() - start
        classify(test, self.options.known_issues.get(test.name))
        with self.count_lock:
            self.finished += 1
            count = f"[{self.finished}/{self.total}]"
        detail = f" ({test.reason})" if test.status != "PASS" else ""
        self.console.say(f"{test.status:<8} {test.name} "
                         f"{test.seconds:.1f} s ({test.cpu_seconds:.1f} s "
                         f"of processor time) {count}{detail}")

    def execute(self, test):
        log_path = self.log_dir / f"{test.name}.log"
        env = dict(os.environ)
        env["MSK_BUILD_DIR"] = str(self.build_dir)
        env["PYTHONPATH"] = os.pathsep.join(
            filter(None, [str(ROOT), env.get("PYTHONPATH", "")]))

        if test.error:
            test.outcome, test.reason = "error", test.error
        elif test.kind == "py":
            command = [sys.executable, test.script, *test.args]
            cpu = []
            rc, text, timed_out = run_command(
                command, log_path, self.options.timeout, env, cpu=cpu)
            test.cpu_seconds = sum(cpu)
            test.rc, test.text = rc, text
            self.judge(test, rc, None, timed_out)
            # A script that prints a failure fails even if it exits 0
            if test.outcome == "pass" and text is not None and "TEST FAILED" in text:
                test.outcome, test.reason = "fail", "printed TEST FAILED"
        else:
            command, problem = self.sv_command(test)
            if problem:
                test.outcome, test.reason = "build-error", problem
            else:
                cpu = []
                rc, text, timed_out = run_command(
                    command, log_path, self.options.timeout, env, cpu=cpu)
                test.cpu_seconds = sum(cpu)
                test.rc, test.text = rc, text
                self.judge(test, rc, text, timed_out)

    def judge(self, test, rc, text, timed_out):
        if timed_out:
            test.outcome = "timeout"
            test.reason = f"wall-clock limit of {self.options.timeout} s"
        elif rc != 0:
            test.outcome, test.reason = "fail", f"exit {rc}"
        elif text is not None:
            markers = [m for m in FAIL_MARKERS if m in text]
            if markers:
                test.outcome = "fail"
                test.reason = f"printed {markers[0]}"
            elif PASS_MARKER not in text:
                test.outcome = "fail"
                test.reason = f"printed no {PASS_MARKER}"
            else:
                test.outcome = "pass"
        else:
            test.outcome = "pass"

    def expected(self, test):
        """Orders the tests, the longest in the last run first.

        Untimed tests could be long, so they go ahead of the timed ones,
        those with the largest cycle limit first.
        """
        if test.name in self.expected_seconds:
            return self.expected_seconds[test.name]
        cycles = 0
        for word in test.args:
            name, _, value = word.partition("=")
            if name in ("+watchdog", "+max_cycles") and value.isdigit():
                cycles = max(cycles, int(value))
        return UNTIMED + cycles

    def submit(self, pool, test):
        return pool.submit(lambda: self.run_test(test), self.expected(test))

    def run_stage(self, pool, stage):
        """Starts each test of a stage once its own model is built."""
        groups = {}
        for test in stage:
            pair = (test.filelist, test.top)
            groups.setdefault(self.compiles.get(pair), []).append(test)
        futures = [self.submit(pool, test) for test in groups.pop(None, [])]
        for compiled in as_completed(list(groups)):
            futures += [self.submit(pool, test) for test in groups[compiled]]
        wait(futures)

    def run_testlist(self, pool, tests):
        # Keep py tests in order against their neighbours, since they write
        # inputs for later tests or check what earlier ones wrote.
        stage = []
        for test in tests + [None]:
            if test is None or test.kind == "py":
                if stage:
                    self.run_stage(pool, stage)
                    stage = []
                if test is not None:
                    self.submit(pool, test).result()
            else:
                stage.append(test)

    def run_all(self, tests):
        self.total = len(tests)
        self.expected_seconds = self.read_seconds(TEST_SECONDS)
        by_list = {}
        for test in tests:
            by_list.setdefault(test.testlist, []).append(test)
        pool = TestPool(self.options.jobs)
        try:
            drivers = [threading.Thread(target=self.run_testlist,
                                        args=(pool, group))
                       for group in by_list.values()]
            for driver in drivers:
                driver.start()
            for driver in drivers:
                driver.join()
        finally:
            pool.shutdown()
        self.write_test_seconds(tests)

    def report_coverage(self, tests):
        """Writes the manifest of the data files and runs the report."""
        simulations = [t for t in tests if t.kind == "sv"]
        unknown = [t.name for t in simulations if build_of(t) == "unknown"]
        for name in unknown:
            self.console.say(f"coverage: no build named in the top or file "
                             f"list of {name}, counted with every build")
        manifest = {sanitize(t.name): {"build": build_of(t),
                                       "status": t.status}
                    for t in simulations}
        (self.coverage_dir / "tests.json").write_text(
            json.dumps(manifest, indent=2, sort_keys=True) + "\n")
        command = [sys.executable, "dv/coverage/report.py",
                   "--data", relative(self.coverage_dir)]
        process = subprocess.run(command, cwd=ROOT,
                                 stdin=subprocess.DEVNULL)
        ok = process.returncode == 0

        # Annotate the sources with each build's counts
        for build in sorted({entry["build"] for entry in manifest.values()}):
            merged = self.coverage_dir / f"{build}.dat"
            if not merged.is_file():
                continue
            annotated = self.coverage_dir / "annotated" / build
            shutil.rmtree(annotated, ignore_errors=True)
            run_command(["verilator_coverage", "--annotate", annotated,
                         merged],
                        self.log_dir / f"coverage_annotate.{build}.log",
                        self.options.timeout)
        self.console.say(f"coverage: annotated sources in "
                         f"{relative(self.coverage_dir / 'annotated')}")
        return ok


def build_of(test):
    """Names the build whose parameters a testbench top or file list sets."""
    for text in (test.top, Path(test.filelist).stem):
        for build in BUILD_NAMES:
            if re.search(rf"(^|_){build}($|_)", text):
                return build
    return "unknown"


def write_results(path, tests):
    rows = [{"name": t.name, "kind": t.kind,
             "testlist": relative(t.testlist), "outcome": t.outcome,
             "status": t.status, "reason": t.reason,
             "seconds": round(t.seconds, 2),
             "cpu_seconds": round(t.cpu_seconds, 2)} for t in tests]
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(json.dumps(rows, indent=2) + "\n")


def parse_arguments():
    parser = argparse.ArgumentParser(
        description="Runs every testlist under dv/.")
    parser.add_argument("-k", dest="patterns", action="append", default=[],
                        metavar="PATTERN",
                        help="run tests whose name matches this regular "
                             "expression (repeatable)")
    parser.add_argument("--list", action="store_true",
                        help="list the selected tests and stop")
    parser.add_argument("--timeout", type=float, default=1800.0,
                        help="wall-clock limit per test in seconds")
    parser.add_argument("--compile-timeout", type=float, default=3600.0,
                        help="wall-clock limit per compile in seconds")
    parser.add_argument("-j", "--jobs", type=int, default=cpu_count(),
                        help="tests run at once")
    parser.add_argument("--cxx-opt", default=CXX_OPT, metavar="FLAG",
                        help="gcc optimization of the model's code "
                             f"(default {CXX_OPT})")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage and merge "
                             "the results")
    parser.add_argument("--sim-command",
                        default=os.environ.get("MSK_SIM_COMMAND", ""),
                        help="command that compiles and runs one test, with "
                             "{filelist} {top} {seed} {incdir} {build_dir} "
                             "{work} and {plusargs}; Verilator if empty")
    parser.add_argument("--build-dir", type=Path,
                        default=ROOT / "build" / "test")
    parser.add_argument("--known-issues", type=Path,
                        default=ROOT / "dv" / "known_issues.txt")
    parser.add_argument("--no-known-issues", action="store_true",
                        help="judge every test on its own result")
    parser.add_argument("--misses", action="store_true",
                        help="print the failure lines of each failed test "
                             "as miss lines of dv/known_issues.txt")
    return parser.parse_args()


def main():
    options = parse_arguments()
    options.jobs = max(1, options.jobs)
    if options.coverage and options.sim_command:
        print("coverage needs Verilator; leave out the simulator command")
        return 2

    testlists, tests, filelist_options = discover(ROOT / "dv")
    check_files(tests)
    if options.patterns:
        tests = [t for t in tests
                 if any(re.search(p, t.name) for p in options.patterns)]
    if options.list:
        for test in tests:
            target = (f"{test.filelist} {test.top}" if test.kind == "sv"
                      else test.script)
            print(f"{test.kind}  {test.name:<32} {target}  "
                  f"({relative(test.testlist)})")
        for filelist, words in sorted(filelist_options.items()):
            print(f"Verilator options for {filelist}: {' '.join(words)}")
        print(f"{len(tests)} tests in {len(testlists)} testlists")
        return 0

    known, problems = ({}, []) if options.no_known_issues else \
        read_known_issues(options.known_issues)
    options.known_issues = known
    for problem in problems:
        print(f"known issues: {problem}")
    if not tests:
        print("no tests selected")
        print("0 passed, 0 failed")
        return 1

    print(f"{len(tests)} tests from {len(testlists)} testlists, "
          f"{options.jobs} at once, seeds fixed by test name", flush=True)
    runner = Runner(options, filelist_options)
    shutil.rmtree(runner.log_dir, ignore_errors=True)
    if options.coverage:
        shutil.rmtree(runner.coverage_dir, ignore_errors=True)
        runner.coverage_dir.mkdir(parents=True)
    compile_pool = runner.start_compiles(tests)
    runner.run_all(tests)
    if compile_pool:
        compile_pool.shutdown()
        runner.jobserver.close()
    runner.write_compile_seconds()
    write_results(runner.build_dir / "results.json", tests)

    coverage_ok = runner.report_coverage(tests) if options.coverage else True
    passed = [t for t in tests if t.status == "PASS"]
    failed = [t for t in tests if t.status not in ("PASS", "XFAIL")]
    expected = [t for t in tests if t.status == "XFAIL"]
    print("\nSummary")
    for test in tests:
        if test.status != "PASS":
            print(f"  {test.status:<6} {test.name}: {test.reason}")
        for problem in test.unexcused[:10]:
            print(f"           {problem}")
    if options.misses:
        print("\nFailure lines as known-issue miss lines")
        for test in tests:
            lines = failure_lines(test.text) if test.outcome == "fail" else []
            if lines:
                print(test.name)
                for line in lines:
                    print(f"  miss: {miss_pattern(line)}")
    if expected:
        print(f"{len(expected)} expected failures (known issues)")
    if not options.patterns:
        names = {t.name for t in tests}
        # Cover points are judged by the coverage report
        for name in sorted(set(known) - names):
            if not name.startswith("cover."):
                print(f"known issues: {name} is in no testlist")
    test_cpu = sum(t.cpu_seconds for t in tests)
    print(f"processor time: {runner.compile_cpu:.0f} s in compiles, "
          f"{test_cpu:.0f} s in tests")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or problems or not coverage_ok else 0


if __name__ == "__main__":
    sys.exit(main())
