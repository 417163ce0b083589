# =============================================================================
# asb_replay.py : builds and runs the replay of a recorded top-level run
# =============================================================================
"""Replay of a top-level run in a build with every assertion on.

The cocotb run uses a build without assertions, in which the recorder of
asb_replay_rec.sv writes the ports of asb_top on every clock change. The
replay build holds the same RTL with assertions and the bound checkers,
driven by asb_replay_main.cpp without the VPI. The record goes through a
named pipe, so the two simulators run side by side.
"""

import os
import re
import stat
import subprocess
import threading
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
RECORDER = HERE / "asb_replay_rec.sv"
HARNESS = HERE / "asb_replay_main.cpp"
PRODUCT = "asb_replay"
PASS_LINE = re.compile(r"^asb_replay: passed, (\d+) events, (\d+) clock cycles, every output equal$", re.M)

# -----------------------------------------------------------------------------
# Port table
# -----------------------------------------------------------------------------
# VL_IN8(&name,msb,lsb) and VL_INW(&name,msb,lsb,words), likewise VL_OUT
PORT_DECL = re.compile(r"VL_(IN|OUT)(8|16|64|W)?\(\s*&(\w+)\s*,\s*(\d+)\s*,\s*(\d+)")


def port_table(header: Path) -> str:
    """Entries of the model's ports, read from the header the simulator wrote."""
    rows = []
    for direction, _, name, msb, lsb in PORT_DECL.findall(header.read_text()):
        bits = int(msb) - int(lsb) + 1
        rows.append(f'port("{name}", {"true" if direction == "IN" else "false"}, {bits}, top->{name}),')
    if not rows:
        raise RuntimeError(f"no port found in {header}")
    return "// written from the model header by asb_replay.py\n" + "\n".join(rows) + "\n"


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
def build_command(build_dir: Path, sources, parameters: dict, args: list):
    """The simulator's command for the replay model."""
    params = [f"-G{name}={value}" for name, value in parameters.items()]
    return (["verilator", "--cc", "--exe", "-Mdir", str(build_dir), "--top-module", "asb_top",
             "--prefix", "Vtop", "-o", PRODUCT, "-CFLAGS", "-I" + str(build_dir)]
            + list(args) + ["--timescale", "1ps/1ps"] + params + [str(HARNESS)]
            + [str(s) for s in sources])


def build(build_dir: Path, sources, parameters: dict, args: list, log_file: Path):
    """Two passes: the first writes the model header, from which the port
    table of the harness is made, and the second builds the program, so that
    the simulator checks the whole build."""
    build_dir = Path(build_dir)
    build_dir.mkdir(parents=True, exist_ok=True)
    command = build_command(build_dir, sources, parameters, args)
    with open(log_file, "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, check=True)
        (build_dir / "asb_replay_ports.h").write_text(port_table(build_dir / "Vtop.h"))
        log.write("\n# second pass\n")
        log.flush()
        subprocess.run(command + ["--build"], stdout=log, stderr=subprocess.STDOUT,
                       check=True)
    if not (build_dir / PRODUCT).is_file():
        raise RuntimeError(f"replay build made no {PRODUCT} (see {log_file})")


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
class Replay:
    """The replay of one run, started before the recording run opens the pipe.

    When the replay ends first, the pipe is drained here so that the
    recording run is never held. When the recording run ends without opening
    the pipe, an empty record is sent so that the replay fails.
    """

    def __init__(self, build_dir: Path, test_dir: Path, plusargs: list):
        self.pipe = Path(test_dir) / "record.pipe"
        self.log_file = Path(test_dir) / "replay.log"
        if self.pipe.exists():
            self.pipe.unlink()
        os.mkfifo(self.pipe)
        # A reader is held here from the start, so that the recording run is
        # never stopped by a broken pipe when the replay ends early.
        self.held = os.open(self.pipe, os.O_RDONLY | os.O_NONBLOCK)
        self.recorder_done = threading.Event()
        self.log = open(self.log_file, "w")
        self.start = time.time()
        self.process = subprocess.Popen(
            [str(Path(build_dir) / PRODUCT)] + list(plusargs) + [f"+asb_replay_play={self.pipe}"],
            stdout=self.log, stderr=subprocess.STDOUT)
        self.drain = threading.Thread(target=self._drain_when_ended, daemon=True)
        self.drain.start()

    @property
    def record_arg(self) -> str:
        return f"+asb_replay_record={self.pipe}"

    def _drain_when_ended(self):
        self.process.wait()
        while True:
            try:
                chunk = os.read(self.held, 1 << 20)
            except BlockingIOError:
                chunk = None
            if chunk:
                continue
            if self.recorder_done.is_set():
                break
            time.sleep(0.05)

    def finish(self, timeout: float) -> tuple:
        """Exit status and log of the replay, once the recording run is over."""
        self.recorder_done.set()
        if self.process.poll() is None:
            # a replay still waiting for the writer gets an empty record
            try:
                handle = os.open(self.pipe, os.O_WRONLY | os.O_NONBLOCK)
                os.close(handle)
            except OSError:
                pass
        try:
            status = self.process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            self.process.kill()
            self.process.wait()
            status = None
        self.seconds = time.time() - self.start
        self.log.close()
        self.drain.join(timeout=5)
        os.close(self.held)
        if self.pipe.exists() and stat.S_ISFIFO(self.pipe.stat().st_mode):
            self.pipe.unlink()
        return status, self.log_file.read_text(errors="replace")


def verdict(status, text: str) -> str:
    """Empty for a replay that passed, else the reason."""
    if status is None:
        return "the replay timed out"
    found = PASS_LINE.search(text)
    if status != 0 or not found:
        lines = [line for line in text.splitlines() if "FAILED" in line or "Error" in line]
        return f"the replay exited {status}: " + ("; ".join(lines[:5]) or "no verdict line")
    return ""
