"""Build and run cocotb tests of the ivory-accel blocks on Verilator.

Every test file calls run() from its pytest function. The design comes from a block's file
list (rtl/accel_seq/accel_seq.f unless the caller names another); the simulation starts
from a random initial state with assertions on, and one readable seed name fixes both
Verilator's and Python's random.

Two environment variables let a caller run the unchanged tests against another copy of the
design: IVORY_RTL_DIR names a folder that stands in for rtl/ (every design source under
rtl/ is read from there instead), and IVORY_SIM_BUILD_ROOT moves the build folders.
IVORY_COVERAGE=1 builds with Verilator's line (every branch arm a point) and user coverage,
adds the cover checkers of tests/accel_seq/cover/ whose bound module is in the build, and
makes each run write <seed name>.coverage.dat next to its results file.

Where ccache is installed, Verilator's C++ compiles go through it (OBJCACHE=ccache, the cache
in build/ccache unless CCACHE_DIR names another): every build compiles the same runtime
library, and several test files build the same design. A caller's own OBJCACHE, empty
included, is left as it is.
"""

from __future__ import annotations

import fcntl
import os
import re
import resource
import shutil
import sys
import zlib
from collections.abc import Iterable, Iterator, Mapping
from contextlib import contextmanager
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.runner import get_runner

REPO_ROOT = Path(__file__).resolve().parents[2]
RTL_ROOT = REPO_ROOT / "rtl"
FILE_LIST = RTL_ROOT / "accel_seq" / "accel_seq.f"
SIM_BUILD_ROOT = REPO_ROOT / "build" / "sim"
OBJECT_CACHE_DIR = REPO_ROOT / "build" / "ccache"
TESTS_DIR = REPO_ROOT / "tests" / "accel_seq"
TIMESCALE = ("1ns", "1ps")
# Address-space cap of the top-level tests' builds and simulations (run()'s
# address_space_limit).
TOP_LEVEL_ADDRESS_SPACE_LIMIT = 8 << 30

# Assertions on, every variable and every X assignment random (the run seeds them):
# the design must not depend on power-up values.
BUILD_ARGS = (
    "--assert",
    "--x-initial",
    "unique",
    "--x-assign",
    "unique",
)
WAVE_BUILD_ARGS = ("--trace-fst", "--trace-structs")
# Line coverage counts every block, if/else arm and case arm; user coverage counts the cover
# property statements of the RTL and of the bound checkers.
COVERAGE_BUILD_ARGS = ("--coverage-line", "--coverage-user")
COVER_DIR = REPO_ROOT / "tests" / "accel_seq" / "cover"
TRUE_WORDS = ("1", "yes", "y", "on", "true", "enable")

# Compiler settings that would reach the generated C++ through Verilator's makefile.
COMPILER_FLAG_VARIABLES = (
    "CFLAGS",
    "CXXFLAGS",
    "CPPFLAGS",
    "OPT",
    "OPT_FAST",
    "OPT_SLOW",
    "OPT_GLOBAL",
)


def read_file_list(file_list: Path) -> list[Path]:
    """Return the sources named in a file list, each path relative to the list's folder.

    Lines may hold `//` comments and nested `-F other.f` lists; any other option is an error.
    """
    file_list = Path(file_list).resolve()
    if not file_list.is_file():
        raise FileNotFoundError(f"file list {file_list} does not exist")
    sources: list[Path] = []
    tokens: list[str] = []
    for line in file_list.read_text().splitlines():
        tokens.extend(line.split("//", 1)[0].split())
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-F", "-f"):
            if index + 1 >= len(tokens):
                raise ValueError(f"{file_list}: {token} without a file name")
            sources.extend(read_file_list(file_list.parent / tokens[index + 1]))
            index += 2
            continue
        if token.startswith(("-", "+")):
            raise ValueError(f"{file_list}: option {token!r} is not supported in a file list")
        source = (file_list.parent / token).resolve()
        if not source.is_file():
            raise FileNotFoundError(f"{file_list}: source {token} ({source}) does not exist")
        sources.append(source)
        index += 1
    if not sources:
        raise ValueError(f"file list {file_list} names no source")
    return sources


def seed_number(seed_name: str) -> int:
    """Turn a readable seed name into a nonzero 31-bit seed."""
    return (zlib.crc32(seed_name.encode()) & 0x7FFFFFFF) or 1


def rtl_override() -> Path | None:
    """Return the folder named by IVORY_RTL_DIR, or None when the variable is unset."""
    value = os.environ.get("IVORY_RTL_DIR", "").strip()
    if not value:
        return None
    folder = Path(value).resolve()
    if not folder.is_dir():
        raise FileNotFoundError(f"IVORY_RTL_DIR {value} is not a folder")
    return folder


def sim_build_root() -> Path:
    """Return the folder that holds the build folders (IVORY_SIM_BUILD_ROOT or build/sim)."""
    value = os.environ.get("IVORY_SIM_BUILD_ROOT", "").strip()
    return Path(value).resolve() if value else SIM_BUILD_ROOT


def _relocate(source: Path) -> Path:
    """Map a design source under rtl/ into the IVORY_RTL_DIR copy, when one is named."""
    override = rtl_override()
    if override is None:
        return source
    try:
        relative = source.resolve().relative_to(RTL_ROOT)
    except ValueError:
        return source
    moved = override / relative
    if not moved.is_file():
        raise FileNotFoundError(f"source {source} has no copy {moved} under IVORY_RTL_DIR")
    return moved


def _resolve(path: str | os.PathLike) -> Path:
    candidate = Path(path)
    if not candidate.is_absolute():
        candidate = REPO_ROOT / candidate
    candidate = candidate.resolve()
    if not candidate.is_file():
        raise FileNotFoundError(f"source {path} ({candidate}) does not exist")
    return _relocate(candidate)


def coverage_enabled() -> bool:
    """True when IVORY_COVERAGE asks for a coverage build."""
    value = os.environ.get("IVORY_COVERAGE", "").strip().lower()
    if value in ("", "0"):
        return False
    if value != "1":
        raise ValueError(f"IVORY_COVERAGE is {value!r}: set it to 1 or leave it unset")
    return True


def bound_checkers(design: Iterable[Path]) -> list[Path]:
    """The cover checkers whose `bind` target is a module of this build (one module per file,
    named as the file)."""
    modules = {Path(source).stem for source in design}
    checkers = []
    for checker in sorted(COVER_DIR.glob("*.sv")):
        match = re.search(r"^\s*bind\s+(\w+)", checker.read_text(), re.MULTILINE)
        if match is None:
            raise ValueError(f"cover checker {checker} holds no bind statement")
        if match.group(1) in modules:
            checkers.append(checker)
    return checkers


def _use_object_cache() -> None:
    """Send the model's C++ compiles through ccache, when it is on PATH and the caller has not
    chosen. The cache keys on the compiler, its flags and every byte of the preprocessed
    source, so a hit gives the object file the compiler would have written."""
    if "OBJCACHE" in os.environ or shutil.which("ccache") is None:
        return
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", str(OBJECT_CACHE_DIR))


@contextmanager
def _address_space_limit(limit: int | None) -> Iterator[None]:
    """Cap this process's address space (RLIMIT_AS) at `limit` bytes, or at the hard limit where
    that is lower, and restore the soft limit afterwards; None leaves it as it is. Verilator and
    the simulation inherit the cap, so a run that grows without bound fails with an allocation
    error instead of exhausting the machine's memory."""
    if limit is None:
        yield
        return
    soft, hard = resource.getrlimit(resource.RLIMIT_AS)
    capped = limit if hard == resource.RLIM_INFINITY else min(hard, limit)
    resource.setrlimit(resource.RLIMIT_AS, (capped, hard))
    try:
        yield
    finally:
        resource.setrlimit(resource.RLIMIT_AS, (soft, hard))


def _check_compiler_flags() -> None:
    for variable in COMPILER_FLAG_VARIABLES:
        if "-march=native" in os.environ.get(variable, ""):
            raise RuntimeError(
                f"{variable} holds -march=native; gcc miscompiles the model under it on some hosts"
            )


def check_results(results_file: Path) -> tuple[int, list[str]]:
    """Return the number of cocotb tests in a results file and the names of those not passed.

    A skipped test counts as not passed: a check that cannot run fails.
    """
    if not results_file.is_file():
        raise AssertionError(
            f"no results file {results_file}: the simulation ended before cocotb wrote it"
        )
    root = ElementTree.parse(results_file).getroot()
    total = 0
    not_passed: list[str] = []
    for testcase in root.iter("testcase"):
        total += 1
        for outcome in ("failure", "error", "skipped"):
            if testcase.find(outcome) is not None:
                not_passed.append(f"{testcase.get('name')} ({outcome})")
                break
    return total, not_passed


def run(
    toplevel: str,
    test_module: str,
    build_name: str,
    seed_name: str,
    extra_sources: Iterable[str | os.PathLike] = (),
    parameters: Mapping[str, object] | None = None,
    defines: Mapping[str, object] | None = None,
    testcase: str | list[str] | None = None,
    plusargs: Iterable[str] = (),
    sources: Iterable[str | os.PathLike] | None = None,
    file_list: str | os.PathLike = FILE_LIST,
    tests_dir: str | os.PathLike = TESTS_DIR,
    address_space_limit: int | None = None,
) -> Path:
    """Build `toplevel` in build/sim/<build_name> and run the cocotb tests of `test_module`.

    `address_space_limit` (bytes) caps the address space of the build and the simulation
    (_address_space_limit()); None, the default, sets no cap.

    Raises AssertionError when the simulation fails, when any cocotb test fails, errors or
    is skipped, or when no test ran. Returns the results file.
    """
    if not re.fullmatch(r"[A-Za-z0-9_.-]+", build_name) or build_name.startswith("."):
        raise ValueError(f"build_name {build_name!r} must be a plain folder name")
    if shutil.which("verilator") is None:
        raise RuntimeError("verilator is not on PATH")
    _check_compiler_flags()
    _use_object_cache()

    if sources is None:
        design = [_relocate(source) for source in read_file_list(_resolve(file_list))]
    else:
        design = [_resolve(source) for source in sources]
    design += [_resolve(source) for source in extra_sources]
    coverage = coverage_enabled()
    build_args = list(BUILD_ARGS)
    if coverage:
        design += bound_checkers(design)
        build_args += COVERAGE_BUILD_ARGS

    seed = seed_number(seed_name)
    print(f"simrun: {build_name}: seed name '{seed_name}' is seed {seed}")

    # Same reading of WAVES as the cocotb runner's, which also acts on it.
    waves = os.environ.get("WAVES", "").strip().lower() in TRUE_WORDS
    build_dir = sim_build_root() / build_name
    build_dir.mkdir(parents=True, exist_ok=True)
    tests_folder = str(Path(tests_dir).resolve())
    if tests_folder not in sys.path:
        sys.path.insert(0, tests_folder)

    # One build folder serves one run at a time; a second user of the same name fails
    # instead of overwriting the model under a running simulation.
    with open(build_dir / ".simrun.lock", "w") as lock, _address_space_limit(address_space_limit):
        try:
            fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except BlockingIOError as error:
            raise RuntimeError(
                f"build folder {build_dir} is in use: give each run() call its own build_name"
            ) from error

        runner = get_runner("verilator")
        # With waves the runner adds --trace (VCD); --trace-fst next to it makes Verilator
        # write FST, and the run's --trace switch then opens dump.fst.
        runner.build(
            sources=design,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            build_args=build_args + (list(WAVE_BUILD_ARGS) if waves else []),
            parameters=dict(parameters or {}),
            defines=dict(defines or {}),
            timescale=TIMESCALE,
            waves=waves,
        )

        results_file = build_dir / f"{seed_name}.results.xml"
        coverage_file = build_dir / f"{seed_name}.coverage.dat"
        coverage_plusargs = []
        if coverage:
            coverage_file.unlink(missing_ok=True)
            coverage_plusargs = [f"+verilator+coverage+file+{coverage_file}"]
        simulator_error: BaseException | None = None
        try:
            runner.test(
                test_module=test_module,
                hdl_toplevel=toplevel,
                build_dir=build_dir,
                testcase=testcase,
                seed=seed,
                plusargs=[
                    "+verilator+rand+reset+2",
                    f"+verilator+seed+{seed}",
                    *coverage_plusargs,
                    *plusargs,
                ],
                results_xml=str(results_file),
                timescale=TIMESCALE,
                waves=waves,
            )
        except (RuntimeError, SystemExit) as error:
            # A simulator that stops (a failed assertion calls $stop) or a failed cocotb test
            # ends the runner with an exception; read what the results file says first.
            simulator_error = error

    total, not_passed = check_results(results_file)
    if not_passed:
        raise AssertionError(
            f"{len(not_passed)} of {total} cocotb tests did not pass: {', '.join(not_passed)}"
            f" (results in {results_file})"
        )
    if total == 0:
        raise AssertionError(f"no cocotb test ran (results in {results_file})")
    if simulator_error is not None:
        raise AssertionError(f"simulation failed: {simulator_error!r}")
    if coverage and not coverage_file.is_file():
        raise AssertionError(f"coverage build wrote no coverage file {coverage_file}")
    return results_file
