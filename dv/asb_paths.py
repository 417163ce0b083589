# =============================================================================
# asb_paths.py : source and build folders for the testbenches
# =============================================================================
"""Folders of the RTL and of the simulator builds.

ASB_RTL_DIR points the testbenches at a copy of rtl/ (the fault-injection
runs use it), and ASB_BUILD_TAG keeps the builds of such a copy apart.
"""

import os
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def rtl_dir() -> Path:
    return Path(os.environ.get("ASB_RTL_DIR", ROOT / "rtl"))


def build_dir(name: str) -> Path:
    tag = os.environ.get("ASB_BUILD_TAG")
    base = ROOT / "build"
    return base / tag / name if tag else base / name
