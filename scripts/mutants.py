#!/usr/bin/env python3
"""Mutation runs: draw RTL lines into the mutant table, or run the table."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# Fault operators, tried in this order on the drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    ("&&", "||"),
    ("||", "&&"),
    (" & ", " | "),
    (" | ", " & "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case|else)\b|state|valid|ready|start|kill|pending|run|_en\b|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"logic|function|endfunction|end|begin|default|always|assign\s+unused|for\s*\(|genvar)")


def rhs_span(text):
    """Return the part of a line that may be mutated: the condition or right-hand side."""
    match = re.match(r"^\s*[\w\[\]\.:\s]+?\s*(<=|=)(?!=)", text)
    if match and not text.lstrip().startswith(("if", "else", "case")):
        return match.end()
    return 0


def candidates(unit, kind):
    rows = []
    folder = os.path.join("rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(folder, name)
        with open(path) as handle:
            for number, text in enumerate(handle, start=1):
                text = text.rstrip("\n")
                if not text.strip() or SKIP.match(text) or "QD_ASSERT" in text or "QD_COVER" in text:
                    continue
                is_control = bool(CONTROL.search(text))
                if (kind == "control") != is_control:
                    continue
                start = rhs_span(text)
                if any(old in text[start:] for old, _ in OPERATORS):
                    rows.append((path, number, text))
    return rows


def mutate(text):
    start = rhs_span(text)
    for old, new in OPERATORS:
        index = text.find(old, start)
        if index >= 0:
            return text[:index] + new + text[index + len(old):]
    return None


def shuffled(items, seed):
    """Order items with GNU shuf, seeded, so the draw can be repeated."""
    source = f"/tmp/qd_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    listing = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=listing,
                            capture_output=True, text=True, check=True)
    return [items[int(line)] for line in result.stdout.split()]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for unit, count, test in (spec.split(":") for spec in args.units):
        count = int(count)
        for kind, share in (("control", (count + 1) // 2), ("data", count // 2)):
            pool = [item for item in candidates(unit, kind) if (item[0], str(item[1])) not in taken]
            added = 0
            for path, number, text in shuffled(pool, args.seed + next_id):
                if added == share:
                    break
                new = mutate(text)
                if new is None:
                    continue
                rows.append({"id": str(next_id), "unit": unit, "file": path, "line": str(number),
                             "kind": kind, "old": text.strip(), "new": new.strip(), "test": test,
                             "waiver": ""})
                taken.add((path, str(number)))
                print(f"drew mutant {next_id}: {path}:{number} ({kind})")
                next_id += 1
                added += 1
    write_table(rows)


def run_one(row, files, build_root, timeout):
    """Apply one mutant to a copy of the tree and run its test; return (killed, message)."""
    work = os.path.join(build_root, f"mutant_{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    for name in files:
        target = os.path.join(work, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(name, target)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False, f"line gone at {row['file']}:{row['line']}"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    env = dict(os.environ, BUILD=os.path.abspath(os.path.join(work, "build")))
    build = subprocess.run(["make", "-C", work, f"build-{row['test']}"], env=env,
                           capture_output=True, text=True)
    if build.returncode != 0:
        tail = " | ".join((build.stdout + build.stderr).strip().splitlines()[-3:])
        return False, f"does not build: {tail}"
    log = os.path.join(env["BUILD"], "logs", f"{row['test']}.log")
    try:
        result = subprocess.run(["make", "-C", work, f"run-{row['test']}"], env=env,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, "wall-clock time-out, not a kill"
    # A run step that fails before its test writes a log is no kill.
    if not os.path.exists(log):
        tail = " | ".join((result.stdout + result.stderr).strip().splitlines()[-3:])
        return False, f"test did not run: {tail}"
    shutil.rmtree(work, ignore_errors=True)
    if result.returncode != 0:
        return True, f"killed by {row['test']}"
    return False, f"survived {row['test']}"


def run(args):
    rows = [row for row in read_table() if not args.units or row["unit"] in args.units]
    if not rows:
        print("no mutant rows to run")
        return 1
    files = subprocess.run(["git", "ls-files"], capture_output=True, text=True,
                           check=True).stdout.split()
    waived = {row["id"] for row in rows if row.get("waiver")}
    print(f"running {len(rows)} mutant rows, {args.jobs} at a time", flush=True)
    killed = survived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, row, files, args.build, args.timeout): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            was_killed, message = future.result()
            label = f"mutant_{row['id']} ({row['file']}:{row['line']})"
            if was_killed:
                print(f"PASS {label}: {message}", flush=True)
                killed += 1
            elif row["id"] in waived:
                print(f"waived {label}: {message}: {row['waiver']}", flush=True)
            else:
                print(f"FAIL {label}: {message}", flush=True)
                survived += 1
    print(f"{killed} passed, {survived} failed")
    return 1 if survived else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="add rows for unit:count:test")
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("units", nargs="+")
    run_parser = sub.add_parser("run", help="run the table")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--timeout", type=int, default=600)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
