"""Build the layout flow's ivory_accel_seq netlist with the kit's cell models on Icarus
(-gno-specify) and run one cocotb test of gl_bench.py; exit 1 unless it passed.

usage: run_gl.py NETLIST TEST [SEED_NAME]
"""

from __future__ import annotations

import os
import shutil
import sys
from pathlib import Path

GATE_DIR = Path(__file__).resolve().parent
TESTS_DIR = GATE_DIR.parent
REPO_ROOT = TESTS_DIR.parents[1]
sys.path[:0] = [str(REPO_ROOT / "tests" / "common"), str(TESTS_DIR), str(GATE_DIR)]

import simrun  # noqa: E402
from cocotb_tools.runner import get_runner  # noqa: E402

TOPLEVEL = "ivory_accel_seq"
CELL_MODELS = ("sg13g2_stdcell.v", "sg13g2_udp.v")


def fail(message: str) -> int:
    print(f"error: {message}", file=sys.stderr)
    return 1


def main(argv: list[str]) -> int:
    if len(argv) not in (3, 4):
        return fail(__doc__.strip().splitlines()[-1])
    netlist = Path(argv[1]).resolve()
    test = argv[2]
    seed_name = argv[3] if len(argv) == 4 else "gate_level"
    if not netlist.is_file():
        return fail(f"no netlist {netlist}: run make pnr first, or name one with GL_NETLIST=")
    pdk_root = os.environ.get("PDK_ROOT", "")
    cells_dir = Path(pdk_root) / "ihp-sg13g2" / "libs.ref" / "sg13g2_stdcell" / "verilog"
    cells = [cells_dir / name for name in CELL_MODELS]
    missing = [str(cell) for cell in cells if not cell.is_file()]
    if not pdk_root or missing:
        return fail(f"cell models not found (PDK_ROOT={pdk_root!r}): {', '.join(missing)}")
    if shutil.which("iverilog") is None:
        return fail("iverilog not on PATH")

    build_dir = REPO_ROOT / "build" / "gl" / test
    build_dir.mkdir(parents=True, exist_ok=True)
    results = build_dir / f"{seed_name}.results.xml"
    results.unlink(missing_ok=True)
    print(f"gate level: {test} on {netlist}, seed name '{seed_name}'", flush=True)
    os.environ["PYTHONPATH"] = os.pathsep.join(
        [str(GATE_DIR), str(TESTS_DIR), str(REPO_ROOT / "tests" / "common")]
        + ([os.environ["PYTHONPATH"]] if os.environ.get("PYTHONPATH") else [])
    )
    runner = get_runner("icarus")
    # Without specify blocks the cell models are zero-delay; their timing checks are the
    # layout's static timing analysis, not this run's.
    runner.build(
        sources=[*cells, netlist],
        hdl_toplevel=TOPLEVEL,
        build_dir=build_dir,
        build_args=["-gno-specify"],
        timescale=simrun.TIMESCALE,
        always=True,
    )
    try:
        runner.test(
            test_module="gl_bench",
            hdl_toplevel=TOPLEVEL,
            build_dir=build_dir,
            testcase=test,
            seed=simrun.seed_number(seed_name),
            results_xml=str(results),
            timescale=simrun.TIMESCALE,
        )
    except (RuntimeError, SystemExit) as error:
        print(f"simulation ended with {error!r}", file=sys.stderr)
    total, not_passed = simrun.check_results(results)
    if total == 0:
        return fail(f"no cocotb test ran (results in {results})")
    if not_passed:
        return fail(f"{', '.join(not_passed)} (results in {results})")
    print(f"gate level: {test} passed ({results})")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
