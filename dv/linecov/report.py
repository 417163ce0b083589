#!/usr/bin/env python3
# =============================================================================
# report.py : merge coverage, check lines, branches and cover points
# =============================================================================

import argparse
import fnmatch
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))
import asb_paths  # noqa: E402

# -----------------------------------------------------------------------------
# Units and their RTL files, relative to the RTL folder
# -----------------------------------------------------------------------------
UNIT_FILES = {
    "demap":    ["asb_demap*.sv"],
    "chase":    ["asb_chase*.sv"],
    "frm_rx":   ["asb_frm_rx*.sv"],
    "syn":      ["asb_syn*.sv", "asb_blk_mem*.sv"],
    "bch_pool": ["asb_bch*.sv"],
    "flip":     ["asb_flip*.sv"],
    "sched":    ["asb_sched*.sv"],
    "egress":   ["asb_egress*.sv"],
    "tx":       ["asb_tx*.sv"],
    "csr":      ["asb_csr*.sv", "lib/asb_csr_*.sv"],
    "top":      ["asb_top.sv"],
}
SHARED = "shared"
MODELS = "sim/*"

BRANCH_ARMS = {"if", "else", "elsif", "case"}
SUMMARY_KINDS = ("line", "branch", "user")


class CoverageError(Exception):
    pass


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
HIER_COPY = re.compile(rb"\x01f\x02V\w+/([^\x01/]+\.sv)")


def parse_dat(path):
    """Points of one coverage file as (keys, count) pairs."""
    lines = path.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-"):
        raise CoverageError(f"{path.name}: no coverage header")
    points = []
    for number, text in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise CoverageError(f"{path.name}:{number}: unparsed line: {text[:80]!r}")
        if "\x01" not in match.group(1):
            # merged files name each run by its build command
            continue
        keys = {}
        for field in match.group(1).split("\x01"):
            if not field:
                continue
            key, sep, value = field.partition("\x02")
            if not sep:
                raise CoverageError(f"{path.name}:{number}: unparsed field {field!r}")
            keys[key] = value
        for key in ("f", "l", "t", "o"):
            if key not in keys:
                raise CoverageError(f"{path.name}:{number}: point without '{key}'")
        points.append((keys, int(match.group(2))))
    return points


def span(keys):
    """Source lines a point stands for: its own line and its S list."""
    lines = [int(keys["l"])]
    text = keys.get("S", "")
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def kind(keys):
    """'branch', 'line' or 'user' for one point."""
    type_, comment = keys["t"], keys["o"]
    if type_ == "branch" or (type_ == "line" and comment in BRANCH_ARMS):
        return "branch"
    if type_ == "line" and comment.endswith("block"):
        return "line"
    if type_ == "user":
        return "user"
    raise CoverageError(f"point of unknown kind: t={type_} o={comment}")


def parse_tool_summary(text):
    """verilator_coverage's own summary: kind -> (hit, total)."""
    summary = {}
    for name, hit, total in re.findall(r"^\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", text, re.M):
        summary[name] = (int(hit), int(total))
    # the user line is left out when there is no user point
    summary.setdefault("user", (0, 0))
    missing = [name for name in SUMMARY_KINDS if name not in summary]
    if missing:
        raise CoverageError(f"verilator_coverage summary lacks {', '.join(missing)}")
    return summary


def parse_info(path):
    """Lines and their counts per source file of an lcov file."""
    files = {}
    current = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            current = files.setdefault(text[3:], {})
        elif text.startswith("DA:"):
            if current is None:
                raise CoverageError(f"{path.name}: DA before SF")
            line, count = text[3:].split(",")[:2]
            current[int(line)] = int(count)
    if not files:
        raise CoverageError(f"{path.name}: no source file records")
    return files


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def region_lines(source, directive):
    """Lines inside every `ifndef/`ifdef NAME region of a source file."""
    lines = set()
    depth = 0
    start = None
    words = directive.split()
    for number, text in enumerate(source.read_text().splitlines(), start=1):
        tokens = text.split()
        if not tokens:
            continue
        if start is None:
            if tokens[:2] == words:
                start, depth = number, 1
            continue
        if tokens[0] in ("`ifdef", "`ifndef"):
            depth += 1
        elif tokens[0] == "`endif":
            depth -= 1
        elif tokens[0] == "`else" and depth == 1:
            lines.update(range(start, number + 1))
            start, depth = None, 0
            continue
        if depth == 0:
            lines.update(range(start, number + 1))
            start = None
    if start is not None:
        raise CoverageError(f"{source.name}: {directive} at line {start} has no `endif")
    return lines


def function_lines(source, name):
    """Lines of the function of that name, through its endfunction."""
    text = source.read_text().splitlines()
    head = re.compile(rf"^\s*function\b.*\b{re.escape(name)}\s*\(")
    for first, line in enumerate(text, start=1):
        if head.search(line):
            for last in range(first, len(text) + 1):
                if re.match(r"\s*endfunction\b", text[last - 1]):
                    return set(range(first, last + 1))
    raise CoverageError(f"{source.name}: no function {name}")


class Exclusion:
    def __init__(self, number, pattern, scope, reason):
        self.number = number
        self.pattern = pattern
        self.scope = scope
        self.reason = reason
        self.used = 0
        self.matched_file = False

    def lines(self, rel, source):
        """Excluded lines of one RTL file, or an empty set."""
        if not fnmatch.fnmatch(rel, self.pattern):
            return set()
        self.matched_file = True
        if self.scope.startswith("`"):
            return region_lines(source, self.scope)
        if self.scope.startswith("function "):
            return function_lines(source, self.scope.split()[1])
        match = re.fullmatch(r'(\d+)(?:-(\d+))?\s+"(.+)"', self.scope)
        first, last = int(match.group(1)), int(match.group(2) or match.group(1))
        text = source.read_text().splitlines()
        if first > len(text) or match.group(3) not in text[first - 1]:
            raise CoverageError(f"exclusions line {self.number}: {rel}:{first} no longer reads "
                                f"{match.group(3)!r}")
        return set(range(first, last + 1))


def read_exclusions(path):
    entries = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        if len(fields) != 3 or not all(fields):
            raise CoverageError(f"{path.name}:{number}: expected 'file | lines | reason'")
        pattern, scope, reason = fields
        numeric = re.fullmatch(r'\d+(?:-\d+)?\s+".+"', scope)
        region = re.fullmatch(r"`ifn?def \w+|function \w+", scope)
        if not (numeric or region):
            raise CoverageError(f"{path.name}:{number}: unreadable line range {scope!r}")
        if len(reason.split()) < 3:
            raise CoverageError(f"{path.name}:{number}: the reason is missing")
        entries.append(Exclusion(number, pattern, scope, reason))
    return entries


# -----------------------------------------------------------------------------
# Cover points of the test plan
# -----------------------------------------------------------------------------
def testplan_points(path):
    """Names in the first column of the cover point table of section 5."""
    lines = path.read_text().splitlines()
    start = next((i for i, t in enumerate(lines) if re.fullmatch(r"5\s+Cover points", t.strip())), None)
    if start is None:
        raise CoverageError(f"{path.name}: no section '5 Cover points'")
    rules = [i for i in range(start, len(lines)) if re.fullmatch(r"\s*=+(\s+=+)+\s*", lines[i])][:3]
    if len(rules) < 3:
        raise CoverageError(f"{path.name}: no cover point table in section 5")
    rule = lines[rules[0]]
    first, width = rule.index("="), len(rule.split()[0])
    names = [t[first:first + width].strip().strip("`") for t in lines[rules[1] + 1:rules[2]]]
    names = [n for n in names if n]
    if not names:
        raise CoverageError(f"{path.name}: the cover point table of section 5 is empty")
    return names


def cover_label(name):
    """Label of the cover property that counts a test plan point."""
    return "c_" + re.sub(r"\W+", "_", name).strip("_").lower()


# -----------------------------------------------------------------------------
# Figures per file
# -----------------------------------------------------------------------------
class FileCoverage:
    def __init__(self):
        self.points = defaultdict(int)       # (line, column, kind, comment) -> count
        self.line_counts = {}                # source line -> count
        self.all_counts = {}                 # the same over every point, as lcov has it

    def add(self, keys, count, what):
        point = (int(keys["l"]), keys.get("n", ""), what, keys["o"])
        self.points[point] += count
        for line in span(keys):
            self.all_counts[line] = max(self.all_counts.get(line, 0), count)
            if what != "user":
                self.line_counts[line] = max(self.line_counts.get(line, 0), count)

    def merge(self, other):
        for point, count in other.points.items():
            self.points[point] += count
        for line, count in other.line_counts.items():
            self.line_counts[line] = max(self.line_counts.get(line, 0), count)

    def figures(self, excluded):
        lines = [c for line, c in self.line_counts.items() if line not in excluded]
        figures = {"line": (sum(1 for c in lines if c), len(lines))}
        for what in ("branch", "user"):
            counts = [c for (line, _, k, _), c in self.points.items()
                      if k == what and (what == "user" or line not in excluded)]
            figures[what] = (sum(1 for c in counts if c), len(counts))
        return figures

    def gaps(self, excluded):
        """Uncovered line ranges and missed branch arms."""
        missed = sorted(line for line, c in self.line_counts.items() if not c and line not in excluded)
        ranges = []
        for line in missed:
            if ranges and line == ranges[-1][1] + 1:
                ranges[-1][1] = line
            else:
                ranges.append([line, line])
        arms = sorted((line, comment) for (line, _, k, comment), c in self.points.items()
                      if k == "branch" and not c and line not in excluded)
        return ranges, arms


def classify(path, rtl):
    """('rtl', relative name), ('model', name) or ('bench', name)."""
    resolved = Path(path).resolve()
    try:
        rel = resolved.relative_to(rtl.resolve()).as_posix()
    except ValueError:
        try:
            return "bench", resolved.relative_to(DV).as_posix()
        except ValueError:
            raise CoverageError(f"coverage of a file outside the RTL and the testbenches: {path}")
    return ("model" if fnmatch.fnmatch(rel, MODELS) else "rtl"), rel


def unit_of(rel):
    for unit, patterns in UNIT_FILES.items():
        if any(fnmatch.fnmatch(rel, p) for p in patterns):
            return unit
    return SHARED


def alone_cell(alone, unit):
    """Line and branch percentages of one unit, or of all, from the unit runs alone."""
    if unit == "total":
        figures = {k: [sum(r[k][0] for r in alone.values()), sum(r[k][1] for r in alone.values())]
                   for k in ("line", "branch")}
    elif unit in alone:
        figures = alone[unit]
    else:
        return f"{'-':>9}    {'-':>8}"
    return f"{percent(*figures['line']):8.1f}%   {percent(*figures['branch']):8.1f}%"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(hit, total):
    if not total:
        return f"{'-':>15} {'':>7}"
    return f"{hit:>7} / {total:<5} {percent(hit, total):6.1f}%"


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def run_tool(args, log):
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise CoverageError("verilator_coverage not found")
    result = subprocess.run([tool] + args, capture_output=True, text=True, timeout=600)
    log.write(result.stdout + result.stderr)
    if result.returncode:
        raise CoverageError(f"verilator_coverage {args[0]} failed:\n{result.stderr.strip()}")
    return result.stdout


def measure(runs, build, rtl, exclusions_file, units):
    """Merged figures of a set of coverage files, written below build."""
    build.mkdir(parents=True, exist_ok=True)

    # a hierarchical block names its source by the copy in its own build
    # folder (Vasb_bch_lane/asb_bch_lane.sv), so such names are mapped back
    normal = build / "normalized"
    shutil.rmtree(normal, ignore_errors=True)
    normal.mkdir(parents=True)
    fixed = []
    for k, path in enumerate(runs):
        data = HIER_COPY.sub(lambda m: b"\x01f\x02" + str(rtl / m.group(1).decode()).encode(),
                             path.read_bytes())
        fixed.append(normal / f"{k:03d}_{path.name}")
        fixed[-1].write_bytes(data)
    runs = fixed

    # merge, lcov and annotation
    merged = build / "merged.dat"
    info = build / "coverage.info"
    annotated = build / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    for stale in (merged, info):
        stale.unlink(missing_ok=True)
    with open(build / "verilator_coverage.log", "w") as log:
        run_tool(["--write", str(merged)] + [str(p) for p in runs], log)
        text = run_tool(["--annotate", str(annotated), "--annotate-all", str(merged)], log)
        run_tool(["--write-info", str(info), str(merged)], log)
    tool_summary = parse_tool_summary(text)

    # points per file
    files = {}
    counted = {name: [0, 0] for name in SUMMARY_KINDS}
    labels = defaultdict(int)
    for keys, count in parse_dat(merged):
        what = kind(keys)
        if what == "user":
            labels[keys["o"]] += count
        tool_kind = "line" if keys["t"] == "line" else keys["t"]
        counted[tool_kind][0] += bool(count)
        counted[tool_kind][1] += 1
        files.setdefault(keys["f"], FileCoverage()).add(keys, count, what)
    for name in SUMMARY_KINDS:
        if tuple(counted[name]) != tool_summary[name]:
            raise CoverageError(f"{name} points: {tuple(counted[name])} read, "
                                f"{tool_summary[name]} in the verilator_coverage summary")

    # cross-check against lcov and the annotation
    lcov = parse_info(info)
    for name, data in files.items():
        if lcov.get(name) != data.all_counts:
            raise CoverageError(f"lcov lines of {name} differ from the merged points")
        if not (annotated / Path(name).name).is_file():
            raise CoverageError(f"no annotated source for {name}")

    # RTL files, one entry each however the runs named them
    sources = {}
    for name in sorted(files):
        where, rel = classify(name, rtl)
        if where != "rtl":
            continue
        if rel in sources:
            sources[rel][1].merge(files[name])
        else:
            sources[rel] = (Path(name), files[name])

    # exclusions
    exclusions = read_exclusions(exclusions_file)
    rows = defaultdict(lambda: {k: [0, 0] for k in SUMMARY_KINDS})
    details = []
    for rel, (source, data) in sources.items():
        excluded = set()
        for entry in exclusions:
            lines = entry.lines(rel, source)
            entry.used += sum(1 for p in data.points if p[0] in lines and p[2] != "user")
            excluded |= lines
        figures = data.figures(excluded)
        unit = unit_of(rel)
        for what, (hit, total) in figures.items():
            rows[unit][what][0] += hit
            rows[unit][what][1] += total
        details.append((unit, rel, figures, *data.gaps(excluded)))
    for entry in exclusions:
        if entry.matched_file and not entry.used and not entry.scope.startswith("`"):
            raise CoverageError(f"exclusions line {entry.number} ({entry.pattern} {entry.scope}) "
                                f"removes no coverage point")
    for unit in units:
        if unit not in rows or not rows[unit]["line"][1]:
            raise CoverageError(f"no RTL coverage points for unit {unit}")

    return rows, details, labels, exclusions


def report(opts):
    build = opts.build
    rtl = asb_paths.rtl_dir()
    units = opts.units.split()
    unknown = [u for u in units if u not in UNIT_FILES]
    if unknown:
        raise CoverageError(f"no RTL files are known for {', '.join(unknown)}")

    # coverage files of every run of the units named, and of the top-level
    # runs of the builds named only, so that older runs of another build are
    # not merged in
    found = {}
    for unit in units:
        found[unit] = sorted((build / unit).glob("**/coverage*.dat"))
        if unit == "top" and opts.tops:
            found[unit] = []
            for variant in opts.tops.split():
                runs = sorted((build / unit / "runs" / variant).glob("**/coverage*.dat"))
                if not runs:
                    raise CoverageError(f"no coverage file of a top-level run of the {variant} build")
                found[unit] += runs
        if not found[unit]:
            raise CoverageError(f"no coverage file for unit {unit}")
    runs = [path for unit in units for path in found[unit]]
    for path in runs:
        if not parse_dat(path):
            raise CoverageError(f"{path}: no coverage points")
    rows, details, labels, exclusions = measure(runs, build, rtl, opts.exclusions, units)

    # the unit testbenches alone, shown beside the merged figures
    alone = None
    if "top" in units:
        unit_runs = [path for unit in units if unit != "top" for path in found[unit]]
        alone, _, _, _ = measure(unit_runs, build / "units_alone", rtl, opts.exclusions,
                                 [u for u in units if u != "top"])

    # table
    order = [u for u in UNIT_FILES if u in rows] + ([SHARED] if SHARED in rows else [])
    total = {k: [sum(rows[u][k][0] for u in order), sum(rows[u][k][1] for u in order)]
             for k in SUMMARY_KINDS}
    out = []
    rule = "-" * (84 + (24 if alone else 0))
    extra = f"   {'unit runs alone':>21}" if alone else ""
    out.append(f"{'unit':<10} {'lines':>15} {'':>7}   {'branches':>15} {'':>7}   "
               f"{'cover points':>15} {'':>7}{extra}".rstrip())
    out.append(rule)
    for unit in order + ["total"]:
        figures = total if unit == "total" else rows[unit]
        if unit == "total":
            out.append(rule)
        extra = f"   {alone_cell(alone, unit)}" if alone else ""
        out.append(f"{unit:<10} {cell(*figures['line'])}   {cell(*figures['branch'])}   "
                   f"{cell(*figures['user'])}{extra}".rstrip())
    out.append("")
    out.append(f"Target {opts.min:g}% of lines and of branches, RTL only. Coverage files merged: "
               f"{len(runs)}. Points excluded: {sum(e.used for e in exclusions)}.")

    # gaps per file
    out.append("")
    out.append("Uncovered lines and branch arms per file")
    for unit, rel, figures, ranges, arms in sorted(details):
        if not ranges and not arms:
            continue
        out.append("")
        out.append(f"{rel} ({unit}): lines {figures['line'][0]}/{figures['line'][1]}, "
                   f"branches {figures['branch'][0]}/{figures['branch'][1]}")
        if ranges:
            out.append("  lines  " + ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in ranges))
        if arms:
            out.append("  arms   " + ", ".join(f"{line} {comment}" for line, comment in arms))
    # test plan cover points, counted in cycles by their cover properties
    head = len(order) + 6
    points = []
    if opts.testplan:
        for name in testplan_points(opts.testplan):
            label = cover_label(name)
            if label not in labels:
                raise CoverageError(f"cover point {name}: no cover property {label} in the data")
            points.append((name, label, labels[label]))
        table = ["", "Cover points of the test plan (cycles in which each was hit)",
                 f"{'cover point':<22} {'property':<22} {'count':>10}", "-" * 56]
        table += [f"{name:<22} {label:<22} {count:>10}" for name, label, count in points]
        out[head:head] = table
        head += len(table)
    text = "\n".join(out) + "\n"
    (build / "summary.txt").write_text(text)
    print("\n".join(out[:head]))
    print(f"details in {build / 'summary.txt'}, annotated sources in {build / 'annotated'}")

    failed = [f"{unit} {what}" for unit in order + ["total"] for what in ("line", "branch")
              if (total if unit == "total" else rows[unit])[what][1]
              and percent(*(total if unit == "total" else rows[unit])[what]) < opts.min]
    failed += [f"total {what} (no points)" for what in ("line", "branch") if not total[what][1]]
    if opts.point_rule:
        failed += [f"cover point {name} (never hit)" for name, _, count in points if not count]
    if failed:
        raise CoverageError(f"below the target of {opts.min:g}%: {', '.join(failed)}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True, help="units that must have coverage data")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--build", type=Path, default=asb_paths.ROOT / "build" / "coverage")
    parser.add_argument("--testplan", type=Path, help="test plan whose section 5 lists the cover points")
    parser.add_argument("--tops", help="builds whose top-level runs are merged, all found by default")
    parser.add_argument("--no-point-rule", dest="point_rule", action="store_false",
                        help="list the cover points without failing on one never hit")
    parser.add_argument("--exclusions", type=Path, default=Path(__file__).with_name("exclusions.txt"))
    opts = parser.parse_args()
    try:
        report(opts)
    except (CoverageError, OSError, ValueError, subprocess.TimeoutExpired) as error:
        print(f"coverage: FAIL: {error}", file=sys.stderr)
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
