"""Merge the coverage files of a coverage run and check them against the targets.

Usage: coverage_report.py BUILD_ROOT

verilator_coverage merges every <seed>.coverage.dat under BUILD_ROOT/<build>/ into
BUILD_ROOT/merged.dat (and writes BUILD_ROOT/merged.info, its lcov form, for viewers). This
script reads merged.dat, sums each point over instances and builds, drops the lines of
exclusions.txt, and prints per RTL file and in total the line figure (lines spanned by a
block or branch point) and the branch figure (Verilator's if/else/elsif and ?: arms and case
items), then every cover property with its hit count. It fails when a unit or the total is
under 90 % lines or branches, when a cover property is never hit or never built, when a run
left no coverage file, when an exclusion matches nothing, or when a line of the tool's
output cannot be parsed.
"""

from __future__ import annotations

import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[3]
COVER_DIR = Path(__file__).resolve().parent
EXCLUSIONS = COVER_DIR / "exclusions.txt"
UNIT_GLOBS = ("rtl/accel_seq/*.sv", "rtl/common/*.sv")
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
SYNTHESIS_RULE = "ifndef SYNTHESIS"

# Coverage file: "C '<key><value>...' <count>", keys and values separated by \x01 and \x02.
DAT_POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER_LABEL = re.compile(r"\b(\w+)\s*:\s*cover\s+property\b")
COVER_ANY = re.compile(r"\bcover\s+property\b")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)
FUNCTION_SELECTOR = re.compile(r"^function (\w+)$")
ARM_SELECTOR = re.compile(r"^arm (.+)$")
GENERATE_SELECTOR = re.compile(r"^generate (\w+)$")


def repo_relative(path: str) -> str:
    """The point's source as a repository path; a design copy under IVORY_RTL_DIR maps to rtl/."""
    source = Path(path).resolve()
    override = os.environ.get("IVORY_RTL_DIR", "").strip()
    if override:
        try:
            return str(Path("rtl") / source.relative_to(Path(override).resolve()))
        except ValueError:
            pass
    try:
        return str(source.relative_to(REPO_ROOT))
    except ValueError:
        return str(source)


def parse_dat(path: Path, errors: list[str]) -> list[dict]:
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("# SystemC::Coverage"):
            continue
        match = DAT_POINT.match(line)
        if match is None:
            errors.append(f"{path}:{number}: cannot parse {line[:80]!r}")
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            key, sep, value = item.partition("\x02")
            if not sep:
                errors.append(f"{path}:{number}: field without a value {item!r}")
                continue
            fields[key] = value
        for key in ("f", "l", "t", "page"):
            if key not in fields:
                errors.append(f"{path}:{number}: point without {key!r}")
                break
        else:
            fields["file"] = repo_relative(fields["f"])
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def span_lines(point: dict) -> set[int]:
    """The source lines of a point: its S field ("12-14,17"), else its own line."""
    lines = set()
    for part in filter(None, point.get("S", "").split(",")):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ValueError(f"bad line span {point.get('S')!r}")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {int(point["l"])}


def design_points(points: list[dict]) -> dict[str, dict]:
    """Per RTL file: line -> hits (a line is hit when a point spanning it is), and the branch
    arms (if/else/elsif and ?: arms, case items) -> (line, hits), summed over instances and builds."""
    files: dict[str, dict] = defaultdict(lambda: {"lines": defaultdict(int), "arms": defaultdict(int)})
    for point in points:
        kind = point["t"]
        if kind not in ("line", "branch"):
            continue
        record = files[point["file"]]
        for line in span_lines(point):
            record["lines"][line] += point["count"]
        if kind == "branch" or point.get("o") == "case":
            record["arms"][(int(point["l"]), point.get("n", ""), point.get("o", ""))] += point["count"]
    return files


def left_out_lines(text: str, macro: str, defined: bool) -> set[int]:
    """Lines that a build with `macro` defined (or not) leaves out, and the directive lines."""
    excluded = set()
    # Per open conditional: (whether it tests the macro, whether its current branch is left out).
    stack: list[tuple[bool, bool]] = []
    for number, line in enumerate(text.splitlines(), 1):
        directive = re.match(r"\s*`(ifndef|ifdef|elsif|else|endif)\b\s*(\w*)", line)
        if directive:
            word, name = directive.groups()
            if word in ("ifndef", "ifdef"):
                tests_macro = name == macro
                stack.append((tests_macro, tests_macro and (word == "ifdef") != defined))
            elif word == "else" and stack:
                tests_macro, left_out = stack[-1]
                stack[-1] = (tests_macro, tests_macro and not left_out)
            elif word == "elsif" and stack:
                stack[-1] = (False, False)
            elif word == "endif" and stack:
                stack.pop()
            excluded.add(number)
        elif any(left_out for _, left_out in stack):
            excluded.add(number)
    return excluded


def synthesis_excluded_lines(text: str) -> set[int]:
    """Lines inside `ifndef SYNTHESIS (up to its `else or `endif) or in the `else of `ifdef SYNTHESIS."""
    return left_out_lines(text, "SYNTHESIS", defined=True)


def function_lines(text: str, name: str) -> set[int]:
    """The lines of function `name`, from its header to its endfunction."""
    lines = text.splitlines()
    for start, line in enumerate(lines):
        if re.search(rf"\bfunction\b.*\b{name}\s*\(", line):
            for end in range(start, len(lines)):
                if re.match(r"\s*endfunction\b", lines[end]):
                    return set(range(start + 1, end + 2))
    return set()


def arm_lines(text: str, header: str) -> set[int]:
    """The lines of the one case arm or block whose first line reads `header`, to its matching end."""
    lines = text.splitlines()
    starts = [index for index, line in enumerate(lines) if line.strip() == header]
    if len(starts) != 1:
        return set()
    depth = 0
    for index in range(starts[0], len(lines)):
        code = lines[index].split("//", 1)[0]
        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if depth <= 0:
            return set(range(starts[0] + 1, index + 2))
    return set()


def generate_lines(text: str, name: str) -> set[int]:
    """The lines of the one generate block labelled `name` (`begin : name`), to its matching end."""
    lines = text.splitlines()
    starts = [index for index, line in enumerate(lines)
              if re.search(rf"\bbegin\s*:\s*{name}\b", line.split("//", 1)[0])]
    if len(starts) != 1:
        return set()
    depth = 0
    for index in range(starts[0], len(lines)):
        code = lines[index].split("//", 1)[0]
        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if depth <= 0:
            return set(range(starts[0] + 1, index + 2))
    return set()


def unbuilt_blocks(errors: list[str]) -> dict[str, set[int]]:
    """Per RTL file, the lines of the generate blocks that exclusions.txt names as never
    elaborated by the SPI suite ("generate NAME"): their cover properties are not expected."""
    result: dict[str, set[int]] = defaultdict(set)
    for pattern, selector, _reason, _number in read_exclusions(errors):
        block = GENERATE_SELECTOR.match(selector)
        if not block:
            continue
        for unit in sorted(REPO_ROOT.glob(pattern)):
            result[str(unit.relative_to(REPO_ROOT))] |= generate_lines(unit.read_text(), block.group(1))
    return result


def read_exclusions(errors: list[str]) -> list[tuple[str, str, str, int]]:
    """Entries (file pattern, selector, reason, line number): selector is the synthesis rule,
    "function NAME", "arm FIRST LINE", or the exact text of the source lines to drop."""
    if not EXCLUSIONS.is_file():
        errors.append(f"exclusion list {EXCLUSIONS} is missing")
        return []
    entries = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or not all(parts):
            errors.append(f"{EXCLUSIONS.name}:{number}: want 'file pattern | source line | reason'")
            continue
        entries.append((parts[0], parts[1], parts[2], number))
    return entries


def excluded_lines(units: list[str], errors: list[str]) -> dict[str, set[int]]:
    result = {unit: set() for unit in units}
    for pattern, selector, _reason, number in read_exclusions(errors):
        matched = [unit for unit in units if fnmatch.fnmatch(unit, pattern)]
        if not matched:
            errors.append(f"{EXCLUSIONS.name}:{number}: {pattern} names no RTL file")
            continue
        for unit in matched:
            text = (REPO_ROOT / unit).read_text()
            if selector == SYNTHESIS_RULE:
                result[unit] |= synthesis_excluded_lines(text)
                continue
            block = GENERATE_SELECTOR.match(selector)
            if block:
                body = generate_lines(text, block.group(1))
                if not body:
                    errors.append(f"{EXCLUSIONS.name}:{number}: {unit} has no generate block {block.group(1)}")
                result[unit] |= body
                continue
            arm = ARM_SELECTOR.match(selector)
            if arm:
                body = arm_lines(text, arm.group(1))
                if not body:
                    errors.append(f"{EXCLUSIONS.name}:{number}: no single line of {unit} reads {arm.group(1)!r}")
                result[unit] |= body
                continue
            function = FUNCTION_SELECTOR.match(selector)
            if function:
                body = function_lines(text, function.group(1))
                if not body:
                    errors.append(f"{EXCLUSIONS.name}:{number}: {unit} has no function {function.group(1)}")
                result[unit] |= body
                continue
            hits = {n for n, source in enumerate(text.splitlines(), 1) if source.strip() == selector}
            if not hits:
                errors.append(f"{EXCLUSIONS.name}:{number}: no line of {unit} reads {selector!r}")
            result[unit] |= hits
    return result


def percent(hit: int, total: int) -> float:
    """Share hit; a unit without points (wiring only, or all excluded) meets any target."""
    return 100.0 * hit / total if total else 100.0


def figure(hit: int, total: int) -> str:
    return f"{hit:5}/{total:<5} {percent(hit, total):5.1f} %" if total else f"{'0/0':>11}   n/a  "


def expected_covers(errors: list[str]) -> dict[tuple[str, str], int]:
    """Every cover property in the RTL and the checkers: (file, label or "line N") -> line of `cover`.
    Left out: covers under `ifdef FORMAL, and those of the generate blocks exclusions.txt names."""
    expected = {}
    unbuilt = unbuilt_blocks(errors)
    sources = sorted(COVER_DIR.glob("*.sv"))
    for pattern in UNIT_GLOBS:
        sources += sorted(REPO_ROOT.glob(pattern))
    for source in sources:
        relative = str(source.relative_to(REPO_ROOT))
        # Comments blanked out, line breaks kept, so that only code is searched.
        text = COMMENT.sub(lambda match: re.sub(r"[^\n]", " ", match.group(0)), source.read_text())
        labels = {}
        for match in COVER_LABEL.finditer(text):
            labels[text.count("\n", 0, match.end()) + 1] = match.group(1)
        # Formal-only covers (under `ifdef FORMAL) are for SymbiYosys; no simulation builds them.
        formal_only = left_out_lines(text, "FORMAL", defined=False)
        for match in COVER_ANY.finditer(text):
            line = text.count("\n", 0, match.end()) + 1
            if line not in formal_only and line not in unbuilt.get(relative, set()):
                expected[(relative, labels.get(line, f"line {line}"))] = line
    return expected


def main(argv: list[str]) -> int:
    if len(argv) != 2:
        print(__doc__, file=sys.stderr)
        return 2
    root = Path(argv[1]).resolve()
    errors: list[str] = []

    results = sorted(root.glob("*/*.results.xml"))
    if not results:
        print(f"coverage: FAIL: no results file under {root}: no run to merge")
        return 1
    runs = []
    for result in results:
        coverage = result.with_name(result.name.removesuffix(".results.xml") + ".coverage.dat")
        if coverage.is_file():
            runs.append(coverage)
        else:
            errors.append(f"run {result} left no coverage file {coverage.name}")
    if not runs:
        print("coverage: FAIL: no coverage file")
        return 1
    # verilator_coverage skips lines it cannot read; each run's file is read here first.
    for run in runs:
        if not parse_dat(run, errors):
            errors.append(f"{run}: no coverage point")

    merged = root / "merged.dat"
    info = root / "merged.info"
    for command in (
        ["verilator_coverage", "--write", str(merged), *map(str, runs)],
        ["verilator_coverage", "--write-info", str(info), str(merged)],
    ):
        done = subprocess.run(command, capture_output=True, text=True)
        if done.returncode != 0 or not Path(command[2]).is_file():
            print(f"coverage: FAIL: {' '.join(command[:3])} ... ended with {done.returncode}:")
            print(done.stdout + done.stderr)
            return 1
    print(f"coverage: merged {len(runs)} coverage files of {len(results)} runs into {merged}")
    print(f"coverage: lcov form for viewers in {info} (the figures below come from {merged.name})")

    try:
        points = parse_dat(merged, errors)
        files = design_points(points)
    except ValueError as error:
        print(f"coverage: FAIL: {merged}: {error}")
        return 1
    units = sorted({str(path.relative_to(REPO_ROOT)) for pattern in UNIT_GLOBS for path in REPO_ROOT.glob(pattern)})
    dropped = excluded_lines(units, errors)

    print()
    print(f"{'unit':44} {'lines':>18} {'branches':>18}")
    totals = [0, 0, 0, 0]
    missed = {}
    for unit in units:
        if unit not in files:
            errors.append(f"{unit}: no coverage point in any run")
            print(f"{unit:44} {'no data':>18} {'no data':>18}")
            continue
        skip = dropped[unit]
        lines = {line: hits for line, hits in files[unit]["lines"].items() if line not in skip}
        arms = {arm: hits for arm, hits in files[unit]["arms"].items() if arm[0] not in skip}
        figures = [sum(1 for h in lines.values() if h), len(lines), sum(1 for h in arms.values() if h), len(arms)]
        totals = [total + value for total, value in zip(totals, figures)]
        line_pct, branch_pct = percent(figures[0], figures[1]), percent(figures[2], figures[3])
        print(f"{unit:44} {figure(*figures[:2])} {figure(*figures[2:])}")
        missed[unit] = (sorted(line for line, hits in lines.items() if not hits),
                        sorted(f"{line}:{kind}" for (line, _, kind), hits in arms.items() if not hits))
        if line_pct < LINE_TARGET:
            errors.append(f"{unit}: lines {line_pct:.1f} % under {LINE_TARGET:.0f} %")
        if branch_pct < BRANCH_TARGET:
            errors.append(f"{unit}: branches {branch_pct:.1f} % under {BRANCH_TARGET:.0f} %")
    line_pct, branch_pct = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    print(f"{'total':44} {figure(*totals[:2])} {figure(*totals[2:])}")
    if line_pct < LINE_TARGET:
        errors.append(f"total: lines {line_pct:.1f} % under {LINE_TARGET:.0f} %")
    if branch_pct < BRANCH_TARGET:
        errors.append(f"total: branches {branch_pct:.1f} % under {BRANCH_TARGET:.0f} %")

    print()
    for unit, (missed_lines, missed_arms) in missed.items():
        if missed_lines or missed_arms:
            print(f"not hit {unit}: lines {missed_lines}; branch arms {missed_arms}")

    # Cover properties: every one found in the sources, and every user point in the data.
    hits: dict[tuple[str, str], int] = defaultdict(int)
    lines_of: dict[tuple[str, str], int] = {}
    for point in points:
        if point["t"] != "user":
            continue
        # Verilator names an unlabelled cover property "cover"; its line tells them apart.
        name = point.get("o", "")
        if name in ("", "cover"):
            name = f"line {point['l']}"
        key = (point["file"], name)
        hits[key] += point["count"]
        lines_of[key] = int(point["l"])
    expected = expected_covers(errors)
    print()
    print(f"{'cover point':72} {'hits':>10}")
    shown = set()
    for (file, label), line in sorted(expected.items(), key=lambda item: (item[0][0], item[1])):
        key = (file, label)
        if key not in hits:
            errors.append(f"cover {file}:{line} {label}: in no coverage file (never built)")
            print(f"{file + ':' + label:72} {'not built':>10}")
            continue
        shown.add(key)
        print(f"{file + ':' + label:72} {hits[key]:10}")
        if hits[key] == 0:
            errors.append(f"cover {file}:{line} {label}: never hit")
    for key in sorted(set(hits) - shown):
        print(f"{key[0] + ':' + key[1]:72} {hits[key]:10}")
        if hits[key] == 0:
            errors.append(f"cover {key[0]}:{lines_of[key]} {key[1]}: never hit")

    print()
    if errors:
        print(f"coverage: FAIL ({len(errors)} problems)")
        for error in errors:
            print(f"  {error}")
        return 1
    print(f"coverage: PASS: lines {line_pct:.1f} %, branches {branch_pct:.1f} %, every cover point hit")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
