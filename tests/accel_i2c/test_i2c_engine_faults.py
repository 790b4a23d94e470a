"""I2C bit engine: clock stretching, STRETCH_LIMIT, bus clear and reset at the default
configuration. The cocotb tests are in test_i2c_engine.py."""

from __future__ import annotations

from test_i2c_engine import BUS_CLEAR_CASE, DEFAULT_TIMING, FAULT_TESTS, run_build


def test_i2c_engine_faults():
    """Stretching below and past STRETCH_LIMIT, SCL and SDA held at idle, bus clears, resets."""
    run_build(DEFAULT_TIMING, "i2c_engine_default_faults", "i2c_engine_faults", FAULT_TESTS)


def test_i2c_engine_bus_clear_stop_blocked():
    """The first request after a reset that cut a target sending 0x40 completes: the bus
    clear's START and STOP come in the high phase where SDA first reads high, before the
    target's next 0 bit."""
    run_build(
        DEFAULT_TIMING,
        "i2c_engine_default_known",
        "i2c_engine_bus_clear_stop_blocked",
        [BUS_CLEAR_CASE],
    )
