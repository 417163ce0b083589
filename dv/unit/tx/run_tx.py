#!/usr/bin/env python3
# =============================================================================
# run_tx.py : build and run the asb_tx unit tests under Verilator and cocotb
# =============================================================================
"""Usage: run_tx.py [--num-ch 4|1] [--tests NAME,...] [--seed N] [--no-build]

Builds the testbench into build/tx/nch<N> and runs the cocotb tests of
test_tx.py. The exit status is non-zero when a test fails or none ran.
pytest reaches the same through test_tx_4ch and test_tx_1ch in test_tx.py.
"""

import argparse
import os
import subprocess
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

import cocotb_tools.config as cfg
import find_libpython

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
import asb_paths  # noqa: E402

RTL = [
    "asb_pkg.sv",
    "asb_tx_pkg.sv",
    "asb_tx_ingress.sv",
    "asb_tx_buf.sv",
    "asb_tx_frm.sv",
    "asb_tx_rem.sv",
    "asb_tx_enc.sv",
    "asb_tx_grp.sv",
    "asb_tx_chan.sv",
    "asb_tx_fill.sv",
    "asb_tx_ham.sv",
    "asb_tx_out.sv",
    "asb_tx.sv",
]


# Only the testbench top is made public, because full visibility costs an
# order of magnitude in simulation speed. This is done in a control file, since
# not every Verilator-compatible compiler takes --public-depth.
PUBLIC_TOP = """`verilator_config
public_flat_rw -module "tb_tx" -var "*"
"""


def build(num_ch: int, build_dir: Path) -> None:
    build_dir.mkdir(parents=True, exist_ok=True)
    public = build_dir / "public_top.vlt"
    public.write_text(PUBLIC_TOP)
    libs = str(cfg.libs_dir)
    main_cpp = str(cfg.share_dir / "lib" / "verilator" / "verilator.cpp")
    cmd = [
        "verilator", "-cc", "--exe", "-Mdir", str(build_dir),
        "--top-module", "tb_tx", "--prefix", "Vtop", "-o", "tb_tx",
        "--vpi",
        "--assert", "--x-assign", "unique", "--x-initial", "unique",
        # loops stay loops and large modules stay apart, for compile time
        "--output-split-cfuncs", "3000", "--unroll-count", "8",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--timescale", "1ns/1ps",
        f"-GNUM_CH={num_ch}",
    ] + asb_paths.coverage_args() + [
        "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
        str(public), str(HERE / "tb_tx.vlt"), main_cpp,
    ] + [str(asb_paths.rtl_dir() / f) for f in RTL] + [str(HERE / "tb_tx.sv")]
    subprocess.run(cmd, check=True, stdout=subprocess.DEVNULL)
    jobs = str(min(4, len(os.sched_getaffinity(0))))
    subprocess.run(["make", "-s", "-j", jobs, "-C", str(build_dir), "-f", "Vtop.mk",
                    "OPT_FAST=-O1", "OPT_SLOW=-O0"], check=True, stdout=subprocess.DEVNULL)


def run(num_ch: int, build_dir: Path, tests: str, seed: int) -> int:
    results = build_dir / "results.xml"
    if results.exists():
        results.unlink()
    env = dict(os.environ)
    env.update({
        "COCOTB_TEST_MODULES": "test_tx",
        "COCOTB_TOPLEVEL": "tb_tx",
        "TOPLEVEL_LANG": "verilog",
        "COCOTB_RESULTS_FILE": str(results),
        "COCOTB_RANDOM_SEED": str(seed),
        "PYGPI_PYTHON_BIN": sys.executable,
        "COCOTB_TRUST_INERTIAL_WRITES": "1",
        "GPI_USERS": f"{find_libpython.find_libpython()};{cfg.pygpi_entry_point()}",
        "PYTHONPATH": os.pathsep.join([str(HERE)] + sys.path),
        "TX_NUM_CH": str(num_ch),
    })
    if tests:
        env["COCOTB_TEST_FILTER"] = "|".join(f"\\.{t}$" for t in tests.split(","))
    # random initial state of every register, control state is reset
    subprocess.run([str(build_dir / "tb_tx"), "+verilator+rand+reset+2", f"+verilator+seed+{seed + 1}",
                    f"+verilator+coverage+file+{build_dir / 'coverage_tx.dat'}"],
                   cwd=build_dir, env=env, check=False)
    if not results.exists():
        print("no results file")
        return 1
    passed = failed = 0
    for case in ET.parse(results).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
        elif case.find("skipped") is None:
            passed += 1
    print(f"tx nch{num_ch}: {passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


def build_and_run(num_ch: int, tests: str = "", seed: int = 1, rebuild: bool = True) -> int:
    build_dir = asb_paths.build_dir(f"tx/nch{num_ch}")
    if rebuild:
        build(num_ch, build_dir)
    return run(num_ch, build_dir, tests, seed)


def main() -> int:
    ap = argparse.ArgumentParser()
    ap.add_argument("--num-ch", type=int, default=4, choices=[1, 4])
    ap.add_argument("--tests", default="")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--no-build", action="store_true")
    args = ap.parse_args()
    return build_and_run(args.num_ch, args.tests, args.seed, not args.no_build)


if __name__ == "__main__":
    sys.exit(main())
