"""Shared pytest fixtures: Verilator builds shared between runs and workers, simulation runs."""

import fcntl
import hashlib
import os
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
# A mutant run points RTL_ROOT at a mutated copy of the repository's rtl/ tree.
RTL_ROOT = Path(os.environ.get("SBR_RTL_ROOT", ROOT))
BUILD = ROOT / "build" / os.environ.get("SBR_BUILD_TAG", "")
# C++ compile jobs of one build, set with SBR_BUILD_JOBS. On pytest-xdist
# workers the cores are shared between the workers' builds by default.
_WORKERS = int(os.environ.get("PYTEST_XDIST_WORKER_COUNT", "1"))
JOBS = os.environ.get("SBR_BUILD_JOBS",
                      str(max(2, min(8, os.cpu_count() or 2) // _WORKERS)))

sys.path.insert(0, str(ROOT / "dv" / "model"))

_built = {}


def _source(path):
    """Repository path of a source, with rtl/ taken from RTL_ROOT."""
    path = str(path)
    return str((RTL_ROOT if path.startswith("rtl/") else ROOT) / path)


def _expand_filelist(path):
    files = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            files += _expand_filelist(_source(line[3:].strip()))
        elif line.startswith("+") or line.startswith("-"):
            files.append(line)
        else:
            files.append(_source(line))
    return files


def _inputs_digest(cmd, depfile):
    """Digest of the command and of every file Verilator read for it.

    The compile job count is left out, so a build made with more or fewer
    jobs is still reused.
    """
    jobs = cmd.index("-j")
    digest = hashlib.sha256("\0".join(cmd[:jobs] + cmd[jobs + 2:]).encode())
    if not depfile.exists():
        return None
    text = depfile.read_text().replace("\\\n", " ")
    if ":" not in text:
        return None
    for name in sorted(set(text.split(":", 1)[1].split())):
        path = Path(name)
        if not path.is_absolute():
            path = ROOT / path
        if not path.is_file():
            return None
        digest.update(name.encode())
        digest.update(hashlib.sha256(path.read_bytes()).digest())
    return digest.hexdigest()


def _machine_lock(name):
    """Lock file shared by every checkout on this machine for builds of this name."""
    return Path(tempfile.gettempdir()) / f"sbr-{name.replace('/', '-')}.lock"


def verilator_build(name, sources, top, defines=(), flags=()):
    """Build a Verilator binary into build/<name>/ and return its path.

    sources may hold .sv files (relative to the repository) and .f file lists.
    Concurrent callers (pytest-xdist workers, a prebuild from make) take a lock
    per build, and a build whose command and input files are unchanged since
    it was made is reused as it is.
    """
    if name in _built:
        return _built[name]
    out = BUILD / name
    args = []
    for src in sources:
        if str(src).endswith(".f"):
            args += _expand_filelist(_source(src))
        else:
            args.append(_source(src))
    # Run-time code at -O1, constructors and initial code at Verilator's -O0.
    # The full-size top is the exception: each engine's clocked logic is one
    # C++ function of about 2 MB, which gcc did not finish in 20 minutes at
    # -O1 and compiles in seconds at -O0.
    fast_opt = "-O0" if name == "vtb/top" else "-O1"
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-j", JOBS,
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-assign", "unique", "--x-initial", "unique",
        "-O2", "--top-module", top, "--Mdir", str(out / "obj"),
        "-o", str(out / top),
        "-MAKEFLAGS", f"OPT_FAST={fast_opt} OPT_GLOBAL=-O1",
        # Every .cpp file is compiled on its own, so no job gets a group of
        # several engines' code
        "--output-groups", "0",
    ]
    cmd += [f"+define+{d}" for d in defines]
    cmd += list(flags) + args
    depfile = out / "obj" / f"V{top}__ver.d"
    stamp = out / "inputs.sha256"
    binary = out / top

    out.parent.mkdir(parents=True, exist_ok=True)
    with open(out.parent / f".{out.name}.lock", "w") as lock, \
            open(_machine_lock(name), "w") as machine_lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if (binary.exists() and stamp.exists()
                and stamp.read_text() == _inputs_digest(cmd, depfile)):
            _built[name] = binary
            return binary

        # The full-size top takes a few GB to compile, so only one such
        # build runs on the machine at a time, whichever checkout it is for.
        if name == "vtb/top":
            fcntl.flock(machine_lock, fcntl.LOCK_EX)
        if out.exists():
            shutil.rmtree(out)
        out.mkdir(parents=True)
        log = out / "build.log"
        with open(log, "w") as handle:
            result = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT)
        if result.returncode != 0:
            tail = log.read_text()[-4000:]
            raise RuntimeError(f"Verilator build of {name} failed:\n{tail}")
        digest = _inputs_digest(cmd, depfile)
        if digest is not None:
            stamp.write_text(digest)
    _built[name] = binary
    return binary


def run_sim(binary, plusargs=(), timeout=300, cwd=None):
    """Run a simulation binary; returns CompletedProcess, raising on a non-zero exit."""
    cmd = [str(binary)] + [f"+{p}" if not str(p).startswith("+") else str(p) for p in plusargs]
    result = subprocess.run(
        cmd, capture_output=True, text=True, timeout=timeout, cwd=cwd or ROOT
    )
    if result.returncode != 0:
        raise RuntimeError(
            f"simulation {binary.name} exited {result.returncode}\n"
            f"{result.stdout[-3000:]}\n{result.stderr[-3000:]}"
        )
    return result


@pytest.fixture(scope="session")
def root():
    return ROOT


@pytest.fixture(scope="session")
def build_dir():
    BUILD.mkdir(exist_ok=True)
    return BUILD
