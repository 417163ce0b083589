#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Draw one-line faults into the RTL and run each against its unit test.

draw: picks lines with shuf from the unit sources, half of them control
logic, and appends rows to the table. Rows already in the table stay.
run:  applies each active row to a copy of rtl/ and runs its test there.
A fault is killed when the test fails; a copy that does not build is no kill.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "status"]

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


def load_rows():
    if not TABLE.exists():
        return []
    text = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(text))


def draw(args):
    rows = load_rows()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates() if (c[2], str(c[3])) not in taken]
    control_total = sum(1 for row in rows if row["kind"] == "control")
    for unit in args.units:
        # keep the table half control logic
        control = 2 if 2 * control_total <= len(rows) else 1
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
            rows.append({"id": "M%02d" % (len(rows) + 1), "unit": unit_, "kind": kind_,
                         "file": file, "line": number, "old": text.strip(),
                         "new": mutated.strip(), "test": test, "status": "drawn"})
            control_total += kind_ == "control"
    save(rows)
    print("table has %d rows, %d in control logic" % (len(rows), control_total))


def run(args):
    rows = load_rows()
    killed = survived = 0
    for row in rows:
        if args.ids and row["id"] not in args.ids:
            continue
        if row["unit"] not in args.units:
            continue
        work = ROOT / "build" / "mutants" / row["id"]
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", work / "rtl")
        target = work / row["file"]
        lines = target.read_text().splitlines()
        index = int(row["line"]) - 1
        if lines[index].strip() != row["old"]:
            print("%s: line changed, row must leave the table" % row["id"])
            continue
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        target.write_text("\n".join(lines) + "\n")
        env = dict(os.environ, ASB_RTL_DIR=str(work / "rtl"), ASB_BUILD_TAG="mutant_" + row["id"])
        result = subprocess.run([sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
                                 row["test"]], cwd=ROOT, env=env, capture_output=True, text=True)
        log = work / "test.log"
        log.write_text(result.stdout + result.stderr)
        if result.returncode == 0:
            survived += 1
            print("%s %s: SURVIVED" % (row["id"], row["file"]))
        else:
            killed += 1
            print("%s %s: killed" % (row["id"], row["file"]))
    print("mutants: %d passed, %d failed" % (killed, survived))
    return 1 if survived else 0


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
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
