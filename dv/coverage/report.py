#!/usr/bin/env python3
"""Coverage figures of each build and the test plan's cover points."""

import argparse
import fnmatch
import json
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(?P<key>.*)' (?P<count>\d+)$")
KINDS = ("line", "branch")
SCOPES = re.compile(r"^(file|lines:\d+-\d+|function:\w+)$")
COVER_FILES = "dv/top/msk_tb_cover*.sv"


class CoverageError(Exception):
    pass


def say(text):
    print(f"coverage: {text}", flush=True)


def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if not part:
            continue
        name, sep, value = part.partition("\x02")
        if not sep:
            raise CoverageError(f"field without a value: {part!r}")
        fields[name] = value
    return fields


def read_points(path):
    """Returns {(file, line, column, kind, comment): count} for one data file.

    Instances of one source point are added together.
    """
    if not path.is_file():
        raise CoverageError(f"no data file {path}")
    points = {}
    with open(path, encoding="latin-1") as data:
        for number, raw in enumerate(data, start=1):
            line = raw.rstrip("\n")
            if number == 1 and line == HEADER:
                continue
            match = POINT.match(line)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line")
            fields = parse_key(match["key"])
            missing = [name for name in ("f", "l", "t") if name not in fields]
            if missing:
                raise CoverageError(
                    f"{path}:{number}: no {', '.join(missing)} field")
            key = (fields["f"], int(fields["l"]), fields.get("n", ""),
                   fields["t"], fields.get("o", ""))
            points[key] = points.get(key, 0) + int(match["count"])
    if not points:
        raise CoverageError(f"{path} holds no coverage points")
    return points


def function_lines(path, name):
    lines = path.read_text(errors="replace").splitlines()
    start = None
    for number, text in enumerate(lines, start=1):
        code = text.split("//", 1)[0]
        if start is None and re.search(rf"\bfunction\b.*\b{name}\s*\(", code):
            start = number
        elif start is not None and re.search(r"\bendfunction\b", code):
            return start, number
    return None


class Exclusion:
    def __init__(self, source, number, pattern, scope, kinds, reason):
        self.where = f"{source}:{number}"
        self.pattern = pattern
        self.scope = scope
        self.kinds = kinds
        self.reason = reason
        self.ranges = {}
        self.used = 0

    def resolve(self):
        files = sorted(str(path.relative_to(ROOT))
                       for path in ROOT.glob(self.pattern) if path.is_file())
        if not files:
            raise CoverageError(f"{self.where}: no file matches {self.pattern}")
        for name in files:
            if self.scope == "file":
                self.ranges[name] = (1, 1 << 30)
            elif self.scope.startswith("lines:"):
                first, last = self.scope[6:].split("-")
                self.ranges[name] = (int(first), int(last))
            else:
                found = function_lines(ROOT / name, self.scope[9:])
                if not found:
                    raise CoverageError(
                        f"{self.where}: no {self.scope} in {name}")
                self.ranges[name] = found

    def covers(self, point):
        name, line, _, kind, _ = point
        if kind not in self.kinds or name not in self.ranges:
            return False
        first, last = self.ranges[name]
        return first <= line <= last


def read_exclusions(path):
    if not path.is_file():
        raise CoverageError(f"no exclusion file {path}")
    exclusions = []
    source = path.relative_to(ROOT) if path.is_relative_to(ROOT) else path
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 3)
        if len(words) < 4:
            raise CoverageError(f"{source}:{number}: expected a file, a "
                                "scope, the kinds and a reason")
        pattern, scope, kinds, reason = words
        kinds = tuple(kinds.split(","))
        if not SCOPES.match(scope) or not set(kinds) <= set(KINDS):
            raise CoverageError(f"{source}:{number}: unparsed line")
        exclusion = Exclusion(source, number, pattern, scope, kinds, reason)
        exclusion.resolve()
        exclusions.append(exclusion)
    return exclusions


def read_known(path):
    known = {}
    if path.is_file():
        for raw in path.read_text().splitlines():
            parts = raw.split("#", 1)[0].split(None, 1)
            if len(parts) == 2 and parts[0].startswith("cover."):
                known[parts[0][6:]] = parts[1].strip()
    return known


def merge(build, files, folder):
    merged = folder / f"{build}.dat"
    command = ["verilator_coverage", "--write", str(merged),
               *[str(path) for path in files]]
    result = subprocess.run(command, cwd=ROOT, capture_output=True,
                            text=True)
    if result.returncode != 0 or not merged.is_file():
        raise CoverageError(f"verilator_coverage failed on the {build} "
                            f"build: {result.stderr.strip()[-400:]}")
    return merged


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figures(points, exclusions, prefix):
    """Counts the line and branch points of the RTL that no exclusion takes."""
    counts = {kind: [0, 0] for kind in KINDS}
    folders = {}
    for point, count in points.items():
        name, _, _, kind, _ = point
        if kind not in KINDS or not name.startswith(prefix):
            continue
        excluded = [e for e in exclusions if e.covers(point)]
        for exclusion in excluded:
            exclusion.used += 1
        if excluded:
            continue
        folder = "/".join(name.split("/")[:2])
        tally = folders.setdefault(folder, {k: [0, 0] for k in KINDS})
        for target in (counts[kind], tally[kind]):
            target[1] += 1
            target[0] += 1 if count else 0
    return counts, folders


def cover_points(points):
    found = {}
    for (name, line, _, kind, label), count in points.items():
        if kind == "user" and fnmatch.fnmatch(name, COVER_FILES):
            entry = found.setdefault(label, {"where": f"{name}:{line}",
                                             "count": 0})
            entry["count"] += count
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path,
                        default=ROOT / "build" / "test" / "coverage")
    parser.add_argument("--exclusions", type=Path,
                        default=ROOT / "dv" / "coverage" / "exclusions.txt")
    parser.add_argument("--known-issues", type=Path,
                        default=ROOT / "dv" / "known_issues.txt")
    parser.add_argument("--minimum", type=float, default=90.0,
                        help="percent of line and of branch points per build")
    options = parser.parse_args()

    try:
        return report(options)
    except CoverageError as error:
        say(f"FAILED: {error}")
        return 1


def report(options):
    manifest = options.data / "tests.json"
    if not manifest.is_file():
        raise CoverageError(f"no test manifest {manifest}")
    tests = json.loads(manifest.read_text())
    exclusions = read_exclusions(options.exclusions)
    known = read_known(options.known_issues)

    # Check that every simulation that passed wrote its data
    by_build = {}
    shared = []
    failed = False
    for name, entry in sorted(tests.items()):
        path = options.data / entry["build"] / f"{name}.dat"
        if path.is_file() and entry["build"] == "unknown":
            shared.append(path)
        elif path.is_file():
            by_build.setdefault(entry["build"], []).append(path)
        elif entry["status"] in ("PASS", "XPASS"):
            say(f"{name} passed but wrote no coverage data")
            failed = True
        else:
            say(f"{name} wrote no coverage data ({entry['status']})")
    if not by_build:
        raise CoverageError("no coverage data written")

    # Count a testbench of no build, such as one core's unit, with every build
    for files in by_build.values():
        files.extend(shared)

    # Figures of each build over the RTL
    covers = {}
    lines = ["Build  Kind    Hit     Points  Percent"]
    for build, files in sorted(by_build.items()):
        say(f"{build} build: merging {len(files)} data files")
        points = read_points(merge(build, files, options.data))
        counts, folders = figures(points, exclusions, "rtl/")
        for folder, tally in sorted(folders.items()):
            text = "  ".join(
                f"{kind} {percent(*tally[kind]):5.1f}% "
                f"({tally[kind][0]} of {tally[kind][1]})" for kind in KINDS)
            say(f"{build} build: {folder:<16} {text}")
        for kind in KINDS:
            hit, total = counts[kind]
            value = percent(hit, total)
            verdict = "ok" if total and value >= options.minimum else "LOW"
            failed |= verdict != "ok"
            say(f"{build} build: {kind} points {value:.1f}% ({hit} of "
                f"{total}), minimum {options.minimum:.0f}%, {verdict}")
            lines.append(f"{build:<6} {kind:<7} {hit:<7} {total:<7} "
                         f"{value:.1f}")
        for label, entry in cover_points(points).items():
            slot = covers.setdefault(label, {"where": entry["where"]})
            slot[build] = entry["count"]

    for exclusion in exclusions:
        if not exclusion.used:
            say(f"{exclusion.where}: exclusion matches no point, "
                "take it out")

    # Cover points of the test plan, hit in either build
    if not covers:
        raise CoverageError(f"no cover points found in {COVER_FILES}")
    builds = sorted(by_build)
    hit_count = 0
    for label, slot in sorted(covers.items()):
        counts = ", ".join(f"{build} {slot.get(build, 0)}" for build in builds)
        hit = any(slot.get(build, 0) for build in builds)
        hit_count += hit
        if hit and label in known:
            verdict = "hit, but listed as a known issue"
            failed = True
        elif hit:
            verdict = "hit"
        elif label in known:
            verdict = f"missed, known issue: {known[label]}"
        else:
            verdict = "MISSED"
            failed = True
        say(f"cover {label:<34} {verdict} ({counts})")
    say(f"{hit_count} of {len(covers)} cover points hit")
    for label in sorted(set(known) - set(covers)):
        say(f"known issues: cover.{label} names no cover point")
        failed = True

    (options.data / "summary.txt").write_text("\n".join(lines) + "\n")
    say("FAILED" if failed else "passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
