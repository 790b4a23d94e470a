"""I2C bit engine with other bus timing: SCL low 100 cycles, high 40, STRETCH_LIMIT 2,000
cycles. Every cocotb test of test_i2c_engine.py but the known failures, which
test_i2c_engine_faults.py runs at the default configuration."""

from __future__ import annotations

from test_i2c_engine import FAULT_TESTS, OTHER_TIMING, SHAPE_TESTS, run_build


def test_i2c_engine_other_timing():
    """Transfers and faults with L 100, Hc 40 and STRETCH_LIMIT 2,000 cycles."""
    run_build(
        OTHER_TIMING, "i2c_engine_l100_h40", "i2c_engine_other_timing", SHAPE_TESTS + FAULT_TESTS
    )
