"""I2C bit engine with other bus timing: SCL low 100 cycles, high 45, STRETCH_LIMIT 2,000
cycles. Every cocotb test of test_i2c_engine.py."""

from __future__ import annotations

from test_i2c_engine import BUS_CLEAR_CASE, FAULT_TESTS, OTHER_TIMING, SHAPE_TESTS, run_build


def test_i2c_engine_other_timing():
    """Transfers and faults with L 100, Hc 45 and STRETCH_LIMIT 2,000 cycles."""
    run_build(
        OTHER_TIMING,
        "i2c_engine_l100_h45",
        "i2c_engine_other_timing",
        SHAPE_TESTS + FAULT_TESTS + [BUS_CLEAR_CASE],
    )
