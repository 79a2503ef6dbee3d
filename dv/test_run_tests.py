#!/usr/bin/env python3
"""Known-issue classifier checks"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dv.run_tests import (  # noqa: E402
    Test, classify, miss_pattern, parse_known_issues)

failures = []

ENTRIES = """\
# Two entries
top_settle_power_small  Power policy misses the settling target.
  miss: ERROR: settling: power policy, equal load, up overshoot 4\\.69 % is not under 3 %
top_control_hybrid_held  Held windows of a lowered rail.
  miss: check_control: FAIL hybrid_settle_small\\.log: window 86: .*
"""
MISS = "ERROR: settling: power policy, equal load, up overshoot 4.69 % is not under 3 %"
SAFETY = ("ERROR: voltage safety: core 9 at level 12 needs 1552, rail 1 "
          "gives 1536 (rail codes)")
HELD = ("check_control: FAIL hybrid_settle_small.log: window 86: estimate "
        "26.853 W, price of its levels 28.259 W")


def check(name, condition, detail=""):
    """Record and print one check."""
    print(f"test_run_tests: {name}: {'ok' if condition else 'FAILED'} "
          f"{detail}")
    if not condition:
        failures.append(name)


def run(name, outcome, lines, rc=0, kind="sv"):
    """Classify one made-up run of a test against the entries above."""
    issues, _ = parse_known_issues(ENTRIES)
    test = Test(name=name, kind=kind, testlist=Path("testlist"), line=1)
    test.outcome, test.rc, test.text = outcome, rc, "\n".join(lines) + "\n"
    test.reason = "made up"
    classify(test, issues.get(name))
    return test


def expect(name, status, test):
    check(name, test.status == status,
          f"({test.status}, {test.unexcused[:1] or test.reason})")


def main():
    # Read the entries
    issues, problems = parse_known_issues(ENTRIES)
    check("two entries read", sorted(issues) == [
        "top_control_hybrid_held", "top_settle_power_small"], str(problems))
    _, problems = parse_known_issues("top_a  reason\n")
    check("entry with no miss refused", len(problems) == 1, str(problems))
    _, problems = parse_known_issues("top_a  reason\n  miss: (\n")
    check("bad pattern refused", any("bad pattern" in p for p in problems))
    _, problems = parse_known_issues("  miss: x\n")
    check("miss line with no entry refused", len(problems) == 1)

    # Excuse the named miss alone
    verdict = "TEST FAILED (1 errors)"
    expect("named miss is XFAIL", "XFAIL",
           run("top_settle_power_small", "fail", [MISS, verdict]))
    expect("voltage safety line is FAIL", "FAIL",
           run("top_settle_power_small", "fail",
               [MISS, SAFETY, "TEST FAILED (2 errors)"]))
    expect("timeout is FAIL", "FAIL",
           run("top_settle_power_small", "timeout", [MISS]))
    expect("watchdog is FAIL", "FAIL",
           run("top_settle_power_small", "fail",
               [MISS, "ERROR: watchdog expired after 900000 cycles",
                "TEST FAILED", "%Fatal: msk_tb.sv:327: watchdog"], rc=1))
    expect("assertion is FAIL", "FAIL",
           run("top_settle_power_small", "fail",
               [MISS, "%Error: msk_cap_pi_chk.sv:40: Assertion failed",
                verdict]))
    expect("error limit is FAIL", "FAIL",
           run("top_settle_power_small", "fail",
               [MISS, "TEST FAILED (error limit reached)"], rc=1))
    expect("uncounted failure is FAIL", "FAIL",
           run("top_settle_power_small", "fail",
               [MISS, "TEST FAILED (2 errors)"]))
    expect("miss not seen is FAIL", "FAIL",
           run("top_settle_power_small", "fail",
               [MISS.replace("4.69", "4.70"), verdict]))
    expect("listed pass is XPASS", "XPASS",
           run("top_settle_power_small", "pass", ["TEST PASSED"]))
    expect("unlisted failure is FAIL", "FAIL",
           run("top_settle_power_large", "fail", [MISS, verdict]))

    # Script checks
    expect("script miss is XFAIL", "XFAIL",
           run("top_control_hybrid_held", "fail",
               [HELD, "check_control: FAILED"], rc=1, kind="py"))
    expect("other script failure is FAIL", "FAIL",
           run("top_control_hybrid_held", "fail",
               [HELD, "check_control: FAIL hybrid_trim_large.log: window "
                "118: estimate", "check_control: FAILED"], rc=1, kind="py"))
    expect("script crash is FAIL", "FAIL",
           run("top_control_hybrid_held", "fail",
               [HELD, "Traceback (most recent call last):",
                "KeyError: 3"], rc=1, kind="py"))

    # Write a line back as a miss
    line = "ERROR: core 1 CORE_IDLE[1] 0x1033 (state 3) +0.5 % ^$|*?{}"
    check("miss line matches its line alone",
          run_pattern(line, line) and not run_pattern(line, line + "0"))

    print(f"test_run_tests: {len(failures)} failures")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 1 if failures else 0


def run_pattern(line, text):
    issues, problems = parse_known_issues(
        f"top_a  reason\n  miss: {miss_pattern(line)}\n")
    return not problems and issues["top_a"].misses[0].fullmatch(text)


if __name__ == "__main__":
    sys.exit(main())
