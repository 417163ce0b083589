# =============================================================================
# asb_paths.py : source and build folders, build locks and results
# =============================================================================
"""Folders of the RTL and of the simulator builds.

ASB_RTL_DIR points the testbenches at a copy of rtl/ (the fault-injection
runs use it), and ASB_BUILD_TAG keeps the builds of such a copy apart.
ASB_COVERAGE=1 asks for an instrumented build.
"""

import fcntl
import hashlib
import os
import xml.etree.ElementTree as ET
from contextlib import contextmanager
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SVA_DIR = ROOT / "dv" / "sva"


def rtl_dir() -> Path:
    return Path(os.environ.get("ASB_RTL_DIR", ROOT / "rtl"))


def build_dir(name: str) -> Path:
    tag = os.environ.get("ASB_BUILD_TAG")
    base = ROOT / "build"
    return base / tag / name if tag else base / name


def bind_sources(*modules) -> list:
    """Checker files of dv/sva bound into the named RTL modules, or every one."""
    if not modules:
        return sorted(SVA_DIR.glob("*_sva.sv"))
    files = [SVA_DIR / f"{m}_sva.sv" for m in modules]
    missing = [str(f) for f in files if not f.is_file()]
    if missing:
        raise FileNotFoundError(f"no checker file {', '.join(missing)}")
    return files


def coverage_args() -> list:
    return ["--coverage-line", "--coverage-user"] if os.environ.get("ASB_COVERAGE") == "1" else []


# -----------------------------------------------------------------------------
# Build locks
# -----------------------------------------------------------------------------
# Tests that share a build folder hold its lock from the build to the end of
# the run, so that parallel workers never rebuild a model another one is using.
@contextmanager
def build_lock(folder: Path):
    folder = Path(folder)
    folder.parent.mkdir(parents=True, exist_ok=True)
    with open(folder.parent / f".{folder.name}.lock", "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield folder
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


# -----------------------------------------------------------------------------
# Shared builds
# -----------------------------------------------------------------------------
# One build of a variant serves every worker. Its folder holds a stamp of the
# sources and options it was made from. A test holds the folder's lock shared
# while it runs, and a rebuild takes it exclusive, so that no model is rewritten
# under a running test. Two workers that find the stamp stale both let go of
# their shared lock before asking for the exclusive one, so neither waits on
# the other, and the second finds the stamp current.
BUILD_STAMP = ".build_stamp"


def build_stamp(options, sources) -> str:
    digest = hashlib.sha256(repr(options).encode())
    for source in sources:
        digest.update(str(source).encode())
        digest.update(Path(source).read_bytes())
    return digest.hexdigest()


def _stamp_current(folder: Path, stamp: str, product: str) -> bool:
    path = folder / BUILD_STAMP
    return (folder / product).is_file() and path.is_file() and path.read_text() == stamp


@contextmanager
def shared_build(folder: Path, stamp: str, product: str, make):
    """The build in folder, made by make() unless its stamp is current, held
    shared until the block ends."""
    folder = Path(folder)
    folder.parent.mkdir(parents=True, exist_ok=True)
    with open(folder.parent / f".{folder.name}.lock", "a") as handle:
        fcntl.flock(handle, fcntl.LOCK_SH)
        if not _stamp_current(folder, stamp, product):
            fcntl.flock(handle, fcntl.LOCK_UN)
            fcntl.flock(handle, fcntl.LOCK_EX)
            if not _stamp_current(folder, stamp, product):
                (folder / BUILD_STAMP).unlink(missing_ok=True)
                make()
                (folder / BUILD_STAMP).write_text(stamp)
            fcntl.flock(handle, fcntl.LOCK_SH)
        try:
            yield folder
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
# The simulator can exit 0 after a failed cocotb test, so every runner reads
# the results file. A missing file, or one in which no test passed, fails.
def read_results(path: Path) -> tuple:
    path = Path(path)
    if not path.is_file():
        raise AssertionError(f"no results file {path}")
    passed = failed = skipped = 0
    for case in ET.parse(path).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
        elif case.find("skipped") is not None:
            skipped += 1
        else:
            passed += 1
    return passed, failed, skipped


def check_results(path: Path, label: str) -> None:
    passed, failed, skipped = read_results(path)
    assert failed == 0 and passed > 0, \
        f"{label}: {passed} passed, {failed} failed, {skipped} skipped, see {path}"
