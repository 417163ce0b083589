# =============================================================================
# test_top.py : builds asb_top and runs the top-level tests
# =============================================================================

import os
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from contextlib import contextmanager
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "replay"))

import asb_paths  # noqa: E402
import asb_replay as replay  # noqa: E402
import filelist  # noqa: E402

BUILD = asb_paths.build_dir("top")
COVER_SCOPE = ROOT / "dv" / "linecov" / "top_scope.vlt"
COVER_POINTS = ROOT / "dv" / "linecov" / "asb_top_cover.sv"
INV_TAPS = ROOT / "dv" / "inv" / "asb_inv_taps.sv"
COVER_OPT_FAST = os.environ.get("ASB_COVER_OPT", "-O1")
SEED = int(os.environ.get("ASB_SEED", "1"))
# initial register state: 2 random (the default), 0 zeros, 1 ones
RAND_RESET = os.environ.get("ASB_RAND_RESET", "2")

# -----------------------------------------------------------------------------
# Test lists
# -----------------------------------------------------------------------------
CI_TESTS = [
    "smoke_1x400g",
    "awgn_1x400g",
    "tx_line/chmap=0",
    "loopback",
    "window_edges",
    "backpressure",
    "target_zero_drops/chmap=0",
    "awgn_4x100g",
    "marker_corruption",
    "rx_reset_one_channel",
    "target_tests:isolation/chmap=1",
    "target_tests:fairness/chmap=1",
    "target_tests:sizing_1x400g",
    "target_tests:landing/chmap=0",
    "target_tests:map_change/chmap=3",
]
# Runs of make test-long that measure the targets of the requirements, at
# LONG_BLOCKS blocks a channel (the isolation and landing runs at 100). The
# counter and fairness runs have a fixed length.
LONG_TARGETS = [
    "target_zero_drops/chmap=0",
    "target_zero_drops/chmap=1",
    "target_zero_drops/chmap=2",
    "target_zero_drops/chmap=3",
    "target_tests:isolation/chmap=1",
    "target_tests:isolation/chmap=2",
    "target_tests:isolation/chmap=3",
    "target_tests:isolation_200g/chmap=2",
    "target_tests:isolation_beyond/chmap=1",
    "target_tests:isolation_beyond/chmap=3",
    "target_tests:isolation_tx_reset/chmap=1",
    "target_tests:isolation_tx_reset/chmap=2",
    "target_tests:isolation_tx_reset/chmap=3",
    "target_tests:fairness/chmap=1",
    "target_tests:fairness/chmap=2",
    "target_tests:fairness/chmap=3",
    "target_tests:landing/chmap=0",
    "target_tests:landing/chmap=3",
    "fault_tests:late_reject",
    "target_tests:sizing_1x400g",
    "build_tests:counters/chmap=1",
    "build_tests:counters/chmap=2",
    "build_tests:counters/chmap=3",
    "build_tests:corr_counter/chmap=1",
    "build_tests:corr_counter/chmap=2",
    "build_tests:corr_counter/chmap=3",
]
# the other runs of make test-long, at the size of make test
LONG_TESTS = [
    "every_map/chmap=0",
    "every_map/chmap=1",
    "every_map/chmap=2",
    "every_map/chmap=3",
    "tx_line/chmap=3",
    "saturated_burst",
    "target_isolation/chmap=1",
    "target_isolation/chmap=3",
    "target_fairness",
    "uncorr_snapshot",
]
SINGLE_CI_TESTS = ["smoke_1x400g"]

# tests of build_tests.py that every build runs in make test
BUILD_CI_TESTS = [
    "build_tests:registers_build",
    "build_tests:latency/chmap=0",
    "build_tests:core_reset",
    "build_tests:apb_reset",
    "build_tests:rx_soft_reset",
    "build_tests:tx_soft_reset",
    "clock_tests:stopped_clock_wait",
    "clock_tests:stopped_clock_reset/delay=0",
    "clock_tests:stopped_clock_reset/delay=1",
    "clock_tests:stopped_clock_reset/delay=2",
    "clock_tests:stopped_clock_reset/delay=3",
]
BUILD_LONG_TESTS = [
    "build_tests:latency/chmap=1",
    "build_tests:latency/chmap=2",
    "build_tests:latency/chmap=3",
    "build_tests:counters/chmap=1",
    "build_tests:counters/chmap=2",
    "build_tests:counters/chmap=3",
    "build_tests:corr_counter/chmap=1",
    "build_tests:corr_counter/chmap=2",
    "build_tests:corr_counter/chmap=3",
]

# make test by build. The fairness run of 1x200G+2x100G and the latency runs
# of the 100G maps, each over 300 s, moved to make test-long, and the runs of
# 2x200G stand for those targets here.
BUILD_TESTS = {
    "default": CI_TESTS + BUILD_CI_TESTS + ["build_tests:latency/chmap=1",
                                            "build_tests:counters/chmap=0",
                                            "build_tests:corr_counter/chmap=0",
                                            "fault_tests:tx_underrun",
                                            "fault_tests:admission_skew",
                                            "fault_tests:relock_drain",
                                            "fault_tests:crowded_bank"],
    "no_chase": ["smoke_1x400g", "build_tests:awgn_hard_1x400g"] + BUILD_CI_TESTS
                + ["build_tests:counters/chmap=0"],
    "no_hist": ["smoke_1x400g"] + BUILD_CI_TESTS,
    "single": SINGLE_CI_TESTS + ["awgn_1x400g", "target_zero_drops/chmap=0"] + BUILD_CI_TESTS,
}

# make test-long by build
LONG_BUILD_TESTS = {
    "default": LONG_TARGETS + LONG_TESTS + ["build_tests:latency/chmap=1",
                                            "build_tests:latency/chmap=2",
                                            "build_tests:latency/chmap=3"],
    "no_chase": BUILD_LONG_TESTS,
    "no_hist": BUILD_LONG_TESTS,
    "single": ["target_zero_drops/chmap=0"],
}

# tests that reset one domain alone, run with random synchronizer delays
RANDOM_SYNC_TESTS = ("build_tests:core_reset", "build_tests:apb_reset")
SYNC_MODEL = ROOT / "dv" / "sim" / "asb_sync.sv"

# known failures, kept in the lists and expected to fail until the issue is closed
KNOWN_FAILURES = {
    "fault_tests:crowded_bank": "known issue: with corrections crowded into one toggle bank the "
                                "decode counts and three flagged blocks differ from the model",
}

# tests that need a map other than 1x400G, left out of the single-channel build
MULTI_CHANNEL = ("awgn_4x100g", "chmap=1", "chmap=2", "chmap=3", "saturated_burst",
                 "rx_reset_one_channel", "target_isolation", "target_fairness",
                 "tx_underrun", "late_reject", "uncorr_snapshot", "admission_skew")


def selected_tests(build):
    only = os.environ.get("ASB_TOP_TESTS")
    long_run = os.environ.get("ASB_TOP_ALL") or os.environ.get("ASB_LONG")
    if only:
        tests = [t for t in only.split(",") if t]
    elif long_run:
        tests = LONG_BUILD_TESTS[build]
    else:
        tests = BUILD_TESTS[build]
    if build == "single":
        tests = [t for t in tests if not any(m in t for m in MULTI_CHANNEL)]
    return tests


def long_size(name):
    """Whether a run of make test-long takes the long size."""
    return bool(os.environ.get("ASB_LONG")) and name in LONG_TARGETS


def selected_builds():
    """ASB_BUILD picks one build; by default every shipped build runs."""
    only = os.environ.get("ASB_BUILD")
    return [only] if only else list(filelist.BUILDS)


CASES = [(b, t) for b in selected_builds() for t in selected_tests(b)]


def case_param(build, name):
    reason = next((r for k, r in KNOWN_FAILURES.items() if name.split("/")[0] == k), None)
    marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
    return pytest.param(build, name, marks=marks, id=f"{build}-{name}")


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
def top_runner():
    """Verilator runner that can run a model built by another worker.

    The runner infers the language of the top from the sources of its own
    build, so a test that finds the build current names it.
    """
    from cocotb_tools.runner import Verilator

    class TopRunner(Verilator):
        def test(self, *args, **kwargs):
            kwargs.setdefault("hdl_toplevel_lang", "verilog")
            self.run_settings = {k: v for k, v in kwargs.get("extra_env", {}).items()
                                 if k.startswith("ASB_")}
            return super().test(*args, **kwargs)

        # The runner lets the caller's environment override extra_env, so the
        # run's own ASB_ settings are put back after it.
        def _set_env_test(self):
            super()._set_env_test()
            self.env.update(getattr(self, "run_settings", {}))

    return TopRunner


def fast_runner():
    """Runner with --public in place of --public-flat-rw.

    The tests reach only the ports of asb_top, and making every signal writable
    slows the simulator about sixfold.
    """
    class PortsOnly(top_runner()):
        def _build_command(self):
            cmds = super()._build_command()
            return [["--public" if a == "--public-flat-rw" else a for a in c] for c in cmds]

    return PortsOnly()


def cover_runner(runner, jobs):
    """The same runner with its C++ make limited to jobs processes.

    The runner's --public-flat-rw is dropped. The scope file makes only the
    signals of asb_top writable and every other signal readable.
    """
    build_command = runner._build_command

    def limited():
        cmds = [[a for a in cmd if a != "--public-flat-rw"] for cmd in build_command()]
        for cmd in cmds:
            if cmd[0] == "make" and "-j" in cmd:
                cmd[cmd.index("-j") + 1] = str(jobs)
                cmd.append(f"OPT_FAST={COVER_OPT_FAST}")
        return cmds

    runner._build_command = limited
    return runner


_BUILT = {}


def simulator_version():
    """The version line of the simulator on the path, empty where it gives none."""
    try:
        done = subprocess.run(["verilator", "--version"], capture_output=True, text=True, timeout=60)
    except (OSError, subprocess.TimeoutExpired):
        return ""
    return done.stdout.strip()


def replay_on():
    """Whether top-level tests run without assertions and are replayed with them.

    ASB_REPLAY=1 or 0 decides. Without it the long runs (ASB_LONG) are
    replayed and make test runs with assertions in the cocotb build.
    """
    if os.environ.get("ASB_ASSERT", "1") == "0" or asb_paths.coverage_args():
        return False
    flag = os.environ.get("ASB_REPLAY")
    if flag is not None:
        return flag == "1"
    return bool(os.environ.get("ASB_LONG"))


def top_setup(build, role="whole"):
    """Runner, folder and build options of a variant, and the stamp they give.

    The role "whole" is the cocotb build with assertions on. With the replay,
    "run" is the cocotb build without assertions that records the ports, and
    "replay" the build with assertions that plays the record back.
    """
    if (build, role) in _BUILT:
        return _BUILT[(build, role)]
    srcs, params = filelist.sources(build)
    srcs = [SYNC_MODEL if Path(s).name == "asb_sync.sv" else s for s in srcs]
    missing = [str(s) for s in srcs if not Path(s).exists()]
    if missing:
        pytest.fail(f"RTL sources missing: {missing}")
    # ASB_ASSERT=0 builds without assertions, only to look past a failing one
    asserts = os.environ.get("ASB_ASSERT", "1") != "0" and role != "run"
    cover = asb_paths.coverage_args()
    folder = build if asserts else build + "_noassert"
    if role != "whole":
        folder = f"{build}_{role}"
    build_dir = BUILD / folder / "shared"
    runner = fast_runner()
    jobs = min(4, len(os.sched_getaffinity(0)))
    if cover:
        # The C++ of the instrumented build is compiled file by file,
        # ASB_COVER_JOBS at a time. Grouped into as many units as jobs, it did
        # not finish. The construction and coverage tables are compiled without
        # optimisation, and the evaluation code, which every cycle of every
        # test runs, at COVER_OPT_FAST.
        # The assertions of the RTL are left out with SYNTHESIS, as in the
        # netlist, to keep the verilation smaller. Their lines are excluded
        # from the figures, and make test runs them.
        # Verilator itself finds no port of the top and no signal below it
        # under --public, so the scope file makes them public.
        cover = cover + [str(COVER_SCOPE), "--output-groups", "0", "-DSYNTHESIS"]
        jobs = int(os.environ.get("ASB_COVER_JOBS", "2"))
        runner = cover_runner(top_runner()(), jobs)
    args = ["--assert" if asserts else "--no-assert",
            "--x-assign", "unique", "--x-initial", "unique", "-O2",
            "-Wno-fatal", "-Wno-lint", "-Wno-style", "--threads", "1",
            "-j", str(jobs)] + cover
    waivers = filelist.RTL / "lint" / "waivers.vlt"
    if waivers.exists():
        args.insert(0, str(waivers))
    # ASB_BINDS=0 leaves out the checkers of dv/sva, for runs that must show
    # another checker catching a planted fault
    binds = asb_paths.bind_sources() if asserts and os.environ.get("ASB_BINDS", "1") != "0" else []
    if cover:
        # make test runs the bound checkers, so the instrumented build takes
        # only the cover points and stays smaller
        binds = [COVER_POINTS]
    else:
        # delay taps that spare the invariant checkers a read of the nonzero
        # flags on every cycle; they check nothing themselves
        binds = binds + [INV_TAPS]
    if asserts and not cover:
        # cover point counts; left out of the build without assertions, whose
        # cover properties would step it down to the slower program
        binds = binds + [COVER_POINTS]
    if role == "run":
        binds = binds + [replay.RECORDER]
    options = dict(
        sources=[str(s) for s in srcs + binds],
        hdl_toplevel="asb_top",
        parameters=params,
        build_args=args,
        build_dir=str(build_dir),
        always=False,
        timescale=("1ps", "1ps"),
        log_file=str(build_dir / "build.log"),
    )
    tool = (type(runner).__name__, shutil.which("verilator"), simulator_version())
    inputs = srcs + binds + ([waivers] if waivers.exists() else [])
    if role == "replay":
        tool = ("replay", shutil.which("verilator"), simulator_version())
        inputs = inputs + [replay.HARNESS, Path(replay.__file__)]
    stamp = asb_paths.build_stamp((tool, sorted(options.items())), inputs)
    _BUILT[(build, role)] = (runner, build_dir, options, stamp)
    return _BUILT[(build, role)]


def replay_build(options):
    """The replay model from the sources and options of its cocotb build."""
    build_dir = Path(options["build_dir"])
    replay.build(build_dir, options["sources"], options["parameters"], options["build_args"],
                 Path(options["log_file"]))


@contextmanager
def top_model(build, role="whole"):
    """The variant's one build, made once for every worker and held while a test runs."""
    runner, build_dir, options, stamp = top_setup(build, role)
    if role == "replay":
        make, product = (lambda: replay_build(options)), replay.PRODUCT
    else:
        make, product = (lambda: runner.build(**options)), "asb_top"
    with asb_paths.shared_build(build_dir, stamp, product, make):
        yield runner, build_dir


def top_build(build):
    with top_model(build) as model:
        return model


def _results(xml_path):
    if not xml_path.exists():
        return [], []
    tree = ET.parse(xml_path)
    cases = list(tree.iter("testcase"))
    failed = [c.get("name") for c in cases
              if c.find("failure") is not None or c.find("error") is not None]
    return cases, failed


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("build,name", [case_param(b, t) for b, t in CASES])
def test_top(build, name):
    if not replay_on():
        with top_model(build) as (runner, build_dir):
            run_case(runner, build_dir, build, name)
        return
    with top_model(build, "replay") as (_, replay_dir), top_model(build, "run") as (runner, build_dir):
        run_case(runner, build_dir, build, name, replay_dir)


def run_case(runner, build_dir, build, name, replay_dir=None):
    # a name "module:test" runs a test of another cocotb module of this folder
    module, _, test = name.rpartition(":")
    module = module or "top_tests"
    tag = re.sub(r"[^A-Za-z0-9_]+", "_", name)
    test_dir = BUILD / "runs" / build_dir.parent.name / tag
    test_dir.mkdir(parents=True, exist_ok=True)
    xml = test_dir / "results.xml"
    for old in (xml, test_dir / POINTS_FILE):
        if old.exists():
            old.unlink()
    env = {
        "PYTHONPATH": os.pathsep.join([str(HERE), str(ROOT / "dv" / "model"), str(ROOT / "dv"),
                                       os.environ.get("PYTHONPATH", "")]),
        "ASB_SEED": str(SEED),
        "ASB_BUILD": build,
        "ASB_MAKE_TARGET": "make test-long" if os.environ.get("ASB_LONG") else "make test",
    }
    if os.environ.get("ASB_LONG") and not long_size(name):
        env.update(ASB_LONG="", ASB_TOP_BLOCKS=os.environ.get("ASB_SHORT_BLOCKS", "12"))
    # the replay starts from the same random state as the run it follows
    state = [f"+verilator+rand+reset+{RAND_RESET}", f"+verilator+seed+{SEED}"] \
        + ([f"+asb_sync_random={SEED}"] if name in RANDOM_SYNC_TESTS else [])
    playback = replay.Replay(replay_dir, test_dir, state) if replay_dir else None
    plusargs = state + [f"+verilator+coverage+file+{test_dir / 'coverage_top.dat'}"] \
        + ([playback.record_arg] if playback else [])
    start = time.time()
    cpu_start = os.times()
    # cocotb exits 0 when a test fails, so the verdict comes from the results file
    try:
        runner.test(
            test_module=module,
            hdl_toplevel="asb_top",
            test_filter=rf"^{module}\.{re.escape(test)}$",
            plusargs=plusargs,
            extra_env=env,
            build_dir=str(build_dir),
            test_dir=str(test_dir),
            results_xml=str(xml),
            seed=SEED,
            log_file=str(test_dir / "sim.log"),
        )
    except (RuntimeError, SystemExit) as err:
        cases, failed = _results(xml)
        late = replay_verdict(playback, start)
        pytest.fail(f"{build} {name}: simulation ended with {err!r}, failed {failed} "
                    f"(see {test_dir / 'sim.log'}){late}")
    late = replay_verdict(playback, start)
    cases, failed = _results(xml)
    keep_points(playback.log_file if playback else test_dir / "sim.log", test_dir / POINTS_FILE)
    spent = os.times()
    cpu = (spent.children_user + spent.children_system) - (cpu_start.children_user + cpu_start.children_system)
    print(f"{build} {name}: {time.time() - start:.1f} s, {cpu:.1f} s CPU of the simulators")
    assert cases, f"{build} {name}: no test ran (see {test_dir / 'sim.log'}){late}"
    assert not failed, f"{build} {name} failed (see {test_dir / 'sim.log'}){late}"
    assert not late, f"{build} {name}: the cocotb run passed{late}"


# -----------------------------------------------------------------------------
# Cover point counts
# -----------------------------------------------------------------------------
# The final block of the cover points prints one line a point, and the lines
# of each run are kept beside its results for dv/linecov/points.py.
POINTS_FILE = "cover_points.txt"
POINTS_LINE = re.compile(r"^asb_top_cover: (c_\w+) (\d+)$", re.M)


def keep_points(log_file, points_file):
    found = POINTS_LINE.findall(Path(log_file).read_text(errors="replace")) if log_file.exists() else []
    if found:
        points_file.write_text("".join(f"{name} {count}\n" for name, count in found))


# The replay follows the recording run closely through the pipe, so once that
# run has ended it needs little more than the time to finish its own cycles.
REPLAY_GRACE_S = 600


def replay_verdict(playback, start):
    """Empty without a replay or for one that passed, else the reason."""
    if playback is None:
        return ""
    status, text = playback.finish(REPLAY_GRACE_S + (time.time() - start))
    reason = replay.verdict(status, text)
    print(f"replay: {playback.seconds:.1f} s, {reason or 'passed'}")
    return f"; {reason} (see {playback.log_file})" if reason else ""
