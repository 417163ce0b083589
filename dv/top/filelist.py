# =============================================================================
# filelist.py : RTL sources and parameters of a build
# =============================================================================

import os
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = Path(os.environ.get("ASB_RTL_DIR", ROOT / "rtl"))

BUILDS = ("default", "no_chase", "single", "no_hist")


def parse(path, sources=None, params=None):
    """Read a file list: sources, -F/-f nested lists and -G parameters.

    -F takes paths relative to the nested list, as every list here does.
    """
    path = Path(path)
    sources = [] if sources is None else sources
    params = {} if params is None else params
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith(("-F ", "-f ")):
            nested = line[3:].strip()
            parse(path.parent / nested, sources, params)
        elif line.startswith("-G"):
            name, _, value = line[2:].partition("=")
            params[name] = int(value) if value.lstrip("-").isdigit() else value
        elif line.startswith("+incdir+"):
            continue
        else:
            sources.append((path.parent / line).resolve())
    return sources, params


def sources(build=None):
    """Sources and parameters of asb_top for a build.

    The build comes from ASB_BUILD (default "default"). ASB_FILELIST names
    another list. Without any list the sources are gathered by name: the
    package, lib/, sim/ and every other rtl/*.sv.
    """
    build = build or os.environ.get("ASB_BUILD", "default")
    listed = os.environ.get("ASB_FILELIST")
    flist = Path(listed) if listed else RTL / f"asb_{build}.f"
    if flist.exists():
        srcs, params = parse(flist)
        models = RTL / "asb_sim_models.f"
        if models.exists():
            extra, _ = parse(models)
            srcs = extra + srcs
        return _unique(srcs), params
    srcs = [RTL / "asb_pkg.sv"]
    srcs += sorted((RTL / "lib").glob("*.sv"))
    srcs += sorted((RTL / "sim").glob("*.sv"))
    srcs += sorted(p for p in RTL.glob("*.sv") if p.name != "asb_pkg.sv")
    return _unique(srcs), {}


def _unique(paths):
    seen = set()
    out = []
    for p in paths:
        if p not in seen:
            seen.add(p)
            out.append(p)
    return out
