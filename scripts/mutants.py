#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Draw one-line faults into the RTL and run each against its unit test.

draw: picks lines with shuf from the unit sources, half of them control
logic, and appends rows to the table. Rows already in the table stay.
check: tells which rows no longer match their lines, and where the text went.
run:  applies each row to its own copy of rtl/ and runs the row's test there,
in parallel jobs, after checking that every row's old text is on its line.
A fault is killed when the test fails. A copy that does not build is no kill,
and a survivor fails the run unless its status is "waived: <reason>".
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

# unit, its sources and the test that must catch a fault in them
UNITS = {
    "demap": (["rtl/asb_demap*.sv"], "dv/unit/demap"),
    "chase": (["rtl/asb_chase*.sv"], "dv/unit/chase/test_chase.py"),
    "frm_rx": (["rtl/asb_frm_rx*.sv"], "dv/unit/frm_rx"),
    "bch_pool": (["rtl/asb_bch_*.sv"], "dv/unit/bch_pool"),
    "syn": (["rtl/asb_syn*.sv", "rtl/asb_blk_mem*.sv"], "dv/unit/syn"),
    "flip": (["rtl/asb_flip*.sv"], "dv/unit/flip"),
    "sched": (["rtl/asb_sched*.sv"], "dv/unit/sched"),
    "egress": (["rtl/asb_egress*.sv"], "dv/unit/egress"),
    "csr": (["rtl/asb_csr*.sv"], "dv/unit/csr"),
    "tx": (["rtl/asb_tx*.sv"], "dv/unit/tx"),
}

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


def candidates():
    rows = []
    for unit, (globs, test) in UNITS.items():
        for pattern in globs:
            for path in sorted(ROOT.glob(pattern)):
                in_assert = False
                for number, text in enumerate(path.read_text().splitlines(), 1):
                    if re.search(r"\bassert property|\bproperty\b", text):
                        in_assert = True
                    if in_assert:
                        if ";" in text:
                            in_assert = False
                        continue
                    if SKIP.match(text) or NOT_LOGIC.search(text) or "<=" not in text and "=" not in text and "if" not in text:
                        continue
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


def save(rows):
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line faults applied to a copy of rtl/, never to the product.\n")
        writer = csv.DictWriter(handle, FIELDS)
        writer.writeheader()
        writer.writerows(rows)


def load_rows(table=TABLE):
    if not table.exists():
        return []
    text = [line for line in table.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(text))


def draw(args):
    rows = load_rows()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates() if (c[2], str(c[3])) not in taken]
    control_total = sum(1 for row in rows if row["kind"] == "control")
    for unit in args.units:
        # keep the table half control logic
        target = (len(rows) + args.per_unit + 1) // 2
        control = max(0, min(args.per_unit, target - control_total))
        plan = (("control", control), ("data", args.per_unit - control))
        picked = []
        for kind, count in plan:
            keys = ["%s:%d" % (c[2], c[3]) for c in pool if c[0] == unit and c[1] == kind]
            picked += shuf(keys, count, args.seed)
        if len(picked) < args.per_unit:
            keys = ["%s:%d" % (c[2], c[3]) for c in pool if c[0] == unit and
                    "%s:%d" % (c[2], c[3]) not in picked]
            picked += shuf(keys, args.per_unit - len(picked), args.seed)
        for key in picked:
            unit_, kind_, file, number, text, old, new, test = next(
                c for c in pool if "%s:%d" % (c[2], c[3]) == key)
            mutated = re.sub(old, new, text.split("//")[0], count=1)
            # ids are never reused, also after a row has left the table
            next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
            rows.append({"id": "M%02d" % next_id, "unit": unit_, "kind": kind_,
                         "file": file, "line": number, "old": text.strip(),
                         "new": mutated.strip(), "test": test, "status": "drawn"})
            control_total += kind_ == "control"
    save(rows)
    print("table has %d rows, %d in control logic" % (len(rows), control_total))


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
        if row["test"] != UNITS[row["unit"]][1]:
            problems.append("%s: test %s is not the test of unit %s" % (row["id"], row["test"], row["unit"]))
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


def run_test(test, env, work, timeout):
    """Run one unit test, return (verdict, seconds). Verdicts: pass, fail,
    build, timeout and error (pytest could not run the test)."""
    failures = work / "failures.txt"
    failures.unlink(missing_ok=True)
    env = dict(env, ASB_FAILURE_LOG=str(failures))
    started = time.monotonic()
    with open(work / "test.log", "w") as log:
        process = subprocess.Popen([sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
                                    test], cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", time.monotonic() - started
    seconds = time.monotonic() - started
    if code == 0:
        return "pass", seconds
    # the first failure decides: a failed build is no kill, and a failure
    # outside the test body (collection, fixtures) is no verdict
    first = failures.read_text().split()[:2] if failures.exists() else []
    if code != 1 or len(first) < 2 or first[1] != "call":
        return "error", seconds
    return ("build" if first[0] == "build" else "fail"), seconds


def prepare(work):
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")


def run_baseline(unit, timeout):
    work = ROOT / "build" / "mutants" / ("base_" + unit)
    prepare(work)
    env = dict(os.environ, ASB_RTL_DIR=str(work / "rtl"), ASB_BUILD_TAG="mutants/base_" + unit)
    return run_test(UNITS[unit][1], env, work, timeout)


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
    verdict, seconds = run_test(row["test"], env, work, timeout)
    if verdict == "fail":
        # keep the log only, the builds of a killed fault are large
        for item in work.iterdir():
            if item.is_dir():
                shutil.rmtree(item, ignore_errors=True)
    return verdict, seconds


# verdict of a fault: (word printed, counts as a kill)
OUTCOMES = {
    "fail": ("killed", True),
    "timeout": ("killed by time-out", True),
    "pass": ("SURVIVED", False),
    "build": ("DOES NOT BUILD, no kill, row must leave the table", False),
    "error": ("NO VERDICT, the test did not run", False),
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
    with ThreadPoolExecutor(args.jobs) as pool:
        # every unit test must pass on the unchanged RTL, or a kill means nothing
        baselines = {unit: pool.submit(run_baseline, unit, args.timeout) for unit in units}
        jobs = {row["id"]: pool.submit(run_mutant, row, args.timeout) for row in selected}

        broken = set()
        for unit in units:
            verdict, seconds = baselines[unit].result()
            print("base %-9s %-7s %6.0f s" % (unit, verdict, seconds))
            if verdict != "pass":
                broken.add(unit)

        killed = []
        failed = []
        for row in selected:
            verdict, seconds = jobs[row["id"]].result()
            word, kill = OUTCOMES[verdict]
            if row["unit"] in broken:
                word, kill = "NO VERDICT, unit test fails without the fault", False
            elif verdict == "pass" and waiver(row):
                word, kill = "survived, waived: " + waiver(row), True
            print("%s %-9s %-28s %6.0f s  %s" % (row["id"], row["unit"], "%s:%s" % (row["file"], row["line"]),
                                                 seconds, word))
            (killed if kill else failed).append(row["id"])

    print("mutants: %.0f s wall time, logs in build/mutants" % (time.monotonic() - started))
    if failed:
        print("mutants: not killed: " + " ".join(failed))
    print("mutants: %d passed, %d failed" % (len(killed), len(failed)))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--per-unit", type=int, default=3)
    p_draw.add_argument("--seed", type=int, default=2026)
    p_draw.add_argument("--units", nargs="*", default=list(UNITS))
    p_run = sub.add_parser("run")
    p_run.add_argument("ids", nargs="*")
    p_run.add_argument("--units", nargs="*", default=list(UNITS))
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    p_run.add_argument("--timeout", type=float, default=1800, help="seconds for one test run")
    p_run.add_argument("--table", default=str(TABLE), help="another table, for trying the script")
    p_check = sub.add_parser("check")
    p_check.add_argument("--units", nargs="*", default=list(UNITS))
    p_check.add_argument("--table", default=str(TABLE), help="another table, for trying the script")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "check":
        return check(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
