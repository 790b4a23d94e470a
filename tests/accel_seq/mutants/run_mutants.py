"""Mutation run of the SPI sequencer: plant each fault of mutants.tsv in a copy of rtl/ and
run the one test named for it, which must fail by a check, an assertion or its watchdog.

`run_mutants.py candidates` lists the lines faults are drawn from (file:line:text).
`run_mutants.py [--jobs N] [--only ID,...]` runs the table; it fails on any row that is
neither killed, proved equivalent nor waived, on a fault that does not apply or does not
build, and on a test that does not pass on the unmutated design. A row whose verdict reads
"equivalent: <reason>" is not simulated: eqy must prove the mutated unit equivalent to the
unmutated one (default configuration, synthesis view), or the row fails.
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
from xml.etree import ElementTree

REPO = Path(__file__).resolve().parents[3]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
BUILD = REPO / "build" / "mutants"
ROWS = 30
COLUMNS = ("id", "draw", "file", "line", "class", "old", "new", "test", "verdict")
# A test that takes this many times its unmutated run time (and at least the floor) is
# stopped: a wall-clock time-out is no kill.
TIMEOUT_FACTOR = 4
TIMEOUT_FLOOR_S = 600
# Failure text simrun raises when a cocotb test fails (a check, a bench watchdog, or the
# simulator stopped by an assertion); any other failure (a build error, a missing file) is
# no kill.
KILL_PATTERNS = ("cocotb tests did not pass", "simulation failed")
# A failed concurrent assertion stops Verilator at once, sometimes before cocotb writes its
# results; the simulator's own message then tells the kill.
ASSERTION_FAILED = re.compile(r"%Error: (\S+:\d+: Assertion failed in .*)")
EQUIVALENT = "equivalent: "
WAIVED = "waived: "
# eqy's last lines when every partition is proved.
EQY_PROVED = "Successfully proved designs equivalent"
EQY_TIMEOUT_S = 1800
PACKAGE = Path("rtl") / "accel_seq" / "ivory_accel_pkg.sv"
# One partition for the whole unit (merge *): eqy's default of one partition per matched net
# spends far longer starting provers than proving (about 3,000 of them for ivory_csr).
EQY_CONFIG = """[gold]
read_slang {gold_pkg} {gold} --top {top}
prep -top {top}

[gate]
read_slang {gate_pkg} {gate} --top {top}
prep -top {top}

[partition *]
merge *

[strategy sat]
use sat
depth 1
"""

# ---------------------------------------------------------------------------------------------
# Candidate lines
# ---------------------------------------------------------------------------------------------

DECLARATION_WORDS = {
    "localparam", "parameter", "logic", "typedef", "input", "output", "inout", "module",
    "import", "function", "genvar", "wire", "reg", "int", "bit", "#(",
}
# A declaration of a named type: `type [dims] name [dims];`.
TYPED_DECLARATION = re.compile(r"^[A-Za-z_]\w*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*;$")
# A function's last line that only passes on the local built above it.
RETURN_LOCAL = re.compile(r"^return [A-Za-z_]\w*;$")
# An instance header: `module_name #(` or `module_name u_name (`.
INSTANCE = re.compile(r"^[A-Za-z_]\w*\s+(#\(|[A-Za-z_]\w*\s*\()$")
STRUCTURE = re.compile(
    r"^(begin|end|endcase|endfunction|endmodule|else|end else|else begin|end else begin|"
    r"default:\s*(begin|;)|always_comb begin|always_ff\b.*\bbegin|\)|\);|\(|\{|\}|\};|"
    r"\) [A-Za-z_]\w* \()$"
)


def design_files() -> list[Path]:
    units = sorted(
        path for path in (REPO / "rtl" / "accel_seq").glob("*.sv")
        if not path.name.endswith("_pkg.sv")
    )
    return units + sorted((REPO / "rtl" / "common").glob("*.sv"))


def code_of(line: str) -> str:
    return line.split("//", 1)[0].strip()


def candidate_lines(path: Path) -> list[tuple[int, str]]:
    """Lines of `path` that hold functional code: statements, conditions, case labels, loop
    headers and their continuation lines. Left out: comments, blank lines, declarations,
    port and parameter lists, instance connections, `return name;` lines, lint sinks
    (unused_*), elaboration-time checks ($error and the generate if guarding it), and
    everything inside `ifndef SYNTHESIS.
    """
    lines = path.read_text().splitlines()
    codes = [code_of(line) for line in lines]
    picked: list[tuple[int, str]] = []
    skip_depth = 0
    in_excluded = False
    in_typedef = False
    for index, code in enumerate(codes):
        if code.startswith("`ifndef SYNTHESIS") or (skip_depth and code.startswith("`if")):
            skip_depth += 1
            continue
        if skip_depth:
            if code.startswith("`endif"):
                skip_depth -= 1
            continue
        if not code:
            continue
        if in_typedef:
            in_typedef = not (code.startswith("}") and code.endswith(";"))
            continue
        if in_excluded:
            in_excluded = not code.endswith(";")
            continue
        if code.startswith("typedef") and code.endswith("{"):
            in_typedef = True
            continue
        next_code = next((later for later in codes[index + 1:] if later), "")
        first_word = code.split()[0]
        excluded = (
            first_word in DECLARATION_WORDS
            or (TYPED_DECLARATION.match(code) and first_word != "return")
            or RETURN_LOCAL.match(code)
            or INSTANCE.match(code)
            or code.startswith(".")
            or "unused_" in code
            or "$error" in code
            or (first_word.startswith("if") and "$error" in next_code)
        )
        if excluded:
            in_excluded = not code.endswith((";", "begin")) and not code.startswith(".")
            continue
        if STRUCTURE.match(code):
            continue
        picked.append((index + 1, lines[index]))
    return picked


def print_candidates() -> None:
    for path in design_files():
        for number, text in candidate_lines(path):
            print(f"{path.relative_to(REPO)}:{number}:{text}")


# ---------------------------------------------------------------------------------------------
# Table
# ---------------------------------------------------------------------------------------------


def read_table() -> list[dict[str, str]]:
    rows = []
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            if tuple(fields) != COLUMNS:
                raise SystemExit(f"{TABLE}:{number}: header must be {' '.join(COLUMNS)}")
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{TABLE}:{number}: {len(fields)} fields, {len(COLUMNS)} wanted")
        row = dict(zip(COLUMNS, fields))
        if row["class"] not in ("control", "data"):
            raise SystemExit(f"{TABLE}:{number}: class must be control or data")
        if row["verdict"] != "kill" and not row["verdict"].startswith((WAIVED, EQUIVALENT)):
            raise SystemExit(f"{TABLE}:{number}: verdict must be kill, '{EQUIVALENT}<reason>' or"
                             f" '{WAIVED}<reason>'")
        if row["old"] == row["new"]:
            raise SystemExit(f"{TABLE}:{number}: new text equals old text")
        rows.append(row)
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        raise SystemExit(f"{TABLE}: duplicate ids")
    return rows


# ---------------------------------------------------------------------------------------------
# Runs
# ---------------------------------------------------------------------------------------------


def run_test(node: str, rtl_dir: Path, work: Path, timeout_s: float | None) -> tuple[str, float, str]:
    """Run one pytest node against `rtl_dir`. Returns (outcome, seconds, failure text), the
    outcome being passed, failed, timeout or error (pytest itself did not report)."""
    # A fresh build every time: the baseline's time, which sets the mutants' time-out,
    # then includes the build as theirs does.
    shutil.rmtree(work / "sim", ignore_errors=True)
    work.mkdir(parents=True, exist_ok=True)
    junit = work / "junit.xml"
    junit.unlink(missing_ok=True)
    env = dict(os.environ, TMPDIR="/tmp", IVORY_RTL_DIR=str(rtl_dir),
               IVORY_SIM_BUILD_ROOT=str(work / "sim"))
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "-o", "addopts=",
               "--strict-markers", f"--junitxml={junit}", node]
    start = time.monotonic()
    with open(work / "pytest.log", "w") as log:
        try:
            subprocess.run(command, cwd=REPO, env=env, stdout=log, stderr=subprocess.STDOUT,
                           stdin=subprocess.DEVNULL, timeout=timeout_s, check=False)
        except subprocess.TimeoutExpired:
            return "timeout", time.monotonic() - start, ""
    seconds = time.monotonic() - start
    if not junit.is_file():
        return "error", seconds, "pytest wrote no report"
    cases = list(ElementTree.parse(junit).getroot().iter("testcase"))
    if len(cases) != 1:
        return "error", seconds, f"{len(cases)} test cases reported for one node"
    for tag in ("failure", "error", "skipped"):
        element = cases[0].find(tag)
        if element is not None:
            text = (element.get("message") or "") + "\n" + (element.text or "")
            return ("failed" if tag == "failure" else tag), seconds, text
    return "passed", seconds, ""


def lint_copy(rtl_dir: Path, work: Path) -> str:
    """Build check of a mutated copy: Verilator parses and elaborates the top. Returns the
    error text, empty when it builds."""
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-F", str(rtl_dir / "accel_seq" / "accel_seq.f"), "--top-module", "ivory_accel_seq"]
    result = subprocess.run(command, cwd=work, capture_output=True, text=True, check=False)
    return "" if result.returncode == 0 else (result.stdout + result.stderr).strip()


def plant(row: dict[str, str]) -> tuple[Path, str]:
    """Copy rtl/ for one row and apply its fault. Returns the copy and an error text."""
    work = BUILD / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    rtl_dir = work / "rtl"
    shutil.copytree(REPO / "rtl", rtl_dir)
    target = rtl_dir / Path(row["file"]).relative_to("rtl")
    lines = target.read_text().split("\n")
    hits = [index for index, line in enumerate(lines) if line == row["old"]]
    if len(hits) != 1:
        return rtl_dir, f"old text occurs {len(hits)} times in {row['file']}"
    lines[hits[0]] = row["new"]
    target.write_text("\n".join(lines))
    return rtl_dir, ""


def prove_equivalent(row: dict[str, str], rtl_dir: Path) -> tuple[str, str]:
    """eqy on the row's unit: the unmutated file (gold) against the mutated copy (gate)."""
    work = rtl_dir.parent
    relative = Path(row["file"]).relative_to("rtl")
    config = work / "equivalence.eqy"
    config.write_text(EQY_CONFIG.format(
        gold_pkg=REPO / PACKAGE, gold=REPO / row["file"], gate_pkg=rtl_dir / PACKAGE.relative_to("rtl"),
        gate=rtl_dir / relative, top=relative.stem))
    log_file = work / "eqy.log"
    start = time.monotonic()
    env = dict(os.environ, TMPDIR="/tmp")
    with open(log_file, "w") as log:
        try:
            result = subprocess.run(["eqy", "-f", "-d", str(work / "eqy"), str(config)], cwd=work, env=env,
                                    stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                    timeout=EQY_TIMEOUT_S, check=False, start_new_session=True)
        except subprocess.TimeoutExpired:
            return "not proved", f"eqy time-out after {EQY_TIMEOUT_S} s ({log_file})"
    seconds = time.monotonic() - start
    if result.returncode == 0 and EQY_PROVED in log_file.read_text(errors="replace"):
        return "equivalent", f"eqy proved {relative.stem} equivalent in {seconds:.0f} s ({log_file})"
    return "not proved", f"eqy rc {result.returncode} after {seconds:.0f} s ({log_file})"


def run_mutant(row: dict[str, str], baseline_s: float) -> tuple[str, str]:
    """Returns (verdict, detail): killed, survived, equivalent, or no kill with its reason."""
    rtl_dir, error = plant(row)
    if error:
        return "bad row", error
    if row["verdict"].startswith(EQUIVALENT):
        return prove_equivalent(row, rtl_dir)
    error = lint_copy(rtl_dir, rtl_dir.parent)
    if error:
        return "no build", error.splitlines()[0]
    timeout_s = max(TIMEOUT_FACTOR * baseline_s, TIMEOUT_FLOOR_S)
    outcome, seconds, text = run_test(row["test"], rtl_dir, rtl_dir.parent, timeout_s)
    if outcome == "passed":
        return "survived", f"{seconds:.0f} s"
    if outcome == "timeout":
        return "no kill", f"wall-clock time-out after {timeout_s:.0f} s"
    if outcome == "failed" and any(pattern in text for pattern in KILL_PATTERNS):
        reason = next(line for line in text.splitlines() if line.strip())[:150]
        return "killed", f"{seconds:.0f} s: {reason}"
    assertion = ASSERTION_FAILED.search((rtl_dir.parent / "pytest.log").read_text(errors="replace"))
    if outcome == "failed" and assertion:
        return "killed", f"{seconds:.0f} s: {assertion.group(1)[:150]}"
    return "no kill", f"{outcome}: {text.strip().splitlines()[0][:150] if text.strip() else ''}"


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("command", nargs="?", default="run", choices=("run", "candidates"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", default="", help="comma-separated ids")
    args = parser.parse_args()
    if args.command == "candidates":
        print_candidates()
        return 0
    if shutil.which("verilator") is None:
        print("run_mutants: verilator is not on PATH", file=sys.stderr)
        return 1
    rows = read_table()
    if any(row["verdict"].startswith(EQUIVALENT) for row in rows) and shutil.which("eqy") is None:
        print("run_mutants: eqy is not on PATH (the table has rows to prove equivalent)", file=sys.stderr)
        return 1
    classes = [row["class"] for row in rows]
    if len(rows) != ROWS or classes.count("control") != ROWS // 2:
        print(f"run_mutants: the table must hold {ROWS} rows, half of them control", file=sys.stderr)
        return 1
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
        if len(rows) != len(wanted):
            print("run_mutants: --only names an id not in the table", file=sys.stderr)
            return 1
    jobs = max(1, min(args.jobs, os.cpu_count() or 1))
    start = time.monotonic()
    BUILD.mkdir(parents=True, exist_ok=True)

    # The unmutated design must pass every test used, or its kills mean nothing.
    tests = sorted({row["test"] for row in rows})
    with ThreadPoolExecutor(jobs) as pool:
        baseline = dict(zip(tests, pool.map(
            lambda node: run_test(node, REPO / "rtl", BUILD / "baseline" / re.sub(
                r"[^A-Za-z0-9_.-]", "_", node), None), tests)))
    failed_baseline = [node for node, (outcome, _, _) in baseline.items() if outcome != "passed"]
    for node, (outcome, seconds, _) in baseline.items():
        print(f"baseline {outcome:8} {seconds:5.0f} s  {node}")
    if failed_baseline:
        print(f"run_mutants: {len(failed_baseline)} tests fail on the unmutated design")
        return 1

    # Longest first, so the slowest one does not start last; an eqy proof takes minutes.
    rows.sort(key=lambda row: (not row["verdict"].startswith(EQUIVALENT), -baseline[row["test"]][1]))
    with ThreadPoolExecutor(jobs) as pool:
        results = list(pool.map(lambda row: run_mutant(row, baseline[row["test"]][1]), rows))

    failures = 0
    counts: dict[str, int] = {}
    for row, (verdict, detail) in sorted(zip(rows, results), key=lambda item: item[0]["id"]):
        waived = row["verdict"].startswith(WAIVED)
        proved = row["verdict"].startswith(EQUIVALENT) and verdict == "equivalent"
        ok = verdict == "killed" or proved or (waived and verdict in ("survived", "no kill"))
        failures += not ok
        counts[verdict] = counts.get(verdict, 0) + 1
        note = f" [{row['verdict']}]" if row["verdict"] != "kill" else ""
        print(f"{row['id']:4} {row['class']:7} {verdict:8} {row['test']}: {detail}{note}")
    waivers = sum(row["verdict"].startswith(WAIVED) for row in rows)
    summary = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
    print(f"mutants: {len(rows)} run, {summary}; {waivers} waived in the table; "
          f"{time.monotonic() - start:.0f} s with {jobs} jobs")
    if waivers > 2:
        print("run_mutants: more than two waivers")
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
