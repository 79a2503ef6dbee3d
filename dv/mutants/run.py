#!/usr/bin/env python3
"""Mutant runs against their catching tests."""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests as runner  # noqa: E402
COLUMNS = ["id", "unit", "file", "line", "kind", "operator",
           "old", "new", "test", "waiver"]
COPY_IGNORE = shutil.ignore_patterns("build", ".git", "__pycache__")
PROVED = "equivalent: proved by"
MAX_WAIVERS = 2
RESOLVED = ("killed", "waived", "equivalent")
PRINT_LOCK = threading.Lock()


def say(text):
    with PRINT_LOCK:
        print(text, flush=True)


def cpu_count():
    # Count only the CPUs this process may run on, so that a run pinned with
    # taskset does not start more compiles and tests than it has cores.
    if hasattr(os, "sched_getaffinity"):
        return len(os.sched_getaffinity(0)) or 1
    return os.cpu_count() or 1


def read_table(path):
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"mutants: {path.name} does not start with the header")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) < len(COLUMNS) - 1:
            sys.exit(f"mutants: {path.name}:{number} has too few columns")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_enabled(path):
    if not path.is_file():
        return set()
    units = set()
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.add(line)
    return units


def test_names(row):
    return [name.strip() for name in row["test"].split(",") if name.strip()]


def copy_tree(target):
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(ROOT, target, ignore=COPY_IGNORE, symlinks=True)


def apply_mutant(tree, row):
    """Writes the new text over the old line; returns a problem or None."""
    path = tree / row["file"]
    if not path.is_file():
        return f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    in_place = 0 < number <= len(lines) and \
        lines[number - 1].strip() == row["old"]
    if not in_place:
        matches = [index + 1 for index, line in enumerate(lines)
                   if line.strip() == row["old"]]
        if len(matches) != 1:
            return "line is no longer unique" if matches else "line is gone"
        number = matches[0]
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    ending = line[len(line.rstrip("\r\n")):]
    lines[number - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return None


def run_tests(tree, names, options, jobs):
    """Runs the named tests in the tree; returns their rows or None."""
    pattern = "^(" + "|".join(re.escape(name) for name in names) + ")$"
    command = [sys.executable, "dv/run_tests.py", "--no-known-issues",
               "-k", pattern, "-j", str(jobs),
               "--timeout", str(options.timeout)]
    if options.cxx_opt:
        command.append(f"--cxx-opt={options.cxx_opt}")
    log_path = tree / "build" / "mutant_run.log"
    log_path.parent.mkdir(parents=True, exist_ok=True)
    with open(log_path, "w") as log:
        subprocess.run(command, cwd=tree, stdin=subprocess.DEVNULL,
                       stdout=log, stderr=subprocess.STDOUT)
    results_path = tree / "build" / "test" / "results.json"
    if not results_path.is_file():
        return None
    rows = json.loads(results_path.read_text())
    results = {row["name"]: row for row in rows}
    return [results.get(name) for name in names]


def verdict(results):
    if results is None or any(result is None for result in results):
        return "error", "runner wrote no result for the test"
    outcomes = {result["outcome"] for result in results}
    failed = [r["name"] for r in results if r["outcome"] == "fail"]
    if "build-error" in outcomes:
        return "no-build", "the mutated tree does not compile"
    if failed:
        return "killed", f"by {', '.join(failed)}"
    if "timeout" in outcomes:
        return "timeout", "wall-clock limit, which is no kill"
    if outcomes == {"pass"}:
        return "survived", "every test passed"
    return "error", f"outcomes {', '.join(sorted(outcomes))}"


def keep_logs(tree, target, stage=""):
    """Copies the test logs of one run, adding to those of earlier stages."""
    if not stage:
        shutil.rmtree(target, ignore_errors=True)
    logs = tree / "build" / "test" / "logs"
    if logs.is_dir():
        shutil.copytree(logs, target, dirs_exist_ok=True)
    run_log = tree / "build" / "mutant_run.log"
    if run_log.is_file():
        target.mkdir(parents=True, exist_ok=True)
        shutil.copy(run_log, target / f"run{stage}.log")


class Costs:
    """Expected seconds of each catching test, from the baseline run.

    A test's testlist is its stage, and a stage costs its tests' seconds
    plus the compiles of their testbenches.
    """

    def __init__(self):
        _, tests, _ = runner.discover(ROOT / "dv")
        self.tests = {test.name: test for test in tests}
        self.test_seconds = {}
        self.compile_seconds = {}

    def read(self, tree):
        build = tree / "build" / "test"
        for name, values in ((runner.TEST_SECONDS, self.test_seconds),
                             (runner.COMPILE_SECONDS,
                              self.compile_seconds)):
            try:
                values.update(json.loads((build / name).read_text()))
            except (OSError, ValueError):
                pass

    def stages(self, names):
        """Groups the tests by testlist, the cheapest group first."""
        groups = {}
        for name in names:
            test = self.tests.get(name)
            key = str(test.testlist) if test else name
            groups.setdefault(key, []).append(name)

        def cost(group):
            seconds = 0.0
            pairs = set()
            for name in group:
                test = self.tests.get(name)
                seconds += self.test_seconds.get(name, runner.UNTIMED)
                if test and test.kind == "sv":
                    pairs.add(f"{test.filelist} {test.top}")
            for pair in pairs:
                seconds += self.compile_seconds.get(pair, runner.UNTIMED)
            return seconds

        return sorted(groups.values(), key=cost)


def run_stages(tree, row, options, jobs, costs, logs):
    """Runs the catching tests a testlist at a time, the cheapest first.

    The run stops at the first stage that kills the mutant or does not
    build, since the later stages could only add to the same verdict.
    """
    results = []
    stages = costs.stages(test_names(row))
    for number, names in enumerate(stages, start=1):
        stage = run_tests(tree, names, options, jobs)
        keep_logs(tree, logs, stage=f".{number}")
        if stage is None:
            return None
        results += stage
        status, _ = verdict(results)
        if status in ("killed", "no-build", "error"):
            break
    return results


def run_mutant(row, options, work, jobs, costs):
    start = time.monotonic()
    tree = work / row["id"]
    logs = work / "logs" / row["id"]
    shutil.rmtree(logs, ignore_errors=True)
    copy_tree(tree)
    problem = apply_mutant(tree, row)
    if problem:
        result = ("line-gone", problem)
    else:
        result = verdict(run_stages(tree, row, options, jobs, costs, logs))
    if not options.keep:
        shutil.rmtree(tree, ignore_errors=True)
    status, detail = result
    if status == "survived" and row["waiver"].startswith(PROVED):
        status, detail = "equivalent", row["waiver"]
    elif status == "survived" and row["waiver"]:
        status, detail = "waived", row["waiver"]
    say(f"{row['id']}  {status:<9} {detail}  "
        f"({row['file']}:{row['line']}, {time.monotonic() - start:.0f} s)")
    return row["id"], status, detail


def baseline(rows, options, work, jobs, costs):
    """Runs every catching test on the unmutated tree."""
    names = sorted({name for row in rows for name in test_names(row)})
    say(f"baseline: {len(names)} catching tests on the unmutated tree")
    tree = work / "baseline"
    copy_tree(tree)
    results = run_tests(tree, names, options, jobs)
    keep_logs(tree, work / "logs" / "baseline")
    costs.read(tree)
    shutil.rmtree(tree, ignore_errors=True)
    broken = set()
    for name, result in zip(names, results or [None] * len(names)):
        outcome = result["outcome"] if result else "missing"
        if outcome != "pass":
            broken.add(name)
            say(f"baseline: {name} does not pass ({outcome})")
    return broken


def main():
    parser = argparse.ArgumentParser(
        description="Runs the mutants of the enabled units.")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--enabled", type=Path, default=HERE / "enabled.txt")
    parser.add_argument("--id", dest="ids", action="append", default=[],
                        help="run this mutant whatever its unit (repeatable)")
    parser.add_argument("-j", "--jobs", type=int,
                        default=max(1, cpu_count() // 2),
                        help="mutants run at once")
    parser.add_argument("--timeout", type=float, default=600.0,
                        help="wall-clock limit per test in seconds")
    parser.add_argument("--cxx-opt", default="", metavar="FLAG",
                        help="gcc optimization of the models, passed to "
                             "the test runner")
    parser.add_argument("--keep", action="store_true",
                        help="keep the mutated trees")
    options = parser.parse_args()

    if not options.table.is_file():
        print(f"mutants: no table {options.table}")
        return 1
    rows = read_table(options.table)
    waivers = [row["id"] for row in rows
               if row["waiver"] and not row["waiver"].startswith(PROVED)]
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers in the table "
              f"({', '.join(waivers)}), at most {MAX_WAIVERS} allowed")
        return 1
    if options.ids:
        rows = [row for row in rows if row["id"] in options.ids]
    else:
        enabled = read_enabled(options.enabled)
        names = ", ".join(sorted(enabled)) or "none"
        print(f"mutants: enabled units: {names}")
        rows = [row for row in rows if row["unit"] in enabled]
    if not rows:
        print("mutants: no mutant selected")
        return 1

    work = ROOT / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    untested = [row for row in rows if not test_names(row)]
    for row in untested:
        print(f"{row['id']}  no-test   no catching test named in the table")
    rows = [row for row in rows if test_names(row)]
    workers = max(1, min(options.jobs, len(rows) or 1))
    jobs = max(1, cpu_count() // workers)

    results = [(row["id"], "no-test", "") for row in untested]
    if rows:
        costs = Costs()
        broken = baseline(rows, options, work, cpu_count(), costs)
        runnable = []
        for row in rows:
            bad = broken.intersection(test_names(row))
            if bad:
                detail = f"{', '.join(sorted(bad))} fails without the mutant"
                say(f"{row['id']}  invalid   {detail}")
                results.append((row["id"], "invalid", detail))
            else:
                runnable.append(row)
        print(f"mutants: {len(runnable)} to run, {workers} at once")
        with ThreadPoolExecutor(max_workers=workers) as pool:
            results += list(pool.map(
                lambda row: run_mutant(row, options, work, jobs, costs),
                runnable))

    # Summarize
    summary_path = work / "results.tsv"
    summary_path.write_text("id\tstatus\tdetail\n" + "".join(
        f"{ident}\t{status}\t{detail}\n" for ident, status, detail in results))
    counts = {}
    for _, status, _ in results:
        counts[status] = counts.get(status, 0) + 1
    print("mutants: " + ", ".join(f"{count} {status}"
                                  for status, count in sorted(counts.items())))
    bad = [r for r in results if r[1] not in RESOLVED]
    for ident, status, detail in sorted(bad):
        advice = {"no-build": "take the row out of the table",
                  "line-gone": "take the row out of the table",
                  "survived": "add a test or waive it with a reason",
                  "timeout": "the test must end on its own watchdog",
                  "no-test": "name the catching test in the table"}
        print(f"  {ident} {status}: {advice.get(status, detail)}")
    print(f"mutants: results in {summary_path.relative_to(ROOT)}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
