#!/usr/bin/env python3
"""Sum the closing lines of every test log and fail on a missing or failing one."""
import re
import sys

closing = re.compile(r"^(?:\w+:\s*)?(\d+) passed, (\d+) failed")
case_fail = re.compile(r"^\s*FAIL\s+(.*)$")


def known_cases(path):
    cases = set()
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                cases.add(line)
    return cases


def main():
    known = known_cases(sys.argv[1])
    passed = failed = known_failed = 0
    problems = []
    for log in sys.argv[2:]:
        print(f"reading {log}")
        with open(log, errors="replace") as handle:
            lines = handle.read().splitlines()
        totals = [closing.match(line) for line in lines]
        totals = [match for match in totals if match]
        if not totals:
            problems.append(f"{log}: no closing line (crash, time-out or no test)")
            continue
        log_passed = int(totals[-1].group(1))
        log_failed = int(totals[-1].group(2))
        failures = [case_fail.match(line).group(1) for line in lines if case_fail.match(line)]
        listed = [case for case in failures if any(case.startswith(entry) for entry in known)]
        unlisted = log_failed - len(listed)
        passed += log_passed
        known_failed += len(listed)
        failed += max(unlisted, 0)
        if unlisted > 0:
            problems.append(f"{log}: {unlisted} failing case(s) not in the known-issues list")
        for case in listed:
            print(f"known issue still failing: {case}")
    for problem in problems:
        print(problem)
    if problems and failed == 0:
        failed = len(problems)
    print(f"known failing cases: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
