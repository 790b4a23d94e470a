"""Run SymbiYosys proofs in parallel and fail unless every one is proved.

Each .sby file named on the command line runs as `sby -f FILE -d BUILD/NAME` from the
repository root (the files' [files] paths are relative to it). A proof passes only when its
[options] say `mode prove`, sby exits 0, its status file reads PASS and its log ends in
DONE (PASS) and the model it proved holds at least one assertion; a BMC-only run, UNKNOWN,
FAIL, ERROR, a time-out, a missing file or a model without assertions fails.
"""

from __future__ import annotations

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[3]
DONE_PASS = re.compile(r"DONE \(PASS, rc=0\)\s*$")
INDUCTION_STEP = re.compile(r"Trying induction in step (\d+)")
# An assertion cell of the prepared model sby writes (model/design_prep.il).
ASSERT_CELL = re.compile(r"^\s*cell \$assert\b", re.MULTILINE)


def options_of(sby_file: Path) -> dict[str, str]:
    """Return the [options] section of an .sby file; tasks are refused (one proof per file)."""
    options: dict[str, str] = {}
    section = ""
    for raw_line in sby_file.read_text().splitlines():
        line = raw_line.split("#", 1)[0].strip()
        if not line:
            continue
        match = re.fullmatch(r"\[([^\]]+)\]", line)
        if match:
            section = match.group(1).strip()
            if section == "tasks":
                raise ValueError(f"{sby_file}: [tasks] is not supported, one proof per file")
            continue
        if section == "options":
            key, _, value = line.partition(" ")
            options[key] = value.strip()
    return options


def engine_detail(log_text: str, engines: str) -> str:
    """The engine and, for k-induction, the deepest induction step the log reports."""
    steps = [int(step) for step in INDUCTION_STEP.findall(log_text)]
    if steps:
        return f"{engines}, induction depth {max(steps)}"
    return engines


def engines_of(sby_file: Path) -> str:
    engines = []
    section = ""
    for raw_line in sby_file.read_text().splitlines():
        line = raw_line.split("#", 1)[0].strip()
        match = re.fullmatch(r"\[([^\]]+)\]", line)
        if match:
            section = match.group(1).strip()
        elif section == "engines" and line:
            engines.append(line)
    return "; ".join(engines) or "no engine"


def assertion_count(work_dir: Path) -> int:
    """Assertions in the model sby proved; 0 when the prepared model is missing."""
    model = work_dir / "model" / "design_prep.il"
    return len(ASSERT_CELL.findall(model.read_text(errors="replace"))) if model.is_file() else 0


def run_proof(sby_file: Path, build_root: Path, timeout_s: int) -> tuple[str, bool, float, str]:
    """Run one proof; return its name, whether it passed, its wall time and a detail."""
    name = sby_file.stem
    started = time.monotonic()
    try:
        options = options_of(sby_file)
    except (OSError, ValueError) as error:
        return name, False, 0.0, str(error)
    if options.get("mode") != "prove":
        return name, False, 0.0, f"mode is {options.get('mode', 'not set')!r}, not prove"
    work_dir = build_root / name
    command = ["sby", "-f", str(sby_file), "-d", str(work_dir)]
    log_file = build_root / f"{name}.log"
    environment = dict(os.environ, TMPDIR="/tmp")
    try:
        with open(log_file, "w") as log:
            result = subprocess.run(
                command,
                cwd=REPO_ROOT,
                stdout=log,
                stderr=subprocess.STDOUT,
                timeout=timeout_s,
                env=environment,
                start_new_session=True,
            )
        return_code = result.returncode
    except subprocess.TimeoutExpired:
        return name, False, time.monotonic() - started, f"time-out after {timeout_s} s"
    elapsed = time.monotonic() - started
    log_text = log_file.read_text(errors="replace")
    status_file = work_dir / "status"
    status = status_file.read_text().split()[0] if status_file.is_file() else "no status file"
    lines = log_text.strip().splitlines()
    done_pass = bool(lines) and DONE_PASS.search(lines[-1]) is not None
    assertions = assertion_count(work_dir)
    passed = return_code == 0 and status == "PASS" and done_pass and assertions > 0
    detail = f"{engine_detail(log_text, engines_of(sby_file))}, {assertions} assertions"
    if not passed:
        detail = f"sby rc {return_code}, status {status}, {assertions} assertions in the model; log {log_file}"
    return name, passed, elapsed, detail


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("sby_files", nargs="*", type=Path)
    parser.add_argument("--build", type=Path, default=REPO_ROOT / "build" / "formal")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per proof")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("formal: sby not found on PATH", file=sys.stderr)
        return 1
    if not args.sby_files:
        print("formal: no .sby file given (tests/*/formal/*.sby is empty)", file=sys.stderr)
        return 1
    sby_files = [path if path.is_absolute() else REPO_ROOT / path for path in args.sby_files]
    names = [path.stem for path in sby_files]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        print(f"formal: proof names used twice: {', '.join(duplicates)}", file=sys.stderr)
        return 1
    missing = [str(path) for path in sby_files if not path.is_file()]
    if missing:
        print(f"formal: missing: {', '.join(missing)}", file=sys.stderr)
        return 1

    build_root = args.build if args.build.is_absolute() else REPO_ROOT / args.build
    build_root.mkdir(parents=True, exist_ok=True)
    jobs = max(1, min(args.jobs, len(sby_files)))
    print(f"formal: {len(sby_files)} proofs, {jobs} at a time, logs in {build_root}")
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_proof, path, build_root, args.timeout) for path in sby_files]
        results = []
        for future in futures:
            name, passed, elapsed, detail = future.result()
            verdict = "PASS" if passed else "FAIL"
            print(f"{name:32s} {verdict}  {elapsed:7.1f} s  {detail}", flush=True)
            results.append(passed)
    failed = results.count(False)
    print(f"formal: {len(results) - failed} of {len(results)} proofs PASS in prove mode")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
