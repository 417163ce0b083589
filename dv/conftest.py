# =============================================================================
# conftest.py : shared helpers on the path of every testbench
# =============================================================================

import os
import subprocess
import sys
from pathlib import Path

import pytest

DV = str(Path(__file__).resolve().parent)
if DV not in sys.path:
    sys.path.insert(0, DV)

BUILD_STEPS = {"build", "_build"}


# -----------------------------------------------------------------------------
# Failure stage for the fault-injection runs
# -----------------------------------------------------------------------------
# A fault whose copy does not build is no kill, so every failure is written to
# ASB_FAILURE_LOG with the stage it failed in. The stage is read from the
# traceback frames themselves, because the runners hide theirs from pytest.
def failure_stage(excinfo) -> str:
    if excinfo is None:
        return "test"
    if isinstance(excinfo.value, subprocess.CalledProcessError):
        return "build"
    tb = excinfo.tb
    while tb is not None:
        if tb.tb_frame.f_code.co_name in BUILD_STEPS:
            return "build"
        tb = tb.tb_next
    return "test"


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    report = outcome.get_result()
    path = os.environ.get("ASB_FAILURE_LOG")
    if path and report.failed:
        with open(path, "a") as log:
            log.write(f"{failure_stage(call.excinfo)} {report.when} {item.nodeid}\n")


# -----------------------------------------------------------------------------
# Parallel runs
# -----------------------------------------------------------------------------
# The tests of one unit share build folders, so they stay in one worker. The
# top-level tests lock their build and spread over the workers.
def pytest_collection_modifyitems(config, items):
    for item in items:
        parts = Path(str(item.fspath)).resolve().relative_to(Path(DV)).parts
        if parts[0] == "unit":
            item.add_marker(pytest.mark.xdist_group(name=f"unit-{parts[1]}"))
