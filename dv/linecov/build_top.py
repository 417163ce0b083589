#!/usr/bin/env python3
# =============================================================================
# build_top.py : instrumented top-level build of each named variant
# =============================================================================

import os
import sys
import time
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "top", DV / "model", DV):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

os.environ["ASB_COVERAGE"] = "1"
import filelist  # noqa: E402
import test_top  # noqa: E402


def main(variants):
    unknown = [v for v in variants if v not in filelist.BUILDS]
    if not variants or unknown:
        print(f"usage: build_top.py VARIANT..., one of {', '.join(filelist.BUILDS)}", file=sys.stderr)
        return 2
    for variant in variants:
        start = time.time()
        _, build_dir = test_top.top_build(variant)
        print(f"{variant}: built in {build_dir} in {time.time() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
