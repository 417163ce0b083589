#!/usr/bin/env python3
# =============================================================================
# table.py : layout figures of every unit in one table
# =============================================================================

import re
import sys
from pathlib import Path

COLUMNS = [
    ("unit",        "unit"),
    ("size",        "size"),
    ("cells",       "cells"),
    ("area",        "area um2"),
    ("macros",      "macros"),
    ("WC setup",    "WC setup"),
    ("WC hold",     "WC hold"),
    ("BC setup",    "BC setup"),
    ("BC hold",     "BC hold"),
    ("drc",         "DRC"),
    ("open",        "open nets"),
    ("hold",        "hold bufs"),
    ("equiv",       "equivalence"),
    ("result",      "sign-off"),
]


def size_of(unit):
    source_list = Path("syn/pnr") / f"{unit}.f"
    if not source_list.exists():
        return "?"
    params = [line.strip()[2:] for line in source_list.read_text().splitlines()
              if line.strip().startswith("-G")]
    return " ".join(params) if params else "full"


def read_unit(folder, unit):
    row = {"unit": unit, "size": size_of(unit)}
    signoff = folder / unit / "signoff.txt"
    if not signoff.exists():
        row["result"] = "not run"
        return row

    for line in signoff.read_text().splitlines():
        slack = re.match(r"^(WC|BC)\s+(setup|hold)\s+(-?[0-9.]+)\s+(-?[0-9.]+)", line)
        if slack:
            row[f"{slack[1]} {slack[2]}"] = slack[3]
            continue
        fields = {
            "drc":    r"^router violations: (\S+)",
            "open":   r"^nets without a route: (\S+)",
            "cells":  r"^cells: (\d+)",
            "area":   r"^cell area: ([0-9.]+)",
            "macros": r"^macros: (\d+)",
            "hold":   r"^hold buffers: (\d+)",
            "result": r"^signoff: (\S+)",
        }
        for key, pattern in fields.items():
            found = re.match(pattern, line)
            if found:
                row[key] = found[1]

    row.setdefault("result", "incomplete")
    equiv = folder / unit / "equiv.txt"
    row["equiv"] = equiv.read_text().strip() if equiv.exists() else "not run"
    return row


def main():
    folder = Path(sys.argv[1])
    rows = [read_unit(folder, unit) for unit in sys.argv[2:]]
    widths = [max(len(title), *(len(row.get(key, "-")) for row in rows))
              for key, title in COLUMNS]

    print("  ".join(title.ljust(width) for (_, title), width in zip(COLUMNS, widths)))
    print("  ".join("-" * width for width in widths))
    for row in rows:
        print("  ".join(row.get(key, "-").ljust(width)
                        for (key, _), width in zip(COLUMNS, widths)))


if __name__ == "__main__":
    main()
