#!/usr/bin/env python3
"""Merge the coverage of every test run and judge it against the limits."""
import glob
import re
import subprocess
import sys

LIMIT = 90.0
point = re.compile(r"^C '(?P<key>.*)' (?P<count>\d+)$")
summary = re.compile(r"^\s*(lines|branches)\.+: ([\d.]+)% \((\d+) of (\d+)")


def run(command):
    print("coverage: " + " ".join(command), flush=True)
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        raise SystemExit(f"coverage: {command[0]} failed")
    return result.stdout + result.stderr


def cover_points(merged):
    hits = {}
    with open(merged, errors="replace") as handle:
        for text in handle:
            match = point.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group("key").split("\x01") if "\x02" in item)
            if fields.get("t") != "user" or not fields.get("f", "").startswith("rtl/"):
                continue
            key = (fields["f"], fields.get("o", "?"))
            hits[key] = hits.get(key, 0) + int(match.group("count"))
    return hits


def main():
    logs, work = sys.argv[1], sys.argv[2]
    runs = sorted(glob.glob(f"{logs}/cov_*.dat"))
    passed = failed = 0

    # Merge every run, then keep the RTL
    if not runs:
        print("FAIL coverage: no coverage file from any test run")
        print("0 passed, 1 failed")
        return 1
    print(f"coverage: {len(runs)} runs")
    merged = f"{work}/merged.dat"
    run(["verilator_coverage", "--write", merged] + runs)
    run(["verilator_coverage", "--write-info", f"{work}/all.info", merged])
    run(["lcov", "--extract", f"{work}/all.info", "rtl/*", "-o", f"{work}/rtl.info",
         "--branch-coverage", "--ignore-errors", "unused"])
    print(run(["lcov", "--list", f"{work}/rtl.info", "--branch-coverage"]))

    # Judge lines and branches
    found = {}
    for text in run(["lcov", "--summary", f"{work}/rtl.info", "--branch-coverage"]).splitlines():
        match = summary.match(text)
        if match:
            found[match.group(1)] = (float(match.group(2)), match.group(3), match.group(4))
    for kind in ("lines", "branches"):
        if kind not in found:
            print(f"FAIL coverage_{kind}: no figure in the lcov summary")
            failed += 1
            continue
        percent, hit, total = found[kind]
        verdict = "PASS" if percent >= LIMIT else "FAIL"
        passed += verdict == "PASS"
        failed += verdict == "FAIL"
        print(f"{verdict} coverage_{kind}: {percent:.1f}% ({hit} of {total}, limit {LIMIT:.0f}%)")

    # Judge the cover points of the RTL
    hits = cover_points(merged)
    missed = sorted(f"{name} ({file})" for (file, name), count in hits.items() if count == 0)
    if not hits:
        print("FAIL coverage_cover_points: no cover point in the merged coverage")
        failed += 1
    elif missed:
        print(f"FAIL coverage_cover_points: {len(missed)} of {len(hits)} never hit")
        for name in missed:
            print(f"  missed {name}")
        failed += 1
    else:
        print(f"PASS coverage_cover_points: {len(hits)} of {len(hits)} hit")
        passed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
