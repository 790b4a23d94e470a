"""The I2C error tests of test_i2c_top_faults.py on its second build (TIMING_CONFIG: the longest
low phase and the shortest high phase of the specification's section 3, STRETCH_LIMIT 2000):
the bus, stretch, reset and data-NACK tests at both slots. A file of its own so that the two
builds run on two workers.
"""

from __future__ import annotations

from test_i2c_top_faults import FAULTY_SLOTS, TIMING_CONFIG, _run


@FAULTY_SLOTS
def test_nack_data_read_timing(faulty):
    _run("nack_data_read", faulty, TIMING_CONFIG)


@FAULTY_SLOTS
def test_sda_held_low_bus_clear_timing(faulty):
    _run("sda_held_low_bus_clear", faulty, TIMING_CONFIG)


@FAULTY_SLOTS
def test_sda_stuck_bus_stuck_timing(faulty):
    _run("sda_stuck_bus_stuck", faulty, TIMING_CONFIG)


@FAULTY_SLOTS
def test_scl_stretch_past_limit_timing(faulty):
    _run("scl_stretch_past_limit", faulty, TIMING_CONFIG)


@FAULTY_SLOTS
def test_scl_stretch_in_init_timing(faulty):
    _run("scl_stretch_in_init", faulty, TIMING_CONFIG)


@FAULTY_SLOTS
def test_scl_stretch_short_timing(faulty):
    _run("scl_stretch_short", faulty, TIMING_CONFIG)


@FAULTY_SLOTS
def test_reset_during_read_bus_clear_timing(faulty):
    _run("reset_during_read_bus_clear", faulty, TIMING_CONFIG)
