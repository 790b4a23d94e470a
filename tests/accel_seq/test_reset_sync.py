"""Unit tests of ivory_reset_sync: asynchronous assertion, release on the second rising clock
edge after rst_ni rises, and the scan bypass in test mode.

Expected behaviour from the specification: section 5 (the internal reset
releases at the second rising edge of clk_i after rst_ni rises), section 13 and the
architecture of the wrappers (asynchronous assert, synchronous release, test_mode_i bypasses
the synchronizer so that the internal reset follows the pin).
"""

from __future__ import annotations

import random
import zlib
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

TESTS_DIR = Path(__file__).resolve().parent
REPO_ROOT = TESTS_DIR.parents[1]
SOURCES = [
    REPO_ROOT / "rtl" / "common" / "ivory_sync_cell.sv",
    REPO_ROOT / "rtl" / "common" / "ivory_reset_sync.sv",
]

CLK_NS = 20
RELEASE_EDGES = 2  # rising edges after rst_ni rises until the internal reset is high
ROUNDS = 12
SETTLE_NS = 1  # time given to a pin change before the output is read


def rng_for(name: str) -> random.Random:
    """A random generator fixed by a readable seed name."""
    return random.Random(zlib.crc32(name.encode()))


async def settle():
    """Let a pin change propagate through the combinational output, without a clock edge."""
    await Timer(SETTLE_NS, unit="ns")
    await ReadOnly()


async def power_up(dut, test_mode: int):
    """Pin low before any clock edge, so the synchronizer's power-up state never shows."""
    dut.clk_i.value = 0
    dut.test_mode_i.value = test_mode
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def release_on_second_edge(dut):
    """Normal mode: low at once with the pin, high at the second rising edge after release."""
    rng = rng_for("reset_sync_release")
    await power_up(dut, test_mode=0)
    Clock(dut.clk_i, CLK_NS, unit="ns").start(start_high=False)
    for round_index in range(ROUNDS):
        # Release at a random point between two edges, early enough that the settling check
        # below still comes before the next edge.
        await RisingEdge(dut.clk_i)
        await Timer(rng.randrange(1, CLK_NS - SETTLE_NS), unit="ns")
        dut.rst_ni.value = 1
        await settle()
        assert dut.rst_no.value == 0, f"round {round_index}: released with no clock edge"
        for edge in range(1, RELEASE_EDGES + 1):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            want = 1 if edge == RELEASE_EDGES else 0
            assert dut.rst_no.value == want, f"round {round_index}: rst_no {dut.rst_no.value} after edge {edge}"
        # Stay out of reset a few cycles, then assert the pin off-edge: the output falls at once.
        for _ in range(rng.randrange(1, 5)):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            assert dut.rst_no.value == 1, f"round {round_index}: internal reset fell with rst_ni high"
        await Timer(rng.randrange(1, CLK_NS), unit="ns")
        dut.rst_ni.value = 0
        await settle()
        assert dut.rst_no.value == 0, f"round {round_index}: internal reset not low at once"
        # Held low over a few edges.
        for _ in range(rng.randrange(1, 4)):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            assert dut.rst_no.value == 0, f"round {round_index}: internal reset high while rst_ni low"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def bypass_without_clock(dut):
    """Test mode with the clock stopped: the internal reset follows every pin edge at once."""
    rng = rng_for("reset_sync_bypass")
    await power_up(dut, test_mode=1)
    await settle()
    assert dut.rst_no.value == 0, "test mode: internal reset not low with rst_ni low"
    await Timer(rng.randrange(2, 9), unit="ns")
    for round_index in range(ROUNDS):
        for level in (1, 0):
            dut.rst_ni.value = level
            await settle()
            assert dut.rst_no.value == level, f"round {round_index}: rst_no does not follow rst_ni = {level}"
            await Timer(rng.randrange(2, 50), unit="ns")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def bypass_with_clock(dut):
    """Test mode with the clock running: release in the same cycle, no synchronizer delay."""
    rng = rng_for("reset_sync_bypass_clocked")
    await power_up(dut, test_mode=1)
    Clock(dut.clk_i, CLK_NS, unit="ns").start(start_high=False)
    for round_index in range(ROUNDS):
        await RisingEdge(dut.clk_i)
        await Timer(rng.randrange(1, CLK_NS), unit="ns")
        dut.rst_ni.value = 1
        await settle()
        assert dut.rst_no.value == 1, f"round {round_index}: test mode release waited for the clock"
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert dut.rst_no.value == 1, f"round {round_index}: internal reset fell in test mode"
        await Timer(rng.randrange(1, CLK_NS), unit="ns")
        dut.rst_ni.value = 0
        await settle()
        assert dut.rst_no.value == 0, f"round {round_index}: internal reset not low at once"


def test_reset_sync():
    import simrun

    simrun.run(
        toplevel="ivory_reset_sync",
        test_module="test_reset_sync",
        build_name="unit_reset_sync",
        seed_name="reset_synchronizer",
        sources=SOURCES,
    )
