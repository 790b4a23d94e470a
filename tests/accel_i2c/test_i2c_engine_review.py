"""Review tests of the I2C bit engine (tb_i2c_engine), written from the specification:

- the sampling point of section 4.2 (high-phase cycle S + 1: the pin as it was at the
  (S + 1)-th edge after the SCL release), pinned to one clock edge by a probe that holds SDA
  low into the high phase and lets go just before or just after that edge, on the target's
  ACK slot and on a read data bit;
- every Fast-mode figure of the bus monitor measured at least once, so none of its checks
  is left unexercised by a run;
- the configurations at the ends of section 3's legal ranges (L 80 .. 115, Hc >= 45,
  L + Hc >= 125), where the cycle counts of section 4.6 meet the I2C-bus specification's
  Fast-mode figures with the least margin, run through the transfer tests of
  test_i2c_engine.py with lines that follow the pad and with 300 ns rise times;
- the configurations just outside those ranges, among them the former range ends (L 65,
  L 75, L 183, Hc 30), refused at elaboration by both linters of the lint targets.
"""

from __future__ import annotations

import shutil
import subprocess

import cocotb
import pytest
from cocotb.triggers import Timer

import i2c_structs as structs
import simrun
from i2c_bus import CLK_PS, now_ps
from i2c_engine_bench import (
    ABSENT_ADDR,
    ADDR_ALT_HIGH,
    CLOCK_PHASE_PS,
    EngineBench,
    edge_at_or_after,
    watchdog,
)
from i2c_monitor import FAST_MODE_NS
from test_i2c_engine import DEFAULT_TIMING, FILE_LIST, HERE, OTHER_TIMING, WRAPPER, run_build

PROBE = "probe"
# Pin delays of the probe tests: well inside one clock, so a change asked for 1 ns after a
# rising edge lands before the next one.
PROBE_LINE_NS = 5
PROBE_AFTER_EDGE_PS = 1000
# SCL clocks counted from the START (1: the first clock): the ninth is the ACK slot of the
# device address; a read's first data bit is clock 29 (18 clocks, Sr clock, 9 clocks).
ADDRESS_ACK_CLOCK = 9
FIRST_READ_BIT_CLOCK = 29
BITS_PER_BYTE = 8
REGISTER = 0x1E
PROBE_VIOLATION = f"{PROBE} changed SDA while SCL was high"


class SdaProbe:
    """Pulls SDA low as SCL rises in clock `clock` of the next transfer, and lets it go 1 ns
    after rising edge seen + `release_after`, where seen is the first edge at which the SCL
    pin reads high. The targets take the probe's SDA fall and rise with SCL high as a START
    and a STOP and go idle; the monitor reports both as target changes, which the test
    expects and removes."""

    def __init__(self, bench):
        self.bench = bench
        self.armed = False
        self.clock = None
        self.release_after = None
        self.rises = 0
        self.seen_edge = None
        self.released = False
        bench.bus.listen(self._changed)

    def arm(self, clock, release_after):
        self.clock = clock
        self.release_after = release_after
        self.rises = 0
        self.seen_edge = None
        self.released = False
        self.armed = True

    def _changed(self, line, level, time_ps):
        if not self.armed or line != "scl" or level != 1:
            return
        self.rises += 1
        if self.rises != self.clock:
            return
        self.armed = False
        self.bench.bus.sda.pull(PROBE, True)
        self.seen_edge = edge_at_or_after(time_ps)
        release_ps = (
            CLOCK_PHASE_PS + (self.seen_edge + self.release_after) * CLK_PS + PROBE_AFTER_EDGE_PS
        )
        cocotb.start_soon(self._release(release_ps - time_ps))

    async def _release(self, wait_ps):
        await Timer(wait_ps, unit="ps")
        self.bench.bus.sda.pull(PROBE, False)
        self.released = True


def take_probe_violations(bench):
    """Remove the two monitor entries the probe causes (its SDA fall and rise with SCL high)
    and fail on any other count."""
    monitor = bench.monitor
    probe_entries = [text for text in monitor.violations if PROBE_VIOLATION in text]
    assert len(probe_entries) == 2, f"probe changes seen by the monitor: {probe_entries}"
    monitor.violations = [text for text in monitor.violations if PROBE_VIOLATION not in text]


async def probed_request(bench, probe, dev_addr, read, nbytes, clock, release_after):
    """One request with the probe armed on `clock`; returns the response."""
    responses = len(bench.responses)
    probe.arm(clock, release_after)
    await bench.present(dev_addr, read, REGISTER, nbytes)
    limit = 2 * bench.timing.read_cycles(structs.MAX_BYTES)
    _, rsp = await bench.wait_response(responses, limit)
    await bench.settle()
    assert probe.released, "the probe never acted: its clock did not come"
    take_probe_violations(bench)
    bench.check_running()
    return rsp


@watchdog(1_500_000)
async def sample_point_ack_slot(dut):
    """Section 4.2: the ACK of the device address is taken from the pin as it was at edge
    seen + S. SDA low until just after edge seen + S - 1: the address reads NACK (address
    NACK, no ACK bit). SDA low until just after edge seen + S: it reads ACK, the register byte
    that follows is NACKed by the absent device (data NACK, ACK bit 0 set)."""
    bench = EngineBench(dut, "sample_point_ack_slot")
    await bench.start()
    bench.bus.set_delays(PROBE_LINE_NS, PROBE_LINE_NS)
    probe = SdaProbe(bench)
    sample = bench.timing.high // 2  # S
    for read in (False, True, False, True):
        rsp = await probed_request(
            bench, probe, ABSENT_ADDR, read, 2, ADDRESS_ACK_CLOCK, sample - 1
        )
        assert (rsp["err"], rsp["ack"]) == (structs.ERR_ADDR_NACK, 0), (
            f"SDA high from edge seen + S - 1: {structs.ERR_NAMES[rsp['err']]}, ack "
            f"{rsp['ack']:08b}; section 4.2 takes the pin at edge seen + S, so address NACK"
        )
        rsp = await probed_request(bench, probe, ABSENT_ADDR, read, 2, ADDRESS_ACK_CLOCK, sample)
        assert (rsp["err"], rsp["ack"]) == (structs.ERR_DATA_NACK, 1), (
            f"SDA low to just after edge seen + S: {structs.ERR_NAMES[rsp['err']]}, ack "
            f"{rsp['ack']:08b}; section 4.2 takes the pin at edge seen + S, so the address is "
            "ACKed and the register byte NACKed"
        )
    await bench.finish()


@watchdog(1_500_000)
async def sample_point_read_bit(dut):
    """Section 4.2: a read data bit is taken from the pin at edge seen + S. The target sends
    0xFF (it stays off SDA); the probe holds one bit low to just after edge seen + S - 1 (the
    bit reads 1) or seen + S (the bit reads 0), on every bit position of the byte."""
    bench = EngineBench(dut, "sample_point_read_bit")
    await bench.start()
    bench.bus.set_delays(PROBE_LINE_NS, PROBE_LINE_NS)
    probe = SdaProbe(bench)
    sample = bench.timing.high // 2
    target = bench.target_at(ADDR_ALT_HIGH)
    target.all_ones = True
    for bit in range(BITS_PER_BYTE):
        clock = FIRST_READ_BIT_CLOCK + bit
        for release_after, value in ((sample - 1, 1), (sample, 0)):
            rsp = await probed_request(bench, probe, ADDR_ALT_HIGH, True, 1, clock, release_after)
            expected = 0xFF if value else 0xFF & ~(1 << (BITS_PER_BYTE - 1 - bit))
            assert rsp["err"] == structs.ERR_NONE and rsp["ack"] == 0b111, (
                f"bit {bit}: {structs.ERR_NAMES[rsp['err']]}, ack {rsp['ack']:08b}"
            )
            assert rsp["rdata"][0] == expected, (
                f"bit {bit}, SDA low to just after edge seen + {release_after}: byte "
                f"0x{rsp['rdata'][0]:02X}; section 4.2 (pin at edge seen + S) gives "
                f"0x{expected:02X}"
            )
    target.all_ones = False
    await bench.finish()


@watchdog(1_500_000)
async def every_figure_measured(dut):
    """Writes and reads of every length: each Fast-mode figure of the monitor was measured at
    least once and is inside its limit, so no check of the monitor went unexercised."""
    bench = EngineBench(dut, "every_figure_measured")
    await bench.start()
    for nbytes in range(1, structs.MAX_BYTES + 1):
        for read in (False, True):
            await bench.transfer(ADDR_ALT_HIGH, read, REGISTER, nbytes)
    await bench.finish()
    missing = sorted(set(FAST_MODE_NS) - set(bench.monitor.measured))
    assert not missing, f"monitor figures never measured: {missing}"
    for figure, value in bench.monitor.measured.items():
        limit = FAST_MODE_NS[figure]
        inside = value <= limit if figure.endswith("_max") else value >= limit
        assert inside, f"{figure}: {value:.1f} ns against the Fast-mode {limit} ns"
    cocotb.log.info(f"measured extremes (ns): {bench.monitor.measured}, at {now_ps()} ps")


# ----------------------------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------------------------

REVIEW_TESTS = ["sample_point_ack_slot", "sample_point_read_bit", "every_figure_measured"]

# Ends of section 3's legal ranges; STRETCH_LIMIT short, as in OTHER_TIMING. The Hc minimum
# runs with the shortest L the period allows, L 80 with Hc 45, which is also the L minimum and
# the default configuration; so the L minimum runs a second time with Hc 60 (a longer period).
CORNER_STRETCH_LIMIT = 2_000
LOW_MIN_TIMING = {"scl_low": 80, "scl_high": 60, "stretch_limit": CORNER_STRETCH_LIMIT}
HIGH_MIN_TIMING = {"scl_low": 80, "scl_high": 45, "stretch_limit": CORNER_STRETCH_LIMIT}
LOW_MAX_TIMING = {"scl_low": 115, "scl_high": 50, "stretch_limit": CORNER_STRETCH_LIMIT}
# Transfer tests of test_i2c_engine.py run at each corner: exact lengths and edges with lines
# that follow the pad, and the monitor's figures with 300 ns rise times.
CORNER_EXACT_TESTS = ["every_shape_both_addresses", "back_to_back_bus_free"]
CORNER_SLOW_TESTS = ["random_transfers_slow_lines"]


def run_review(timing, build_name, seed_name, testcase):
    """Build tb_i2c_engine with `timing` and run the named cocotb tests of this module."""
    simrun.run(
        toplevel="tb_i2c_engine",
        test_module="test_i2c_engine_review",
        build_name=build_name,
        seed_name=seed_name,
        file_list=FILE_LIST,
        tests_dir=HERE,
        extra_sources=[WRAPPER],
        parameters={
            "SCL_LOW_CYCLES": timing["scl_low"],
            "SCL_HIGH_CYCLES": timing["scl_high"],
            "STRETCH_LIMIT": timing["stretch_limit"],
        },
        plusargs=[f"+{name}={value}" for name, value in timing.items()],
        testcase=testcase,
    )


def test_i2c_engine_review_default():
    """Sampling point and monitor coverage at the default configuration (L 80, Hc 45)."""
    run_review(DEFAULT_TIMING, "i2c_engine_review_default", "i2c_engine_review", REVIEW_TESTS)


def test_i2c_engine_review_other_timing():
    """Sampling point and monitor coverage with L 100, Hc 40."""
    run_review(OTHER_TIMING, "i2c_engine_review_l100_h40", "i2c_engine_review_other", REVIEW_TESTS)


@pytest.mark.parametrize(
    "name, timing",
    [("l80_h60", LOW_MIN_TIMING), ("l80_h45", HIGH_MIN_TIMING), ("l115_h50", LOW_MAX_TIMING)],
)
def test_i2c_engine_corner_exact(name, timing):
    """Transfer shapes, exact lengths and edges, and t_BUF at a corner of section 3."""
    build = f"i2c_engine_corner_{name}"
    run_build(timing, build, build, CORNER_EXACT_TESTS)


@pytest.mark.parametrize(
    "name, timing",
    [("l80_h60", LOW_MIN_TIMING), ("l80_h45", HIGH_MIN_TIMING), ("l115_h50", LOW_MAX_TIMING)],
)
def test_i2c_engine_corner_slow_lines(name, timing):
    """Random transfers and faults with 300 ns rise times at a corner of section 3."""
    build = f"i2c_engine_corner_slow_{name}"
    run_build(timing, build, build, CORNER_SLOW_TESTS)


# ----------------------------------------------------------------------------------------------
# Range checks at elaboration
# ----------------------------------------------------------------------------------------------

# Section 3's ranges as the specification states them (not read from the package).
SPEC_LOW_MIN, SPEC_LOW_MAX, SPEC_HIGH_MIN = 80, 115, 45
LOW_RANGE_MESSAGE = f"CFG.scl_low_cycles must be {SPEC_LOW_MIN} to {SPEC_LOW_MAX}"
HIGH_RANGE_MESSAGE = f"CFG.scl_high_cycles must be at least {SPEC_HIGH_MIN}"
# Just outside each range, and the former range ends; the other field is chosen inside its
# range and keeps L + Hc >= 125, so each build breaks exactly one rule.
REFUSED = [
    ("l65_former_min", {"SCL_LOW_CYCLES": 65, "SCL_HIGH_CYCLES": 60}, LOW_RANGE_MESSAGE),
    ("l75_former_min", {"SCL_LOW_CYCLES": 75, "SCL_HIGH_CYCLES": 60}, LOW_RANGE_MESSAGE),
    ("l79", {"SCL_LOW_CYCLES": SPEC_LOW_MIN - 1, "SCL_HIGH_CYCLES": 60}, LOW_RANGE_MESSAGE),
    ("l116", {"SCL_LOW_CYCLES": SPEC_LOW_MAX + 1, "SCL_HIGH_CYCLES": 50}, LOW_RANGE_MESSAGE),
    ("l183_former_max", {"SCL_LOW_CYCLES": 183, "SCL_HIGH_CYCLES": 50}, LOW_RANGE_MESSAGE),
    ("h30_former_min", {"SCL_LOW_CYCLES": 95, "SCL_HIGH_CYCLES": 30}, HIGH_RANGE_MESSAGE),
    ("h44", {"SCL_LOW_CYCLES": 95, "SCL_HIGH_CYCLES": SPEC_HIGH_MIN - 1}, HIGH_RANGE_MESSAGE),
]
ACCEPTED = [
    ("l80_h60", {"SCL_LOW_CYCLES": SPEC_LOW_MIN, "SCL_HIGH_CYCLES": 60}),
    ("l80_h45", {"SCL_LOW_CYCLES": 80, "SCL_HIGH_CYCLES": SPEC_HIGH_MIN}),
    ("l115_h50", {"SCL_LOW_CYCLES": SPEC_LOW_MAX, "SCL_HIGH_CYCLES": 50}),
]
LINTERS = ["verilator", "slang"]


def lint_wrapper(linter, parameters):
    """Lint tb_i2c_engine with `parameters` as the lint targets do (Verilator -Wall, slang
    -Werror); returns the exit code and the output. A missing linter fails the test."""
    tool = shutil.which(linter)
    assert tool, f"{linter} not found on PATH: the range check cannot run"
    overrides = [f"-G{name}={value}" for name, value in parameters.items()]
    if linter == "verilator":
        command = [tool, "--lint-only", "-Wall", "--top-module", "tb_i2c_engine"]
    else:
        command = [tool, "-Werror", "--top", "tb_i2c_engine"]
    command += ["-F", str(FILE_LIST), str(WRAPPER), *overrides]
    result = subprocess.run(command, capture_output=True, text=True, timeout=300, check=False)
    return result.returncode, result.stdout + result.stderr


@pytest.mark.parametrize("linter", LINTERS)
@pytest.mark.parametrize("name, parameters, message", REFUSED, ids=[case[0] for case in REFUSED])
def test_i2c_engine_range_refused(linter, name, parameters, message):
    """A configuration outside section 3's ranges stops elaboration with the range message."""
    code, output = lint_wrapper(linter, parameters)
    assert code != 0, f"{linter} accepted {name} {parameters}:\n{output}"
    assert message in output, f"{linter} refused {name} without '{message}':\n{output}"


@pytest.mark.parametrize("linter", LINTERS)
@pytest.mark.parametrize("name, parameters", ACCEPTED, ids=[case[0] for case in ACCEPTED])
def test_i2c_engine_range_ends_accepted(linter, name, parameters):
    """The range ends themselves lint clean, so a refusal above is the range check's."""
    code, output = lint_wrapper(linter, parameters)
    assert code == 0, f"{linter} refused {name} {parameters}:\n{output}"
    assert "must be" not in output, output
