# =============================================================================
# test_pas_top.py : builds asb_pas_top and runs its top-level tests
# =============================================================================

import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
MODEL = ROOT / "dv" / "pas" / "model"
for path in (HERE, MODEL, ROOT / "dv"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import asb_paths  # noqa: E402

BUILD = asb_paths.build_dir("pas_top")
CHECKER = ROOT / "dv" / "pas" / "sva" / "asb_pas_top_sva.sv"
SCOPE = HERE / "pas_top_scope.vlt"
SEED = int(os.environ.get("ASB_SEED", "1"))
RAND_RESET = os.environ.get("ASB_RAND_RESET", "2")

# -----------------------------------------------------------------------------
# Test lists
# -----------------------------------------------------------------------------
CI_TESTS = [
    "registers",
    "k_every_weight",
    "round_trip_every_weight",
    "config_mid_frame",
    "random_traffic",
    "backpressure_w1",
    "backpressure_w64",
    "backpressure_bypass",
    "tx_length_errors",
    "rx_block_errors",
    "rx_length_errors",
    "tx_soft_reset",
    "rx_soft_reset",
    "tx_len_err_cut_short",
    "tx_len_err_cut_long",
    "tx_len_err_cut_mixed",
    "core_reset",
    "apb_reset",
    "throughput_latency",
]
# Many frames at every weight take several minutes more, so they run only
# under make test-long.
LONG_TESTS = [
    "throughput_latency_long",
    "round_trip_long",
]

# known failures, kept in the lists and expected to fail until the case is fixed
KNOWN_FAILURES = {
}


def selected_tests():
    only = os.environ.get("ASB_PAS_TESTS")
    if only:
        return [t for t in only.split(",") if t]
    if os.environ.get("ASB_LONG"):
        return CI_TESTS + LONG_TESTS
    return CI_TESTS


def case_param(name):
    reason = KNOWN_FAILURES.get(name)
    marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
    return pytest.param(name, marks=marks, id=name)


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
def parse_list(path):
    sources = []
    for raw in Path(path).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if line:
            sources.append((Path(path).parent / line).resolve())
    return sources


def sources():
    rtl = asb_paths.rtl_dir()
    found = parse_list(rtl / "asb_sim_models.f") + parse_list(rtl / "pas" / "asb_pas.f")
    missing = [str(s) for s in found if not s.is_file()]
    if missing:
        pytest.fail(f"RTL sources missing: {missing}")
    return list(dict.fromkeys(found))


def runner():
    """Verilator runner with --public in place of --public-flat-rw.

    The tests reach only the ports of the top, and making every signal
    writable slows the simulator several times.
    """
    from cocotb_tools.runner import Verilator

    class PortsOnly(Verilator):
        def _build_command(self):
            cmds = super()._build_command()
            return [["--public" if a == "--public-flat-rw" else a for a in c] for c in cmds]

        def test(self, *args, **kwargs):
            kwargs.setdefault("hdl_toplevel_lang", "verilog")
            return super().test(*args, **kwargs)

    return PortsOnly()


def simulator_version():
    try:
        done = subprocess.run(["verilator", "--version"], capture_output=True, text=True, timeout=60)
    except (OSError, subprocess.TimeoutExpired):
        return ""
    return done.stdout.strip()


def setup():
    srcs = sources()
    # ASB_BINDS=0 leaves the handshake checker out, to look past a failing one
    checker = [CHECKER] if os.environ.get("ASB_BINDS", "1") != "0" else []
    cover = asb_paths.coverage_args()
    waivers = asb_paths.rtl_dir() / "lint" / "waivers_pas.vlt"
    args = [str(waivers), str(SCOPE), "--assert", "--x-assign", "unique", "--x-initial", "unique", "-O2",
            "-Wno-fatal", "-Wno-lint", "-Wno-style", "--threads", "1",
            "-j", str(min(4, os.cpu_count() or 2))] + cover
    build_dir = BUILD / ("cover" if cover else "shared" if checker else "no_checker")
    options = dict(
        sources=[str(s) for s in srcs + checker],
        hdl_toplevel="asb_pas_top",
        build_args=args,
        build_dir=str(build_dir),
        always=False,
        timescale=("1ps", "1ps"),
        log_file=str(build_dir / "build.log"),
    )
    tool = ("PortsOnly", shutil.which("verilator"), simulator_version())
    stamp = asb_paths.build_stamp((tool, sorted(options.items())), srcs + checker + [waivers, SCOPE])
    return runner(), build_dir, options, stamp


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("name", [case_param(t) for t in selected_tests()])
def test_pas_top(name):
    sim, build_dir, options, stamp = setup()
    with asb_paths.shared_build(build_dir, stamp, "asb_pas_top", lambda: sim.build(**options)):
        run_case(sim, build_dir, name)


def run_case(sim, build_dir, name):
    test_dir = BUILD / "runs" / name
    test_dir.mkdir(parents=True, exist_ok=True)
    xml = test_dir / "results.xml"
    xml.unlink(missing_ok=True)
    env = {
        "PYTHONPATH": os.pathsep.join([str(HERE), str(MODEL), str(ROOT / "dv"),
                                       os.environ.get("PYTHONPATH", "")]),
        "ASB_SEED": str(SEED),
    }
    for key in ("ASB_LONG", "ASB_PAS_WATCHDOG_SCALE", "ASB_PAS_TRACE"):
        if os.environ.get(key):
            env[key] = os.environ[key]
    plusargs = [f"+verilator+rand+reset+{RAND_RESET}", f"+verilator+seed+{SEED}",
                f"+verilator+coverage+file+{test_dir / 'coverage_pas_top.dat'}"]
    start = time.time()
    cpu_start = os.times()
    try:
        sim.test(
            test_module="pas_tests",
            hdl_toplevel="asb_pas_top",
            test_filter=rf"^pas_tests\.{name}$",
            plusargs=plusargs,
            extra_env=env,
            build_dir=str(build_dir),
            test_dir=str(test_dir),
            results_xml=str(xml),
            seed=SEED,
            log_file=str(test_dir / "sim.log"),
        )
    except (RuntimeError, SystemExit) as err:
        pytest.fail(f"{name}: simulation ended with {err!r} (see {test_dir / 'sim.log'})")
    spent = os.times()
    cpu = (spent.children_user + spent.children_system) - (cpu_start.children_user + cpu_start.children_system)
    print(f"{name}: {time.time() - start:.1f} s, {cpu:.1f} s CPU of the simulator")
    asb_paths.check_results(xml, name)
