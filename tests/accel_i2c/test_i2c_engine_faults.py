"""I2C bit engine: clock stretching, STRETCH_LIMIT, bus clear and reset at the default
configuration, and the known failures. The cocotb tests are in test_i2c_engine.py."""

from __future__ import annotations

import pytest

from test_i2c_engine import (
    BUS_CLEAR_STOP_BLOCKED,
    DEFAULT_TIMING,
    FAULT_TESTS,
    run_build,
)


def test_i2c_engine_faults():
    """Stretching below and past STRETCH_LIMIT, SCL and SDA held at idle, bus clears, resets."""
    run_build(DEFAULT_TIMING, "i2c_engine_default_faults", "i2c_engine_faults", FAULT_TESTS)


@pytest.mark.xfail(strict=True, reason=BUS_CLEAR_STOP_BLOCKED)
def test_i2c_engine_bus_clear_stop_blocked():
    """The first request after a reset that cut a target sending 0x40 completes."""
    run_build(
        DEFAULT_TIMING,
        "i2c_engine_default_known",
        "i2c_engine_bus_clear_stop_blocked",
        ["reset_cut_read_one_then_zeros"],
    )
