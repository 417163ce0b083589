#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Draw one-line faults into the RTL and run each against the test that kills it.

draw: picks lines with shuf from a unit's sources, half of them control
logic, until the unit has --upto rows. Rows already in the table stay.
add:  appends a row for one named line, its fault taken from the operator list.
check: tells which rows no longer match their lines, and where the text went.
run:  applies each row to its own copy of rtl/ and runs the row's test there,
in parallel jobs, after checking that every row's old text is on its line.
A fault is killed when the test fails. A copy that does not build and a test
stopped by the wall clock are no kill, and a survivor fails the run unless a
miter proof shows it equivalent or its status is "waived: <reason>".

A row's test is a pytest node, optionally followed by "@" and the name of
one cocotb test of that node, which is then the only one run.
"""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "status"]
MAX_WAIVED = 2

# unit, its sources and the test that must catch a fault in them. asb_blk_mem
# has no testbench of its own: the syndrome unit test drives it through its
# arrival, readout and toggle ports.
UNITS = {
    "demap": (["rtl/asb_demap*.sv"], "dv/unit/demap"),
    "chase": (["rtl/asb_chase*.sv"], "dv/unit/chase/test_chase.py"),
    "frm_rx": (["rtl/asb_frm_rx*.sv"], "dv/unit/frm_rx"),
    "bch_pool": (["rtl/asb_bch_*.sv"], "dv/unit/bch_pool"),
    "syn": (["rtl/asb_syn*.sv"], "dv/unit/syn"),
    "blk_mem": (["rtl/asb_blk_mem*.sv"], "dv/unit/syn"),
    "flip": (["rtl/asb_flip*.sv"], "dv/unit/flip"),
    "flip_adm": (["rtl/asb_flip.sv", "rtl/asb_flip_adm*.sv"], "dv/unit/flip"),
    "flip_tog": (["rtl/asb_flip_tog_bank.sv"], "dv/unit/flip"),
    "flip_syn": (["rtl/asb_flip_syn_bank.sv"], "dv/unit/flip"),
    "flip_merge": (["rtl/asb_flip_merge.sv", "rtl/asb_flip_sel.sv", "rtl/asb_flip_form.sv"], "dv/unit/flip"),
    "sched": (["rtl/asb_sched*.sv"], "dv/unit/sched"),
    "egress": (["rtl/asb_egress*.sv"], "dv/unit/egress"),
    "csr": (["rtl/asb_csr*.sv", "rtl/lib/asb_csr_*.sv"], "dv/unit/csr"),
    "tx": (["rtl/asb_tx*.sv"], "dv/unit/tx"),
    "pas_match": (["rtl/pas/asb_pas_match.sv"], "dv/pas/unit/test_pas_match.py"),
    "pas_dematch": (["rtl/pas/asb_pas_dematch.sv"], "dv/pas/unit/test_pas_dematch.py"),
    "pas_tx_in": (["rtl/pas/asb_pas_tx_in.sv"], "dv/pas/top"),
    "pas_tx_out": (["rtl/pas/asb_pas_tx_out.sv"], "dv/pas/top"),
    "pas_rx_in": (["rtl/pas/asb_pas_rx_in.sv"], "dv/pas/top"),
    "pas_rx_out": (["rtl/pas/asb_pas_rx_out.sv"], "dv/pas/top"),
    "pas_csr": (["rtl/pas/asb_pas_csr.sv"], "dv/pas/top"),
}

# "flip" holds the rows drawn before the flip path was split into its four
# parts, and draws go to the parts
DRAW_UNITS = [unit for unit in UNITS if unit != "flip"]

# test files whose runners select and count their own cocotb tests, so a
# cocotb test filter would fail them
SELF_COUNTING = ("dv/unit/frm_rx/", "dv/unit/flip/")

# tests outside a unit's own folder that may kill its faults
TOP_TESTS = ("dv/top/", "dv/inv/", "dv/pas/top/")

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", ">="),
    (r"(?<![<>=!])>=", "<"),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\^", "|"),
    (r"(?<![&])&(?![&])", "|"),
    (r"~", ""),
    (r"!(?!=)", ""),
]

CONTROL = re.compile(r"^\s*(end else |else )?(if|case)\b|valid|ready|state|cnt|count|busy|pend|stall|evt|\ben\b|active|"
                     r"head|tail|full|empty|push|pop|sel|cut|abandon|live|lock|grant|req|ack|done|start|last")
SKIP = re.compile(r"^\s*(//|assert|cover|assume|\$|`|import|localparam|parameter|typedef|module|endmodule|input|output|for\b)")
# resets, lint sinks and assertion bodies are no product logic
NOT_LOGIC = re.compile(r"rst_n|unused|\|->|\|=>|\$stable|\$past|disable iff")

# declarations, with or without an initial value
DECL = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|genvar|byte|var|automatic|static|function|task|"
                  r"struct|enum|inout|[a-z_][a-z0-9_]*_[te])\b(?!\s*(<=|=|\(|'))")
# an assignment, maybe under a case label, and its right-hand side
ASSIGN = re.compile(r"^\s*(\w+\s*:\s*)?(begin\s+)?(?P<lhs>[^=?]+?)\s*<?=\s*(?P<rhs>[^;]+);\s*(end)?\s*$")
LITERAL = re.compile(r"\d*'[sS]?[bdhoBDHO][0-9a-fA-FxzXZ_]+|'[01xzXZ]|\b\d+\b")


def constant_line(code):
    """An assignment of a constant and nothing else, such as a reset value, a
    default or a table entry: signals are lower case, constants upper case."""
    match = ASSIGN.match(code)
    if not match or re.search(r"\b(if|case)\b", match.group("lhs")):
        return False
    return not re.search(r"\b[a-z_][a-z0-9_]*\b", LITERAL.sub(" ", match.group("rhs")))
ASSERTION = re.compile(r"\b(assert|assume|cover)\s+property\b|^\s*property\b|^\s*\w+\s*:\s*(assert|assume|cover)\b")


def code_lines(path):
    """Numbered lines of product logic: no comment, declaration, constant
    line, assertion or simulation-only block."""
    skip_depth = 0
    depth_stack = []
    in_assert = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text.split("//")[0]
        # simulation-only blocks hold the assertions and their helpers
        directive = re.match(r"^\s*`(ifndef|ifdef|else|elsif|endif)\b\s*(\w*)", code)
        if directive:
            word, name = directive.groups()
            if word in ("ifndef", "ifdef"):
                simulation = (word == "ifndef" and name == "SYNTHESIS") or (word == "ifdef" and name == "FORMAL")
                depth_stack.append(simulation)
                skip_depth += simulation
            elif word == "endif" and depth_stack:
                skip_depth -= depth_stack.pop()
            continue
        if skip_depth:
            continue
        if ASSERTION.search(code):
            in_assert = True
        if in_assert:
            if ";" in code:
                in_assert = False
            continue
        if not code.strip() or SKIP.match(code) or DECL.match(code) or constant_line(code):
            continue
        if NOT_LOGIC.search(code) or "=" not in code and not re.search(r"\bif\b", code):
            continue
        yield number, text


def unit_files(unit):
    files = []
    for pattern in UNITS[unit][0]:
        files += [str(path.relative_to(ROOT)) for path in sorted(ROOT.glob(pattern))]
    return files


def candidates(units=None):
    rows = []
    for unit in units or DRAW_UNITS:
        globs, test = UNITS[unit]
        for pattern in globs:
            for path in sorted(ROOT.glob(pattern)):
                for number, text in code_lines(path):
                    for old, new in OPERATORS:
                        if re.search(old, text.split("//")[0]):
                            kind = "control" if CONTROL.search(text) else "data"
                            rows.append((unit, kind, str(path.relative_to(ROOT)), number, text, old, new, test))
                            break
    return rows


def shuf(lines, count, seed):
    with tempfile.NamedTemporaryFile("w", delete=False) as source:
        source.write(("%d" % seed) * 4096)
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source.name],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    os.unlink(source.name)
    return [line for line in result.stdout.splitlines() if line]


def save(rows, table=TABLE):
    with Path(table).open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line faults applied to a copy of rtl/, never to the product.\n")
        writer = csv.DictWriter(handle, FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def load_rows(table=TABLE):
    if not table.exists():
        return []
    text = [line for line in table.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(text))


def next_id(rows):
    # ids are never reused, also after a row has left the table
    return "M%02d" % (max([int(row["id"][1:]) for row in rows] + [0]) + 1)


def make_row(rows, candidate):
    unit, kind, file, number, text, old, new, test = candidate
    mutated = re.sub(old, new, text.split("//")[0], count=1)
    return {"id": next_id(rows), "unit": unit, "kind": kind, "file": file, "line": number,
            "old": text.strip(), "new": mutated.strip(), "test": test, "status": "drawn"}


def draw(args):
    rows = load_rows()
    taken = {(row["file"], str(row["line"])) for row in rows}
    pool = [c for c in candidates(args.units) if (c[2], str(c[3])) not in taken]
    added = 0
    for unit in args.units:
        # rows already on the unit's files count, whatever unit they name
        files = set(unit_files(unit))
        have = [row for row in rows if row["file"] in files]
        need = max(0, args.upto - len(have))
        if not need:
            continue
        # keep the unit's rows half control logic
        have_control = sum(1 for row in have if row["kind"] == "control")
        control = max(0, min(need, (len(have) + need + 1) // 2 - have_control))
        plan = (("control", control), ("data", need - control))
        picked = []
        for kind, count in plan:
            keys = ["%s:%d" % (c[2], c[3]) for c in pool if c[0] == unit and c[1] == kind]
            picked += shuf(keys, count, args.seed)
        if len(picked) < need:
            keys = ["%s:%d" % (c[2], c[3]) for c in pool if c[0] == unit and
                    "%s:%d" % (c[2], c[3]) not in picked]
            picked += shuf(keys, need - len(picked), args.seed)
        for key in picked:
            rows.append(make_row(rows, next(c for c in pool if "%s:%d" % (c[2], c[3]) == key)))
            added += 1
    save(rows)
    control_total = sum(1 for row in rows if row["kind"] == "control")
    print("drew %d rows, table has %d rows, %d in control logic" % (added, len(rows), control_total))


def add(args):
    """One row for a named line, with the first operator of the list that
    applies to it, for a fault that a test was written against."""
    rows = load_rows()
    file, _, number = args.line.rpartition(":")
    if any(row["file"] == file and str(row["line"]) == number for row in rows):
        print("mutants: %s already has a row" % args.line)
        return 2
    found = [c for c in candidates([args.unit]) if c[2] == file and str(c[3]) == number]
    if not found:
        print("mutants: %s is no candidate line of unit %s" % (args.line, args.unit))
        return 2
    row = make_row(rows, found[0])
    if args.test:
        row["test"] = args.test
    rows.append(row)
    save(rows)
    print("%s %s: %s -> %s" % (row["id"], args.line, row["old"], row["new"]))
    return 0


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
def line_errors(row):
    """Reasons a row can't be applied as written, empty when it can."""
    path = ROOT / row["file"]
    if not path.is_file():
        return ["file is gone"]
    lines = path.read_text().splitlines()
    number = int(row["line"])
    errors = []
    if not 1 <= number <= len(lines):
        errors.append("line %d is past the end of the file" % number)
    elif lines[number - 1].strip() != row["old"]:
        errors.append("line %d reads %r" % (number, lines[number - 1].strip()))
    if row["new"] == row["old"]:
        errors.append("new text equals old text")
    return errors


def waiver(row):
    """The reason of a waived row, None for an active one."""
    status = row["status"].strip()
    if not status.startswith("waived"):
        return None
    return status[len("waived"):].lstrip(" :").strip()


def check_table(rows, selected):
    problems = []
    waived = [row for row in rows if waiver(row) is not None]
    if len(waived) > MAX_WAIVED:
        problems.append("%d rows are waived, at most %d may be" % (len(waived), MAX_WAIVED))
    for row in waived:
        if not waiver(row):
            problems.append("%s: waived without a reason" % row["id"])
    for row in selected:
        node, cocotb_test = split_test(row["test"])
        path = node.split("::")[0]
        own = UNITS[row["unit"]][1].split("::")[0]
        if not (path.startswith(own) or path.startswith(TOP_TESTS)):
            problems.append("%s: test %s is neither a test of unit %s nor a top-level test"
                            % (row["id"], row["test"], row["unit"]))
        if not (ROOT / path).exists():
            problems.append("%s: test file %s is missing" % (row["id"], path))
        for error in line_errors(row):
            problems.append("%s %s:%s: %s" % (row["id"], row["file"], row["line"], error))
    return problems


def check(args):
    """Say for each row of the given units whether its old text is still on
    its line, and where else the exact text now stands."""
    rows = [row for row in load_rows(Path(args.table)) if row["unit"] in args.units]
    moved = 0
    for row in rows:
        errors = line_errors(row)
        if not errors:
            continue
        moved += 1
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.is_file() else []
        found = [str(number) for number, text in enumerate(lines, 1) if text.strip() == row["old"]]
        where = "now on line %s" % ", ".join(found) if found else "text is gone"
        print("%s %s:%s: %s, %s" % (row["id"], row["file"], row["line"], "; ".join(errors), where))
    print("mutants: %d of %d rows match their lines" % (len(rows) - moved, len(rows)))
    return 1 if moved else 0


def split_test(test):
    """A row's test as (pytest node, cocotb test or None)."""
    node, _, cocotb_test = test.partition("@")
    return node, (cocotb_test or None)


def cocotb_results(log):
    """Verdicts of the cocotb tests in a run log, by test name."""
    results = {}
    log = re.sub(r"\x1b\[[0-9;]*m", "", log)
    for match in re.finditer(r"^\s*\*\*\s+(\S+)\s+(PASS|FAIL|SKIP|XFAIL)\s", log, re.M):
        results[match.group(1).split(".", 1)[-1]] = match.group(2)
    return results


def process_table():
    """Parent and start time of every process, by process id."""
    table = {}
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            stat = (entry / "stat").read_text()
        except OSError:
            continue
        # the command name may hold spaces, so fields are counted after it
        fields = stat.rpartition(")")[2].split()
        table[int(entry.name)] = (int(fields[1]), fields[19])
    return table


def process_tree(pid, table):
    """pid and every process below it, with their start times, whatever
    their process group."""
    children = {}
    for child, (parent, _) in table.items():
        children.setdefault(parent, []).append(child)
    tree = [pid]
    for current in tree:
        tree.extend(children.get(current, []))
    return {p: table[p][1] for p in tree if p in table}


def signal_tree(tree, sig):
    """Signal each process of tree and its group, unless its id has been
    taken by another process since the tree was read."""
    table = process_table()
    for pid, started in tree.items():
        if table.get(pid, (None, None))[1] != started:
            continue
        for kill in (os.killpg, os.kill):
            try:
                kill(pid, sig)
            except (ProcessLookupError, PermissionError):
                pass


def stop(process, grace=20):
    """Stop a run stopped by its time limit, with all that it started.

    The proof tool starts each engine in a process group of its own, so a
    signal to the run's group leaves the solvers running. The run is asked
    to stop first, which lets the proof tool end its engines, and whatever
    is left of the tree is then killed process by process and group by group.
    The tree is read again while the run stops, because a process whose
    parent has died is no longer found below it.
    """
    tree = process_tree(process.pid, process_table())
    signal_tree(tree, signal.SIGTERM)
    deadline = time.monotonic() + grace
    while process.poll() is None and time.monotonic() < deadline:
        table = process_table()
        for pid in list(tree):
            tree.update(process_tree(pid, table))
        time.sleep(0.5)
    for _ in range(3):
        table = process_table()
        for pid in list(tree):
            tree.update(process_tree(pid, table))
        signal_tree(tree, signal.SIGKILL)
        time.sleep(0.2)
    process.wait()


def run_test(test, names, env, work, timeout):
    """Run one test, return (verdict, seconds). Verdicts: pass, fail,
    build, timeout and error (pytest could not run the test). names are the
    cocotb tests of the node to run, None for all of them."""
    node, _ = split_test(test)
    failures = work / "failures.txt"
    failures.unlink(missing_ok=True)
    env = dict(env, ASB_FAILURE_LOG=str(failures))
    if names:
        env["COCOTB_TEST_FILTER"] = r"\.(%s)$" % "|".join(re.escape(name) for name in sorted(names))
    started = time.monotonic()
    log_path = work / "test.log"
    with open(log_path, "w") as log:
        process = subprocess.Popen([sys.executable, "-m", "pytest", "-x", "-q", "-s", "-p", "no:cacheprovider",
                                    node], cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            stop(process)
            return "timeout", time.monotonic() - started
    seconds = time.monotonic() - started
    # a named cocotb test decides only if it ran
    results = cocotb_results(log_path.read_text(errors="replace")) if names else {}
    if names and any(name not in results for name in names):
        return "error", seconds
    if code == 0:
        if names and any(results[name] != "PASS" for name in names):
            return "error", seconds
        return "pass", seconds
    # the first failure decides: a failed build is no kill, and a failure
    # outside the test body (collection, fixtures) is no verdict
    first = failures.read_text().split()[:2] if failures.exists() else []
    if code != 1 or len(first) < 2 or first[1] != "call":
        return "error", seconds
    if first[0] == "build":
        return "build", seconds
    if names and not any(results[name] == "FAIL" for name in names):
        return "error", seconds
    return "fail", seconds


def prepare(work):
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")


def run_baseline(index, node, names, timeout):
    """The node on the unchanged RTL, with every cocotb test that a row names."""
    work = ROOT / "build" / "mutants" / ("base_%02d" % index)
    prepare(work)
    env = dict(os.environ, ASB_RTL_DIR=str(work / "rtl"), ASB_BUILD_TAG="mutants/base_%02d" % index)
    return run_test(node, names, env, work, timeout)


def run_mutant(row, timeout):
    work = ROOT / "build" / "mutants" / row["id"]
    prepare(work)
    target = work / row["file"]
    lines = target.read_text().splitlines()
    index = int(row["line"]) - 1
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target.write_text("\n".join(lines) + "\n")
    env = dict(os.environ, ASB_RTL_DIR=str(work / "rtl"), ASB_BUILD_TAG="mutants/" + row["id"])
    node, name = split_test(row["test"])
    verdict, seconds = run_test(node, [name] if name else None, env, work, timeout)
    if verdict == "fail":
        # keep the log only, the builds of a killed fault are large
        for item in work.iterdir():
            if item.is_dir():
                shutil.rmtree(item, ignore_errors=True)
    return verdict, seconds


# -----------------------------------------------------------------------------
# Equivalence proofs
# -----------------------------------------------------------------------------
EQUIV_DIR = ROOT / "dv" / "mutants" / "equiv"


def proof_file(row):
    """The miter proof of a row whose status reads "equivalent: <file>, ...",
    None for any other row."""
    status = row["status"].strip()
    if not status.startswith("equivalent"):
        return None
    match = re.search(r"dv/mutants/equiv/\S+?\.sby", status)
    return ROOT / match.group(0) if match else EQUIV_DIR / "missing.sby"


def run_proof(row, timeout):
    """Prove the faulty copy equal to the product at the ports of a miter.
    The files named on the proof's "fault copy" line are taken from a copy of
    rtl/ with the fault applied, each module and package renamed with a
    _fault suffix. Verdicts: proved, cex (counterexample) and error."""
    sby = proof_file(row)
    work = ROOT / "build" / "mutants" / "equiv" / row["id"]
    started = time.monotonic()
    if not sby.is_file():
        return "error", 0.0
    shutil.rmtree(work, ignore_errors=True)
    (work / "fault").mkdir(parents=True)
    text = sby.read_text()
    copy_line = re.search(r"^# fault copy:(.*)$", text, re.M)
    names = copy_line.group(1).split() if copy_line else []
    stems = [Path(name).stem for name in names]
    pattern = re.compile(r"\b(%s)\b" % "|".join(map(re.escape, stems))) if stems else None
    for name in names:
        lines = (ROOT / "rtl" / name).read_text().splitlines()
        if "rtl/" + name == row["file"]:
            index = int(row["line"]) - 1
            indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
            lines[index] = indent + row["new"]
        renamed = [pattern.sub(r"\1_fault", line) for line in lines]
        (work / "fault" / (Path(name).stem + "_fault.sv")).write_text("\n".join(renamed) + "\n")
    if not any("rtl/" + name == row["file"] for name in names):
        return "error", 0.0
    job = work / (row["id"] + ".sby")
    job.write_text(text.replace("@ROOT@", str(ROOT)).replace("@FAULT@", str(work / "fault")))
    with open(work / "sby.log", "w") as log:
        process = subprocess.Popen(["sby", "-f", job.name], cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                   env=dict(os.environ, TMPDIR="/tmp"), start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            stop(process)
            return "error", time.monotonic() - started
    seconds = time.monotonic() - started
    status = (work / row["id"] / "status")
    verdict = status.read_text().split()[0] if status.is_file() else ""
    return {"PASS": "proved", "FAIL": "cex"}.get(verdict, "error"), seconds


# verdict of a fault: (word printed, counts as a kill)
OUTCOMES = {
    "fail": ("killed", True),
    "timeout": ("TIME-OUT, no kill", False),
    "pass": ("SURVIVED", False),
    "proved": ("survived, proved equivalent", True),
    "cex": ("NOT EQUIVALENT, the proof found a counterexample", False),
    "build": ("DOES NOT BUILD, no kill, row must leave the table", False),
    "error": ("NO VERDICT, the test or proof did not run to its end", False),
}


def run(args):
    sys.stdout.reconfigure(line_buffering=True)
    rows = load_rows(Path(args.table))
    unknown = sorted(set(args.units) - set(UNITS))
    if unknown:
        print("mutants: unknown units %s" % " ".join(unknown))
        return 2
    selected = [row for row in rows if row["unit"] in args.units and (not args.ids or row["id"] in args.ids)]
    if not selected:
        print("mutants: no rows selected")
        return 2
    problems = check_table(rows, selected)
    if problems:
        for problem in problems:
            print("mutants: table error: " + problem)
        print("mutants: table does not match the RTL, nothing was run")
        return 2

    # units start in the order they are given, so a slow one can be put first
    started = time.monotonic()
    units = [unit for unit in dict.fromkeys(args.units) if any(row["unit"] == unit for row in selected)]
    selected.sort(key=lambda row: units.index(row["unit"]))
    print("mutants: %d rows of %s, %d jobs" % (len(selected), " ".join(units), args.jobs))
    # every named test must pass on the unchanged RTL, or a kill means nothing;
    # a node runs once with all the cocotb tests that rows name in it
    nodes = {}
    for row in selected:
        if proof_file(row):
            continue
        node, name = split_test(row["test"])
        names = nodes.setdefault(node, set())
        if names is not None:
            nodes[node] = None if name is None else names | {name}
    with ThreadPoolExecutor(args.jobs) as pool:
        # the proofs are the longest jobs, so they start first
        jobs = {row["id"]: pool.submit(run_proof, row, args.timeout) for row in selected if proof_file(row)}
        baselines = {node: pool.submit(run_baseline, index, node, names, args.timeout)
                     for index, (node, names) in enumerate(nodes.items())}
        jobs.update({row["id"]: pool.submit(run_mutant, row, args.timeout)
                     for row in selected if not proof_file(row)})

        broken = set()
        for node in nodes:
            verdict, seconds = baselines[node].result()
            print("base %-60s %-7s %6.0f s" % (node, verdict, seconds))
            if verdict != "pass":
                broken.add(node)

        killed = []
        failed = []
        for row in selected:
            verdict, seconds = jobs[row["id"]].result()
            word, kill = OUTCOMES[verdict]
            if not proof_file(row) and split_test(row["test"])[0] in broken:
                word, kill = "NO VERDICT, the test fails without the fault", False
            elif verdict == "pass" and waiver(row):
                word, kill = "survived, waived: " + waiver(row), True
            print("%s %-10s %-32s %6.0f s  %s" % (row["id"], row["unit"], "%s:%s" % (row["file"], row["line"]),
                                                  seconds, word))
            (killed if kill else failed).append(row["id"])

    print("mutants: %.0f s wall time, logs in build/mutants" % (time.monotonic() - started))
    if failed:
        print("mutants: not killed: " + " ".join(failed))
    print("mutants: %d passed, %d failed" % (len(killed), len(failed)))
    return 1 if failed else 0


def narrow(args):
    """Name in each killed row the pytest node and the cocotb test that failed
    first in its last run, so that later runs start only that test. A row
    whose run left no such record keeps its test."""
    rows = load_rows(Path(args.table))
    changed = 0
    for row in rows:
        if args.ids and row["id"] not in args.ids:
            continue
        work = ROOT / "build" / "mutants" / row["id"]
        failures = work / "failures.txt"
        log = work / "test.log"
        if proof_file(row) or waiver(row) is not None or not failures.is_file() or not log.is_file():
            continue
        first = failures.read_text().split()
        if len(first) < 3 or first[:2] != ["test", "call"]:
            continue
        node = first[2]
        failed = [name for name, verdict in cocotb_results(log.read_text(errors="replace")).items()
                  if verdict == "FAIL"]
        # runners that count their own selection of cocotb tests keep the node
        own_selection = any(part in node for part in SELF_COUNTING)
        test = node + ("@" + failed[0] if failed and "/" not in failed[0] and not own_selection else "")
        if test != row["test"]:
            print("%s: %s -> %s" % (row["id"], row["test"], test))
            row["test"] = test
            changed += 1
    save(rows, args.table)
    print("mutants: %d rows narrowed" % changed)
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--upto", type=int, default=5, help="rows a unit must have")
    p_draw.add_argument("--seed", type=int, default=2026)
    p_draw.add_argument("--units", nargs="*", default=DRAW_UNITS, choices=DRAW_UNITS)
    p_add = sub.add_parser("add")
    p_add.add_argument("unit", choices=DRAW_UNITS)
    p_add.add_argument("line", help="FILE:LINE")
    p_add.add_argument("--test", help="the test that kills the fault, if not the unit's")
    p_run = sub.add_parser("run")
    p_run.add_argument("ids", nargs="*")
    p_run.add_argument("--units", nargs="*", default=list(UNITS))
    p_run.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    p_run.add_argument("--timeout", type=float, default=900, help="seconds for one test or proof")
    p_run.add_argument("--table", default=str(TABLE), help="another table, for trying the script")
    p_narrow = sub.add_parser("narrow")
    p_narrow.add_argument("ids", nargs="*")
    p_narrow.add_argument("--table", default=str(TABLE), help="another table, for trying the script")
    p_check = sub.add_parser("check")
    p_check.add_argument("--units", nargs="*", default=list(UNITS))
    p_check.add_argument("--table", default=str(TABLE), help="another table, for trying the script")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "add":
        return add(args)
    if args.command == "narrow":
        return narrow(args)
    if args.command == "check":
        return check(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
