#!/usr/bin/env python3
"""Prove that a mutant row has the same outputs as the design, from reset onwards."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time

from mutants import apply_fault

TABLE = "dv/mutants/mutants.tsv"
DEFINES = ["-DQD_NO_ASSERT"]
INCLUDES = ["-I", "rtl/lib"]
CLOCK = "clk_i"
RESET = "rst_ni"
WRAPPER = "qd_equiv_top"
# The SMT engine finds short counterexamples with a readable trace, and PDR after register
# correspondence gives the full proof
ENGINES = ["smtbmc bitwuzla", "abc scorr; pdr"]
UNRESET = "t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$ff t:$dffsr t:$dffsre"


def say(text):
    print(f"mutant_equiv: {text}", flush=True)


def read_row(table, number):
    with open(table) as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            if row["id"] == str(number):
                return row
    return None


def unit_sources(path):
    """Return the sources of the file list that names path, the unit's own list first."""
    lists = []
    for root, _, names in os.walk("rtl"):
        lists += [os.path.join(root, name) for name in names if name.endswith(".f")]
    home = os.path.dirname(path)
    lists.sort(key=lambda name: (os.path.dirname(name) != home, name))
    for name in lists:
        with open(name) as handle:
            entries = [line.strip() for line in handle]
        sources = [entry for entry in entries if entry and not entry.startswith(("+", "-", "//"))]
        if path in sources:
            return sources
    return None


def module_name(path):
    with open(path) as handle:
        for line in handle:
            match = re.match(r"^\s*module\s+(\w+)", line)
            if match:
                return match.group(1)
    return None


def read_copy(sources, top, label):
    return [
        f"read_slang {' '.join(DEFINES + INCLUDES + sources)} --top {top}",
        f"prep -top {top}",
        "flatten",
        f"rename {top} {label}",
        f"design -stash {label}",
    ]


def miter_script(gold, gate, top, work):
    lines = read_copy(gold, top, "gold") + read_copy(gate, top, "gate")
    lines += [
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "memory_map",
        "opt_clean",
        "miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter",
        "hierarchy -top miter",
        # Start both copies from zero and turn undefined constants into zero in both. Reset is
        # asserted in the first step, so no start value reaches an output, and equal start
        # values let ABC merge the matching registers of the copies.
        "setundef -zero -init",
        f"tee -o {work}/unreset.txt select -list {UNRESET}",
        f"write_rtlil {work}/miter.il",
    ]
    return "\n".join(lines) + "\n"


def miter_ports(path):
    """Return (inputs, outputs) of the miter module as lists of (name, width)."""
    inputs, outputs = [], []
    inside = False
    with open(path) as handle:
        for line in handle:
            if line.startswith("module "):
                inside = line.split()[1] == "\\miter"
            match = re.match(r"^\s*wire (?:width (\d+) )?(input|output) \d+ \\(\S+)", line)
            if inside and match:
                port = (match.group(3), int(match.group(1) or 1))
                (inputs if match.group(2) == "input" else outputs).append(port)
    return inputs, outputs


def wrapper_text(inputs, outputs):
    """Return the top module and a map from each assertion line to the output it compares."""
    compared = [name[len("gold_"):] for name, _ in outputs if name.startswith("gold_")]
    widths = dict(outputs)
    lines = [f"module {WRAPPER} ("]
    lines += [f"    input wire [{width - 1}:0] {name}," for name, width in inputs[:-1]]
    name, width = inputs[-1]
    lines += [f"    input wire [{width - 1}:0] {name}", ");", ""]
    for port in compared:
        for side in ("gold", "gate"):
            lines.append(f"  wire [{widths[side + '_' + port] - 1}:0] {side}_{port};")
    lines += ["  wire trigger;", "", "  miter u_miter ("]
    connections = [f"      .{name}({name})," for name, _ in inputs]
    connections += [f"      .{side}_{port}({side}_{port})," for port in compared for side in ("gold", "gate")]
    connections.append("      .trigger(trigger)")
    lines += connections + ["  );", ""]

    # Reset both copies in the first step, then leave the reset free
    lines += [
        "  reg reset_done = 1'b0;",
        f"  always @(posedge in_{CLOCK}) reset_done <= 1'b1;",
        "",
        "  always @* begin",
        f"    if (!reset_done) assume (!in_{RESET});",
    ]
    checks = {}
    for port in compared:
        checks[len(lines) + 1] = port
        lines.append(f"    assert (gold_{port} == gate_{port});")
    lines += ["  end", "", "endmodule", ""]
    return "\n".join(lines), checks


def sby_text(engines, timeout, depth, work):
    return "\n".join([
        "[options]",
        "mode prove",
        f"depth {depth}",
        f"timeout {timeout}",
        "",
        "[engines]",
        *engines,
        "",
        "[script]",
        "read_rtlil miter.il",
        "read_verilog -formal -sv equiv_top.sv",
        f"prep -top {WRAPPER}",
        "",
        "[files]",
        os.path.join(work, "miter.il"),
        os.path.join(work, "equiv_top.sv"),
        "",
    ])


def vcd_steps(path):
    """Return the values of the top-scope signals of a VCD file at each solver step."""
    codes = {}
    current = {}
    steps = []
    depth = 0
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                depth += 1
            elif words[0] == "$upscope":
                depth -= 1
            elif words[0] == "$var" and depth <= 1:
                codes.setdefault(words[3], []).append(words[4])
            elif words[0].startswith("#"):
                continue
            elif words[0][0] in "bB" and len(words) == 2:
                for name in codes.get(words[1], []):
                    current[name] = words[0][1:]
                    if name == "smt_step":
                        steps.append(dict(current))
            elif words[0][0] in "01xz" and len(words) == 1:
                for name in codes.get(words[0][1:], []):
                    current[name] = words[0][0]
    # Each step's values are complete once the next step begins
    if steps:
        steps = [steps[index + 1] if index + 1 < len(steps) else dict(current)
                 for index in range(len(steps))]
    return steps


def as_hex(bits):
    if bits and set(bits) <= {"0", "1"}:
        return f"0x{int(bits, 2):x}"
    return bits


def explain_trace(log, work, checks):
    """Print the failing outputs and the steps of a counterexample."""
    lines_seen = sorted({int(match.group(1)) for match in re.finditer(r"equiv_top\.sv:(\d+)", log)})
    failing = [checks[line] for line in lines_seen if line in checks]
    traces = re.findall(r"counterexample trace[^:]*: (\S+\.vcd)", log)
    if not traces or not os.path.exists(traces[0]):
        say("no counterexample trace was written")
        return
    steps = vcd_steps(traces[0])
    say(f"counterexample trace {traces[0]}, {len(steps)} steps")
    reset = "".join(step.get(f"in_{RESET}", "?") for step in steps)
    say(f"{RESET} over the steps: {reset}")
    for index, step in enumerate(steps):
        differ = [port for port in checks.values() if step.get("gold_" + port) != step.get("gate_" + port)]
        if differ:
            for port in differ:
                say(f"step {index}: {port} is {as_hex(step.get('gold_' + port))} in the design "
                    f"and {as_hex(step.get('gate_' + port))} in the mutant")
            break
    if failing:
        say(f"failed comparison: {', '.join(failing)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row", type=int, help="row id of the mutant table")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--build", default="build/equiv")
    parser.add_argument("--engine", action="append", help="sby engine line, repeatable")
    parser.add_argument("--depth", type=int, default=40, help="k-induction and base case depth")
    parser.add_argument("--timeout", type=int, default=900, help="proof time limit in seconds")
    args = parser.parse_args()
    engines = args.engine or ENGINES

    # Read the row and find its module
    row = read_row(args.table, args.row)
    if row is None:
        say(f"FAIL row {args.row}: not in {args.table}")
        return 1
    sources = unit_sources(row["file"])
    top = module_name(row["file"])
    if sources is None or top is None:
        say(f"FAIL row {args.row}: no file list or module for {row['file']}")
        return 1
    say(f"row {args.row}: {row['file']}:{row['line']} in module {top}")
    say(f"  old: {row['old']}")
    say(f"  new: {row['new']}")

    # Apply the fault to a copy
    work = os.path.abspath(os.path.join(args.build, f"row_{args.row}"))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    copy = os.path.join(work, os.path.basename(row["file"]))
    error = apply_fault(row, row["file"], copy)
    if error:
        say(f"FAIL row {args.row}: {error}")
        return 1
    gate = [copy if source == row["file"] else source for source in sources]

    # Build the miter of both copies, assertions and cover points left out
    say(f"building the miter with yosys read_slang {' '.join(DEFINES)}")
    with open(os.path.join(work, "miter.ys"), "w") as handle:
        handle.write(miter_script(sources, gate, top, work))
    build = subprocess.run(["yosys", "-q", "-l", os.path.join(work, "miter.log"), "-s",
                            os.path.join(work, "miter.ys")], capture_output=True, text=True)
    if build.returncode != 0:
        output = (build.stdout + build.stderr).strip().splitlines()
        with open(os.path.join(work, "miter.log"), errors="replace") as handle:
            causes = [line.strip() for line in handle if re.search(r": error:", line)]
        say(f"FAIL row {args.row}: yosys stopped: {' | '.join((causes or output)[:3])} "
            f"(see {work}/miter.log)")
        return 1
    with open(os.path.join(work, "unreset.txt")) as handle:
        unreset = [line.strip() for line in handle if line.strip()]
    if unreset:
        # Each copy would start such a register from its own free value
        say(f"FAIL row {args.row}: {len(unreset)} flip-flops without reset, first {unreset[0]}")
        return 1
    inputs, outputs = miter_ports(os.path.join(work, "miter.il"))
    names = [name for name, _ in inputs]
    if f"in_{CLOCK}" not in names or f"in_{RESET}" not in names:
        say(f"FAIL row {args.row}: module {top} has no {CLOCK} or {RESET} port")
        return 1
    text, checks = wrapper_text(inputs, outputs)
    if not checks:
        say(f"FAIL row {args.row}: module {top} has no output to compare")
        return 1
    with open(os.path.join(work, "equiv_top.sv"), "w") as handle:
        handle.write(text)
    with open(os.path.join(work, "equiv.sby"), "w") as handle:
        handle.write(sby_text(engines, args.timeout, args.depth, work))
    say(f"{len(inputs)} inputs shared, {len(checks)} outputs compared in every step")

    # Prove
    say(f"proving with sby engines {', '.join(engines)}, time limit {args.timeout} s")
    begin = time.monotonic()
    env = dict(os.environ, TERM=os.environ.get("TERM", "xterm") or "xterm", TMPDIR="/tmp")
    if env["TERM"] == "dumb":
        env["TERM"] = "xterm"
    proof = subprocess.run(["sby", "-f", "-d", os.path.join(work, "sby"),
                            os.path.join(work, "equiv.sby")],
                           capture_output=True, text=True, env=env)
    seconds = time.monotonic() - begin
    log = proof.stdout + proof.stderr
    with open(os.path.join(work, "sby.log"), "w") as handle:
        handle.write(log)
    status_path = os.path.join(work, "sby", "status")
    status = "ERROR"
    if os.path.exists(status_path):
        with open(status_path) as handle:
            status = (handle.read().split() or ["ERROR"])[0]
    for line in log.splitlines():
        if re.search(r"summary|Property proved|Invariant|frames|Assert failed|failed assertion|"
                     r"ERROR|Error", line):
            print(f"  {line.strip()}", flush=True)

    if status == "PASS":
        say(f"PASS row {args.row}: proved equivalent ({seconds:.0f} s)")
        return 0
    if status == "FAIL":
        explain_trace(log, work, checks)
        say(f"FAIL row {args.row}: counterexample, the mutant changes an output ({seconds:.0f} s)")
        return 1
    say(f"FAIL row {args.row}: proof not decided, sby status {status} ({seconds:.0f} s, "
        f"see {work}/sby.log)")
    return 1


if __name__ == "__main__":
    sys.exit(main())
