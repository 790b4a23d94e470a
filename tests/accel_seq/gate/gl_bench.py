"""Gate-level cocotb tests of the layout flow's ivory_accel_seq netlist on Icarus.

gl_steady_streaming: the top-level steady-streaming test (use case 1's acceptance run): four
sensors at 3200 Hz for 64 data-ready periods, every beat compared with the model, none lost. It
uses the RTL bench, plants and model of tests/accel_seq unchanged.
gl_xstart: every net starts at X; after a reset every control output is 0 or 1.
"""

from __future__ import annotations

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from test_top_streaming import (
    ODR_PERIOD_CYCLES,
    STEADY_PERIODS,
    Bench,
    check_arrival_phases,
    check_no_loss,
    check_timebase,
    random_phases,
    sample_source,
    stream_until,
)
from top_bench import AXIL_INPUTS, CLK_NS, RESET_CYCLES

# Data-ready periods per sensor: as many as the RTL test runs.
GL_PERIODS = STEADY_PERIODS
# Init of four sensors (eight transfers each) takes about 9,000 cycles; one more period of margin.
GL_TIMEOUT_NS = (GL_PERIODS + 3) * ODR_PERIOD_CYCLES * CLK_NS

CONTROL_OUTPUTS = (
    "spi_ncs_o",
    "spi_sclk_o",
    "spi_sdio_o",
    "spi_sdio_oe_o",
    "m_axis_tvalid",
    "m_axis_tlast",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_arready",
    "s_axil_rvalid",
    "irq_o",
)
# Cycles with the clock running before reset, in reset, and checked after the release: the
# last span covers the first init transfers on the bus (a write and its readback).
X_CYCLES_BEFORE_RESET = 20
X_CYCLES_AFTER_RESET = 2000


@cocotb.test(timeout_time=GL_TIMEOUT_NS, timeout_unit="ns")
async def gl_steady_streaming(dut):
    """Four sensors for GL_PERIODS periods, tready high: every beat model-equal, none lost."""
    bench = Bench(dut, 4, name="gl")
    await bench.start()
    phases = random_phases(bench)
    sources = [sample_source(random.Random(bench.rng.random())) for _ in range(bench.num_sensors)]
    dut._log.info("data-ready phases (ns): %s", phases)
    await stream_until(bench, GL_PERIODS, phases, sources)
    # A data-ready that rose just before the plants stopped may still be qualifying, with the
    # bus idle: wait for every sample's read before waiting for a quiet bus.
    await bench.wait_for(
        lambda: all(sample.read_bytes is not None for plant in bench.plants for sample in plant.samples),
        "the read of every generated sample",
        ODR_PERIOD_CYCLES,
    )
    await bench.wait_bus_quiet()
    await bench.cycles(200)
    await check_timebase(bench)
    expectation = bench.finish()
    check_no_loss(bench, expectation, GL_PERIODS)
    errors = check_arrival_phases(bench)
    assert not errors, "\n".join(errors)
    beats = len(bench.scoreboard.received)
    dut._log.info("gate level: %d beats equal to the model over %d periods", beats, GL_PERIODS)
    assert beats == 4 * GL_PERIODS, f"{beats} beats, expected {4 * GL_PERIODS}"


def unknown_outputs(dut):
    """Names of the control outputs with any bit not 0 or 1, with their values."""
    return [
        f"{name}={getattr(dut, name).value}"
        for name in CONTROL_OUTPUTS
        if not getattr(dut, name).value.is_resolvable
    ]


@cocotb.test(timeout_time=(X_CYCLES_BEFORE_RESET + RESET_CYCLES + X_CYCLES_AFTER_RESET + 10) * CLK_NS, timeout_unit="ns")
async def gl_xstart(dut):
    """From an all-X start, a reset leaves every control output known, cycle after cycle."""
    # Inputs idle and known; test mode off, so the reset goes through the synchronizer.
    dut.rst_ni.value = 1
    dut.test_mode_i.value = 0
    dut.m_axis_tready.value = 1
    dut.int_i.value = 0
    dut.spi_sdio_i.value = 1  # the bus's pull-up
    for name in AXIL_INPUTS:
        getattr(dut, f"s_axil_{name}").value = 0
    Clock(dut.clk_i, CLK_NS, unit="ns").start(start_high=False)
    for _ in range(X_CYCLES_BEFORE_RESET):
        await FallingEdge(dut.clk_i)
    # Without an X here the run could not show that reset is what makes the outputs known.
    unknown = unknown_outputs(dut)
    assert unknown, "every control output is known before reset: the netlist did not start from X"
    dut._log.info("before reset: %d control outputs unknown: %s", len(unknown), ", ".join(unknown))

    await Timer(CLK_NS // 4, unit="ns")
    dut.rst_ni.value = 0
    errors = []
    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.clk_i)
        unknown = unknown_outputs(dut)
        if unknown and cycle > 0:
            errors.append(f"in reset, cycle {cycle}: {', '.join(unknown)}")
    await Timer(CLK_NS // 4, unit="ns")
    dut.rst_ni.value = 1
    for cycle in range(X_CYCLES_AFTER_RESET):
        await FallingEdge(dut.clk_i)
        unknown = unknown_outputs(dut)
        if unknown:
            errors.append(f"cycle {cycle} after reset: {', '.join(unknown)}")
    assert not errors, f"{len(errors)} cycles with unknown control outputs:\n" + "\n".join(errors[:20])
    dut._log.info(
        "every control output known in reset and for %d cycles after it", X_CYCLES_AFTER_RESET
    )
