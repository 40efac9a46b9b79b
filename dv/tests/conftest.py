"""Shared pytest fixtures: Verilator builds shared between runs and workers, simulation runs."""

import fcntl
import hashlib
import numbers
import os
import shutil
import subprocess
import sys
import tempfile
import time
import uuid
import zlib
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
# A mutant run points RTL_ROOT at a mutated copy of the repository's rtl/ tree.
RTL_ROOT = Path(os.environ.get("SBR_RTL_ROOT", ROOT))

# SBR_COVERAGE=1 builds every testbench with line, branch and cover-point
# counters and the cover modules of dv/cover bound in, and every run writes its
# own counts under COVERAGE_DATA. Such builds live apart from the plain ones.
COVERAGE = os.environ.get("SBR_COVERAGE") == "1"
BUILD = ROOT / "build" / os.environ.get("SBR_BUILD_TAG", "coverage" if COVERAGE else "")
COVERAGE_DATA = BUILD / "coverage-data"
# Instrumented runs are slower, so their wall-clock limits are stretched by this much
COVERAGE_TIMEOUT_FACTOR = 2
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


def _machine_lock(name, slot=0):
    """Lock file shared by every checkout on this machine for builds of this name."""
    suffix = f"-{slot + 1}" if slot else ""
    return Path(tempfile.gettempdir()) / f"sbr-{name.replace('/', '-')}{suffix}.lock"


# Full-size top builds allowed on the machine at once. One needs about 2.4 GB
# while Verilator runs and about 1 GB while gcc compiles at -j 4.
FULL_BUILD_SLOTS = int(os.environ.get("SBR_FULL_BUILD_SLOTS", "2"))


def _take_build_slot(name):
    """Hold one of the machine's slots for full-size top builds, waiting until
    one is free. Slot 0 is the lock file that a checkout with a single slot
    takes, so such checkouts still count against the limit."""
    while True:
        for slot in range(FULL_BUILD_SLOTS):
            handle = open(_machine_lock(name, slot), "w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                return handle
            except BlockingIOError:
                handle.close()
        time.sleep(5)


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
    # Run-time code at -O1, constructors and initial code at Verilator's -O0
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-j", JOBS,
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-assign", "unique", "--x-initial", "unique",
        "-O2", "--top-module", top, "--Mdir", str(out / "obj"),
        "-o", str(out / top),
        "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1",
        # Every .cpp file is compiled on its own, so no job gets a group of
        # several engines' code
        "--output-groups", "0",
    ]
    # The full-size top's functions are split at 2,000 statements. Whole, an
    # engine's logic made C++ functions of up to 2 MB, which gcc compiled only
    # at -O0, and the top then ran about five times slower.
    if name == "vtb/top":
        cmd += ["--output-split-cfuncs", "2000"]
    cmd += [f"+define+{d}" for d in defines]
    cmd += list(flags)
    if COVERAGE:
        cmd += ["--coverage-line", "--coverage-user"]
        args += _expand_filelist(ROOT / "dv" / "cover" / "cover.f")
    cmd += args
    depfile = out / "obj" / f"V{top}__ver.d"
    stamp = out / "inputs.sha256"
    binary = out / top

    out.parent.mkdir(parents=True, exist_ok=True)
    with open(out.parent / f".{out.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if (binary.exists() and stamp.exists()
                and stamp.read_text() == _inputs_digest(cmd, depfile)):
            _built[name] = binary
            return binary

        # Full-size top builds take a few GB each, so the machine runs at most
        # FULL_BUILD_SLOTS of them at a time, whichever checkouts they are for
        slot = _take_build_slot(name) if name == "vtb/top" else None
        try:
            _build(cmd, out, name, depfile, stamp)
        finally:
            if slot is not None:
                slot.close()
    _built[name] = binary
    return binary


def _build(cmd, out, name, depfile, stamp):
    started = time.time()
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)
    log = out / "build.log"
    with open(log, "w") as handle:
        result = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT)
    if result.returncode != 0:
        tail = log.read_text()[-4000:]
        raise RuntimeError(f"Verilator build of {name} failed:\n{tail}")
    # A source edited while Verilator ran would give the binary a digest it was
    # not built from, so such a build gets no stamp and is made again next time
    digest = _inputs_digest(cmd, depfile)
    if digest is not None and not _changed_since(depfile, started):
        stamp.write_text(digest)


def _changed_since(depfile, moment):
    text = depfile.read_text().replace("\\\n", " ")
    names = set(text.split(":", 1)[1].split())
    return any((Path(n) if Path(n).is_absolute() else ROOT / n).stat().st_mtime > moment
               for n in names)


# Verilator reads its seed with atoi, and a seed of 0 makes it draw one of its own
SEED_LIMIT = 2**31 - 1


def sim_seed(value=None):
    """Verilator seed of a run. A test seed from 1 to SEED_LIMIT is used as it
    is and any other value (0, a larger number, a run name) is hashed into that
    range. Without a value the running test's node id is hashed, so every test
    and parametrization keeps its own seed from run to run."""
    if value is None:
        value = os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" (", 1)[0]
    if isinstance(value, numbers.Integral) and 0 < value <= SEED_LIMIT:
        return int(value)
    return zlib.crc32(str(value).encode()) % SEED_LIMIT + 1


def run_sim(binary, plusargs=(), timeout=300, cwd=None, seed=None):
    """Run a simulation binary from random initial state; returns CompletedProcess,
    raising on a non-zero exit. Flops and memories without a reset start from
    values drawn from sim_seed(seed), which is printed and kept in the result."""
    seed = sim_seed(seed)
    cmd = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    cmd += [f"+{p}" if not str(p).startswith("+") else str(p) for p in plusargs]
    if COVERAGE:
        COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
        data = COVERAGE_DATA / f"{binary.parent.name}-{uuid.uuid4().hex}.dat"
        cmd.append(f"+verilator+coverage+file+{data}")
        timeout *= COVERAGE_TIMEOUT_FACTOR

    # Printed so that a failing test's captured output says how to repeat the run
    print(f"{binary.name} +verilator+seed+{seed}")
    result = subprocess.run(
        cmd, capture_output=True, text=True, timeout=timeout, cwd=cwd or ROOT
    )
    if result.returncode != 0:
        raise RuntimeError(
            f"simulation {binary.name} +verilator+seed+{seed} exited {result.returncode}\n"
            f"{result.stdout[-3000:]}\n{result.stderr[-3000:]}"
        )
    result.seed = seed
    return result


def run_harness(binary, stim, out, seed, timeout=120):
    """Run a stimulus-file harness and return the lines it wrote."""
    run_sim(binary, [f"stim={stim}", f"out={out}"], timeout=timeout, seed=seed)
    return out.read_text().splitlines()


@pytest.fixture(scope="session")
def root():
    return ROOT


@pytest.fixture(scope="session")
def build_dir():
    BUILD.mkdir(exist_ok=True)
    return BUILD
