# =============================================================================
# conftest.py : shared helpers on the path of every testbench
# =============================================================================

import os
import subprocess
import sys
import time
from fnmatch import fnmatch
from functools import lru_cache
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
# Time of each test
# -----------------------------------------------------------------------------
# ASB_TIMES names a file to which each test adds a line with its wall and CPU
# seconds. The CPU time is that of the worker and of the simulators and
# compilers it waited for, so a build is charged to the test that made it.
@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_protocol(item, nextitem):
    path = os.environ.get("ASB_TIMES")
    if not path:
        yield
        return
    start, cpu_start = time.time(), os.times()
    yield
    spent = os.times()
    cpu = sum(spent[:4]) - sum(cpu_start[:4])
    with open(path, "a") as log:
        log.write(f"{time.time() - start:9.1f} {cpu:9.1f} {item.nodeid}\n")


# -----------------------------------------------------------------------------
# Parallel runs
# -----------------------------------------------------------------------------
# The tests of one unit share build folders, so they stay in one worker. So do
# the invariant runs on the clean build, which lock it for the whole run, and
# the model tests against galois, whose code takes up to a minute to set up in
# each worker. The top-level tests share one build per variant and spread
# over the workers.
def pytest_collection_modifyitems(config, items):
    for item in items:
        parts = Path(str(item.fspath)).resolve().relative_to(Path(DV)).parts
        if parts[0] == "unit":
            item.add_marker(pytest.mark.xdist_group(name=f"unit-{parts[1]}"))
        elif parts[:2] == ("pas", "unit"):
            item.add_marker(pytest.mark.xdist_group(name=f"pas-unit-{Path(parts[2]).stem}"))
        elif parts[0] == "inv" and getattr(item, "originalname", "") != "test_fault_caught":
            item.add_marker(pytest.mark.xdist_group(name="inv-clean"))
        elif "galois_bch" in getattr(item, "fixturenames", ()):
            item.add_marker(pytest.mark.xdist_group(name="model-galois"))


# -----------------------------------------------------------------------------
# Longest first
# -----------------------------------------------------------------------------
# A worker starts a test only while it holds the next one, so each worker is
# kept one test ahead and no further. The heaviest waiting group or test goes
# to a worker that runs something lighter. A worker busy with something heavier
# than all that waits is given the lightest, so that no long test waits behind
# a longer one. The seconds are close to the CPU seconds of each run in make
# test, and only their order matters. The first pattern that matches a node id
# gives its weight, which is scaled for the reduced builds.
#
# make test-long takes the lightest first instead. Its whole run is long on a
# shared machine, and a run stopped early then holds the most results.
RUN_SECONDS = (
    ("*target_tests:isolation/*",      1200),
    ("*target_tests:fairness/chmap=1*", 470),
    ("*target_tests:fairness/*",        900),
    ("*fault_tests:tx_underrun*",       700),
    ("*latency/chmap=[23]*",            470),
    ("*rx_reset_one_channel*",          380),
    ("*test_frm_rx.py::*",              330),
    ("*target_tests:landing/*",         300),
    ("*target_tests:map_change/*",      300),
    ("*awgn_4x100g*",                   270),
    ("*target_zero_drops/*",            260),
    ("*test_tx.py::test_tx_4ch*",       230),
    ("*target_tests:sizing_1x400g*",    230),
    ("*latency/chmap=*",                220),
    ("*build_tests:rx_soft_reset*",     220),
    ("*fault_tests:admission_skew*",    200),
    ("*test_inv.py::test_clean_*",      190),
    ("*test_syn.py::test_syn_ch4*",     190),
    ("*smoke_1x400g*",                  190),
    ("*test_sched.py::test_sched[[]4*", 180),
    ("*test_flip.py::test_flip[@]*",    180),
    ("*test_inv.py::test_epoch_*",      150),
    ("*test_pas_dematch.py::*[[]n16[]]", 150),
    ("*test_inv.py::test_inflight_*",   115),
    ("*fault_tests:relock_drain*",      110),
    ("*test_syn.py::test_syn_ch1*",      85),
    ("*test_budget.py::test_unlimited*", 80),
    ("*test_tx.py::test_tx_1ch*",        65),
    ("*test_inv.py::test_fault_*",       60),
    ("*test_pas_match.py::*[[]n128[]]",  50),
    ("*test_chase_ber.py::*",            45),
    ("*test_egress.py::*",               40),
    ("*test_pas_dematch.py::*",          35),
    ("*test_pas_match.py::*",            30),
    ("*fault_tests:crowded_bank*",       25),
    ("*test_chase.py::test_chase[[]*",   20),
    ("*test_codes.py::*",                15),
    ("*test_flip.py::*",                 15),
    ("*test_csr.py::test_csr[[]*",       12),
    ("*test_pas_top[[]*_long*",         150),
    ("*test_pas_top[[]backpressure_w*",  55),
    ("*test_pas_top[[]throughput_*",     45),
    ("*test_pas_top[[]apb_reset*",       20),
    ("*test_pas_top[[]config_mid_*",     20),
    ("*test_pas_top[[]backpressure_*",   17),
    ("*test_pas_top[[]*_soft_reset*",    10),
    ("*test_pas_top[[]tx_len_err_cut_*", 10),
    ("*clock_tests:*",                    5),
    ("*test_pas_top[[]*",                 7),
)
# The long runs of make test-long, in seconds at about 100 cycles a second,
# ahead of the table above. The other runs of that target have the size of
# make test.
LONG_RUN_SECONDS = (
    ("*target_tests:isolation_200g/*",                 5900),
    ("*target_tests:isolation/chmap=[23]*",            4900),
    ("*target_zero_drops/chmap=[23]*",                 2800),
    ("*target_tests:isolation/chmap=1*",               2500),
    ("*target_tests:isolation_beyond/chmap=3*",        2000),
    ("*target_tests:isolation_tx_reset/chmap=[23]*",   2000),
    ("*target_tests:landing/chmap=3*",                 2000),
    ("*target_zero_drops/chmap=1*",                    1400),
    ("*target_tests:isolation_beyond/chmap=1*",        1000),
    ("*target_tests:isolation_tx_reset/chmap=1*",      1000),
    ("*target_zero_drops/chmap=0*",                     700),
    ("*target_tests:sizing_1x400g*",                    700),
    ("*target_tests:landing/chmap=0*",                  500),
)
TOP_SECONDS   = 130
OTHER_SECONDS = 5
VARIANT_SHARE = {"no_chase": 0.7, "no_hist": 0.7, "single": 0.3}


@lru_cache(maxsize=None)
def run_seconds(nodeid):
    table = (LONG_RUN_SECONDS + RUN_SECONDS) if os.environ.get("ASB_LONG") else RUN_SECONDS
    seconds = next((s for pattern, s in table if fnmatch(nodeid, pattern)), None)
    if "test_top.py::" not in nodeid:
        return OTHER_SECONDS if seconds is None else seconds
    variant = nodeid.partition("[")[2].partition("-")[0]
    return (TOP_SECONDS if seconds is None else seconds) * VARIANT_SHARE.get(variant, 1.0)


@pytest.hookimpl(optionalhook=True)
def pytest_xdist_make_scheduler(config, log):
    if config.getvalue("dist") != "loadgroup":
        return None
    from xdist.scheduler import LoadGroupScheduling

    class LongestFirst(LoadGroupScheduling):
        def _pending(self, node):
            return [nodeid for scope in self.assigned_work.get(node, {}).values()
                    for nodeid, done in scope.items() if not done]

        def _assign_work_unit(self, node):
            weights = {scope: sum(map(run_seconds, tests)) for scope, tests in self.workqueue.items()}
            running = max(map(run_seconds, self._pending(node)), default=0)
            heaviest = max(weights, key=weights.get)
            pick = heaviest if running <= weights[heaviest] else min(weights, key=weights.get)
            if os.environ.get("ASB_LONG"):
                pick = min(weights, key=weights.get)
            self.workqueue.move_to_end(pick, last=False)
            super()._assign_work_unit(node)

        def _reschedule(self, node):
            if self.workqueue and len(self._pending(node)) > 1:
                return
            super()._reschedule(node)

    return LongestFirst(config, log)
