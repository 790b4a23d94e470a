"""Top-level test of t_LOW on the wire with a slow SCL fall (specification, sections 3, 4.2
and 4.6): at the default configuration (L 80, Hc 45) the master's own SCL pull takes 300 ns
(15 cycles, the Fast-mode maximum of t_f) to bring the line below the input threshold, and
t_LOW on the wire is still at least the I2C-bus specification's Fast-mode 1.3 us in every
clock of every transfer: the init tables of both sensors and their sample reads.

t_LOW is measured by the bus monitor on the wire level the bench models (i2c_bus.py) and, as a
check of the monitor itself, again by this test from the wire changes and from the master's
own output enable: the monitor's figure must be the wire's, 300 ns under the master's own.
"""

from __future__ import annotations

import cocotb

from i2c_bus import now_ps
from i2c_monitor import FAST_MODE_NS
from i2c_top_bench import (
    CLK_NS,
    CLK_PS,
    FILE_LIST,
    HERE,
    REG_I2C_TIMING,
    TOP_ADDRESS_SPACE_LIMIT,
    I2cTopBench,
    build_config,
    top_plusargs,
)

# The master's SCL fall: 300 ns (I2C-bus specification, Fast-mode t_f maximum).
SCL_FALL_PS = 300_000
# Section 3: the default configuration and its I2C_TIMING word (section 6: [7:0] L, [15:8] Hc).
DEFAULT_LOW_CYCLES = 80
DEFAULT_HIGH_CYCLES = 45
READ_ROUNDS = 3
SAMPLE_BYTES = 6


class SlowSclFallBench(I2cTopBench):
    """The top bench with every SCL fall taking the full 300 ns; it records the master's own
    SCL output enable and the SCL wire."""

    def before_release(self):
        self.bus.scl.set_full_fall(SCL_FALL_PS)
        self.master_scl = []  # (time_ps, pulled)
        self.wire_scl = []  # (time_ps, level)
        self.bus.listen(self._wire)
        cocotb.start_soon(self._watch_master())

    def _wire(self, line, level, time_ps):
        if line == "scl":
            self.wire_scl.append((time_ps, level))

    async def _watch_master(self):
        handle = self.dut.i2c_scl_oe_o
        while True:
            await handle.value_change
            value = handle.value
            if value.is_resolvable:
                self.master_scl.append((now_ps(), int(value)))


def low_phases(changes, low_level):
    """(fall_ps, rise_ps) of every low phase in a record of (time_ps, level) changes, where
    low_level is the level that means "low" (the enable's 1 is SCL pulled low)."""
    phases = []
    fall = None
    for time_ps, level in changes:
        if level == low_level and fall is None:
            fall = time_ps
        elif level != low_level and fall is not None:
            phases.append((fall, time_ps))
            fall = None
    return phases


def clocks_of(transfer):
    """SCL low phases of a transfer the monitor decoded (section 4.4: Sr and STOP count as one
    clock each): a write of n data bytes 19 + 9n, a burst read of n bytes 29 + 9n."""
    segments = transfer["segments"]
    if len(segments) == 1:
        return 19 + 9 * (len(segments[0]["bytes"]) - 1)
    return 29 + 9 * len(segments[1]["bytes"])


@cocotb.test(timeout_time=500_000 * CLK_NS, timeout_unit="ns")
async def t_low_slow_scl_fall(dut):
    """Init of both sensors and three sample reads of each, with a 300 ns SCL fall: t_LOW on the
    wire at least 1.3 us in every clock of every transfer, as the monitor measures it and as
    this test measures it from the wire; the monitor's figures are the wire's, not the master's
    own; I2C_TIMING shows the default L 80, Hc 45."""
    bench = SlowSclFallBench(dut, name="scl_fall")
    await bench.start()
    await bench.wait_init()
    await bench.wait_bus_quiet(200)
    for _ in range(READ_ROUNDS):
        for sensor in range(bench.num_sensors):
            before = len(bench.scoreboard.received)
            await bench.fire_together([sensor])
            await bench.wait_beats(before + 1)
            await bench.wait_bus_quiet(200)
    await bench.cycles(200)
    errors = []
    limit = FAST_MODE_NS["low_min"]
    monitor = bench.monitor
    try:
        monitor.check()
    except AssertionError as error:
        errors.append(str(error))
    # t_LOW from the wire, clock by clock, inside each transfer the monitor decoded.
    wire_lows = low_phases(bench.wire_scl, 0)
    master_lows = low_phases(bench.master_scl, 1)
    history = monitor.history.get("low_min", [])
    transfers = monitor.completed()
    if len(transfers) != len(monitor.transfers) or not transfers:
        errors.append(f"{len(monitor.transfers)} transfers on the wire, {len(transfers)} ended by a STOP")
    wanted = 2 * bench.num_sensors * 4 + READ_ROUNDS * bench.num_sensors
    if len(transfers) != wanted:
        errors.append(f"{len(transfers)} transfers, the test makes {wanted}")
    checked = 0
    shortest = None
    for transfer in transfers:
        start, end = transfer["start_ps"], transfer["end_ps"]
        lows = [(fall, rise) for fall, rise in wire_lows if start < fall and rise < end]
        measured = [(time_ps, value) for time_ps, value in history if start < time_ps < end]
        where = f"transfer at {start / 1000:.0f} ns"
        if len(lows) != clocks_of(transfer):
            errors.append(f"{where}: {len(lows)} SCL low phases on the wire, section 4.4 gives"
                          f" {clocks_of(transfer)}")
        if [(rise, (rise - fall) / 1000) for fall, rise in lows] != measured:
            errors.append(f"{where}: the monitor's t_LOW figures {measured[:3]}... are not the"
                          f" wire's {lows[:3]}...")
        for fall, rise in lows:
            value = (rise - fall) / 1000
            shortest = value if shortest is None else min(shortest, value)
            if value < limit:
                errors.append(f"{where}: t_LOW {value:.1f} ns on the wire (SCL fell at"
                              f" {fall / 1000:.3f} ns), under the Fast-mode {limit} ns")
            # The master's own low phase that this wire low phase belongs to: its pull lies
            # 300 ns (less under 1 ns) before the wire fall, its release before the wire rise.
            own = [(pull, release) for pull, release in master_lows
                   if SCL_FALL_PS - 1000 <= fall - pull <= SCL_FALL_PS and release <= rise]
            if len(own) != 1:
                errors.append(f"{where}: no master SCL pull 300 ns before the wire fall at"
                              f" {fall / 1000:.3f} ns")
                continue
            pull, release = own[0]
            if rise - release >= CLK_PS:
                errors.append(f"{where}: SCL rose {(rise - release) / 1000:.1f} ns after the"
                              " master let it go; the line follows the pad within the cycle")
            own_ns = (release - pull) / 1000
            if own_ns - value < (SCL_FALL_PS - 1000 - CLK_PS) / 1000:
                errors.append(f"{where}: t_LOW {value:.1f} ns is not the wire's: the master's"
                              f" own low phase is {own_ns:.1f} ns")
            checked += 1
    dut._log.info("t_LOW checked on %d clocks of %d transfers, shortest %s ns; monitor minimum %s ns",
                  checked, len(transfers), shortest, monitor.measured.get("low_min"))
    if checked == 0:
        errors.append("no SCL clock checked")
    # Section 3 default, read back through I2C_TIMING (section 6).
    timing = await bench.read_reg(REG_I2C_TIMING)
    want = DEFAULT_LOW_CYCLES | DEFAULT_HIGH_CYCLES << 8
    if timing != want:
        errors.append(f"I2C_TIMING reads 0x{timing:04X} (L {timing & 0xFF}, Hc {timing >> 8 & 0xFF}),"
                      f" the default configuration is 0x{want:04X} (L 80, Hc 45)")
    try:
        bench.finish()
    except AssertionError as error:
        errors.append(str(error))
    for text in errors:
        dut._log.error(text)
    assert not errors, f"{len(errors)} problem(s):\n  " + "\n  ".join(errors[:40])


# -------------------------------------------------------------------------------------------------
# pytest entry point
# -------------------------------------------------------------------------------------------------

DEFAULT_CONFIG = build_config()


def test_i2c_t_low_slow_scl_fall():
    import simrun

    simrun.run(
        "ivory_accel_i2c_seq",
        "test_i2c_top_scl_fall",
        "i2c_top_scl_fall",
        "i2c_top_t_low_slow_scl_fall",
        plusargs=top_plusargs(DEFAULT_CONFIG),
        testcase="t_low_slow_scl_fall",
        file_list=FILE_LIST,
        tests_dir=HERE,
        address_space_limit=TOP_ADDRESS_SPACE_LIMIT,
    )
