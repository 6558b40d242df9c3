#!/usr/bin/env python3
"""Mutation runs: draw RTL lines into the mutant table, or run the table."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
KNOWN = "dv/known_issues.txt"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "args", "waiver"]
MAX_WAIVED = 2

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
# A fault on a parameter of an instance (named in CamelCase) gives that module a class of its own,
# which every generated file of the bench includes, so its copy compiles cold. Such a copy
# compiles its fast files at -O0, as the macro build does, which takes about a third of the CPU.
PARAMETER = re.compile(r"^\s*\.[A-Z]\w*\s*\(")
COLD_VOPT = "VOPT=OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O2"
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
        rows = list(csv.DictReader(handle, delimiter="\t"))
    for row in rows:
        row["args"] = row.get("args") or ""
        row["waiver"] = row.get("waiver") or ""
    return rows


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
                             "args": "", "waiver": ""})
                taken.add((path, str(number)))
                print(f"drew mutant {next_id}: {path}:{number} ({kind})")
                next_id += 1
                added += 1
    write_table(rows)


def copy_tree(files, work):
    shutil.rmtree(work, ignore_errors=True)
    for name in files:
        target = os.path.join(work, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(name, target)


def make_env(work, build_root):
    """Give each copy its own build folder and the main tree's compiler cache. The folder is
    also passed on each make's command line, where it overrides a BUILD given to the parent."""
    env = dict(os.environ, BUILD=os.path.abspath(os.path.join(work, "build")))
    env.setdefault("CCACHE_DIR", os.path.join(os.path.dirname(build_root), "ccache"))
    env["CCACHE_DIR"] = os.path.abspath(env["CCACHE_DIR"])
    # Drop the parent's base so that the copy's make takes its own tree as the base. The cache
    # then sees the same relative paths as in the main tree, and an unchanged file hits. The
    # locale variables must also match the main build's, as ccache hashes them, so make mutants
    # runs this script with PYTHONCOERCECLOCALE=0.
    env.pop("CCACHE_BASEDIR", None)
    # Count this copy's compiles apart from the other copies that share the cache
    env["CCACHE_STATSLOG"] = os.path.abspath(os.path.join(work, "build", "ccache.stats"))
    return env


def cache_summary(stats_log):
    """Read a copy's ccache statistics log: how many compiles it took from the cache."""
    if not os.path.exists(stats_log):
        return "no compile"
    compiles = hits = 0
    with open(stats_log, errors="replace") as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("#"):
                compiles += 1
            elif line in ("direct_cache_hit", "preprocessed_cache_hit"):
                hits += 1
    return f"{hits} of {compiles} compiles from the cache"


def tail(text, count=3):
    return " | ".join(text.strip().splitlines()[-count:])


def known_cases():
    cases = []
    with open(KNOWN) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                cases.append(line)
    return cases


def verdict(log):
    """Read a run log: the failing cases it names, or why it holds no test failure."""
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()
    known = known_cases()
    failing = []
    errors = 0
    for line in lines:
        match = re.match(r"^\s*FAIL\s+(.*)$", line)
        if match:
            text = match.group(1)
            if text.startswith("case_selection"):
                return None, "its case selection ran no case"
            if not any(text.startswith(entry) for entry in known):
                failing.append(text.split()[0].rstrip(":"))
        elif "%Error" in line:
            errors += 1
    totals = [re.match(r"^(?:\w+:\s*)?(\d+) passed, (\d+) failed", line) for line in lines]
    totals = [match for match in totals if match]
    # An assertion that stops a unit bench leaves an error and no closing line
    if not totals and errors:
        failing.append("simulation error")
    return failing, ""


def run_command(command, env=None, timeout=None):
    """Run a command in a process group of its own, and end the whole group on a time-out, so
    that no simulation outlives its make."""
    process = subprocess.Popen(command, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, ""
    return process.returncode, output


def make_options(row):
    """Give the build options of a row's copy: the same as the main tree's unless it compiles cold."""
    return [COLD_VOPT] if PARAMETER.match(row["old"]) else []


def run_test(row, work, env, args, plusargs):
    """Run the row's test in a copy; return (killed, message), killed None when it did not run."""
    log = os.path.join(env["BUILD"], "logs", f"{row['test']}.log")
    if os.path.exists(log):
        os.remove(log)
    command = ["make", "-C", work, f"BUILD={env['BUILD']}", f"run-{row['test']}",
               f"PLUSARGS={plusargs}"] + make_options(row)
    returncode, output = run_command(command, env, args.timeout)
    if returncode is None:
        return None, "wall-clock time-out, not a kill"
    # A run step that fails before its test writes a log is no kill
    if not os.path.exists(log):
        return None, f"test did not run: {tail(output)}"
    failing, reason = verdict(log)
    if failing is None:
        return None, reason
    if returncode == 0:
        return False, f"survived {row['test']} {plusargs}".rstrip()
    if not failing:
        return None, "run failed with no failing case in its log, not a kill"
    named = ", ".join(sorted(set(failing))[:3])
    return True, f"killed by {row['test']} {plusargs} ({named})".replace("  ", " ")


def run_equiv(row, args):
    """Run the equivalence proof of a row; return (verdict, message)."""
    begin = time.monotonic()
    command = ["make", "--no-print-directory", "mutant-equiv", f"ROW={row['id']}"]
    returncode, output = run_command(command, timeout=args.timeout)
    if returncode is None:
        return "survived", "equivalence proof timed out, not a proof"
    seconds = f"proof {time.monotonic() - begin:.0f} s"
    if returncode != 0:
        return "survived", f"equivalence not proved (exit {returncode}): {tail(output)}, {seconds}"
    return "proved", f"proved equivalent by make mutant-equiv ROW={row['id']}, {seconds}"


def run_one(row, files, args):
    """Apply one mutant to a copy of the tree and run its test; return (verdict, message)."""
    if row["test"] == "equiv":
        return run_equiv(row, args)
    begin = time.monotonic()
    work = os.path.join(args.build, f"mutant_{row['id']}")
    copy_tree(files, work)
    path = os.path.join(work, row["file"])
    error = apply_fault(row, path, path)
    if error:
        return "survived", error
    env = make_env(work, args.build)
    returncode, output = run_command(["make", "-C", work, f"BUILD={env['BUILD']}",
                                      f"build-{row['test']}"] + make_options(row), env)
    built = time.monotonic()
    cache = cache_summary(env["CCACHE_STATSLOG"])
    if returncode != 0:
        return "survived", f"does not build: {tail(output)}"

    # Run the row's own case first, and the whole test only if that case does not kill. A
    # waived row, or one listed as a known issue, runs its own case alone.
    known = any(f"mutant_{row['id']}" == entry.split()[0] for entry in known_cases())
    killed, message = run_test(row, work, env, args, row["args"])
    if killed is not True and row["args"] and not row["waiver"] and not known:
        first = message
        killed, message = run_test(row, work, env, args, "")
        message = f"{first}; whole test: {message}"
        if killed:
            message += " (its args column names the wrong case)"
    seconds = f"build {built - begin:.0f} s ({cache}), run {time.monotonic() - built:.0f} s"
    if killed:
        shutil.rmtree(work, ignore_errors=True)
    return ("killed" if killed else "survived"), f"{message}, {seconds}"


def run(args):
    table = read_table()
    rows = [row for row in table if not args.units or row["unit"] in args.units]
    if not rows:
        print("no mutant rows to run")
        return 1
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    left_out = [row["id"] for row in table if row not in rows]
    files = subprocess.run(["git", "ls-files"], capture_output=True, text=True,
                           check=True).stdout.split()
    args.build = os.path.abspath(args.build)

    # Start the top-level rows first, as they take longest, and among them the rows whose copies
    # compile cold
    rows.sort(key=lambda row: (not row["test"].startswith("top_"),
                               not PARAMETER.match(row["old"]), int(row["id"])))
    print(f"running {len(rows)} of the {len(table)} mutant rows, {args.jobs} at a time", flush=True)
    if left_out and not args.only:
        print(f"rows not run: {', '.join(left_out)}", flush=True)
    counts = {"killed": 0, "proved": 0, "waived": 0, "survived": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, row, files, args): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict_name, message = future.result()
            label = f"mutant_{row['id']} ({row['file']}:{row['line']})"
            if verdict_name in ("killed", "proved"):
                print(f"PASS {label}: {message}", flush=True)
            elif row["waiver"]:
                verdict_name = "waived"
                print(f"waived {label}: {message}: {row['waiver']}", flush=True)
            else:
                print(f"FAIL {label}: {message}", flush=True)
            counts[verdict_name] += 1

    # The table may hold at most two waived rows
    failed = counts["survived"]
    waivers = [row["id"] for row in table if row["waiver"]]
    if len(waivers) > MAX_WAIVED:
        print(f"FAIL waivers: rows {', '.join(waivers)} are waived, at most {MAX_WAIVED} may be",
              flush=True)
        failed += 1
    print(f"{counts['killed'] + counts['proved']} passed, {failed} failed")
    print(f"mutant counts: {counts['killed']} killed, {counts['proved']} proved equivalent, "
          f"{counts['waived']} waived, {counts['survived']} survived, {len(rows)} total")
    return 1 if failed else 0


def holds_line(row, lines):
    """Tell whether the row's line number still holds its old text."""
    index = int(row["line"]) - 1
    return index < len(lines) and lines[index].strip() == row["old"]


def apply_fault(row, source, target):
    """Write source with the row's fault to target; return an error text or None."""
    with open(source) as handle:
        lines = handle.read().split("\n")
    if not holds_line(row, lines):
        return f"line gone at {row['file']}:{row['line']}"
    index = int(row["line"]) - 1
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return None


def check(args):
    """Fail when a row's line no longer reads as its old column."""
    moved = 0
    for row in read_table():
        with open(row["file"]) as handle:
            lines = handle.read().split("\n")
        if holds_line(row, lines):
            continue
        found = [str(number + 1) for number, text in enumerate(lines) if text.strip() == row["old"]]
        print(f"FAIL mutant_{row['id']}: {row['file']}:{row['line']} no longer holds its line"
              f" (found at {', '.join(found) or 'no line'})")
        moved += 1
    print(f"mutant table: {moved} rows off their lines")
    return 1 if moved else 0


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
    run_parser.add_argument("--only", default="", help="comma-separated row ids")
    run_parser.add_argument("units", nargs="*")
    sub.add_parser("check", help="check that every row still names its line")
    args = parser.parse_args()
    if args.command == "check":
        return check(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
