"""Top-level tests of ivory_accel_i2c_seq: init of both ADXL345 addresses with the readback of
every table entry and a sigrok-cli decode of the writes, steady streaming of two sensors at
800 Hz, latency, the INT glitch filter, and NUM_SENSORS 1 and 8 through the wrapper top.

Every cocotb test runs the bench of i2c_top_bench.py (targets, bus monitor, AXI4-Lite master,
AXI4-Stream sink) and compares the stream with the sequencer model (tests/accel_seq/model.py).
Expected figures come from the specification and the model, never from the design.
"""

from __future__ import annotations

import random
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

import model
from i2c_sigrok import decode_transfers, writes_of
from i2c_top_bench import (
    CLK_NS,
    FILE_LIST,
    HERE,
    I2C_INIT_TABLE,
    ID_VALUE_I2C,
    INIT_ACCESSES,
    ODR_CYCLES,
    ODR_PERIOD_NS,
    OFF_EDGE_NS,
    REG_ENABLE,
    REG_ID,
    SENS_DEVICE_ADDR,
    SENS_FORMAT,
    SENS_INIT_ENTRY0,
    SENS_SAMPLES,
    SENS_STATUS,
    STATE_RUN,
    STATUS_STATE_MASK,
    TOP_ADDRESS_SPACE_LIMIT,
    WRAPPER,
    I2cTopBench,
    build_config,
    now_ns,
    top_plusargs,
    wrapper_parameters,
)

# Latency targets (specification, section 10; the customer's figures).
LIMIT_ONE_SENSOR = 10_800
LIMIT_TWO_SENSORS = 21_600
STEADY_PERIODS = 64
# Section 10: at the default SCL eight sensors keep the bus budget only at 200 Hz (400 Hz
# carries seven), with a watchdog of two of its periods.
EIGHT_ODR_HZ = 200
EIGHT_PERIOD_NS = 1_000_000_000 // EIGHT_ODR_HZ
EIGHT_PERIOD_CYCLES = EIGHT_PERIOD_NS // CLK_NS
EIGHT_WATCHDOG_CYCLES = 2 * EIGHT_PERIOD_CYCLES
# ADXL345-class parts for slots 2..7 (section 6): distinct, none a reserved 7-bit address.
EIGHT_EXTRA_ADDRESSES = (0x18, 0x19, 0x2A, 0x2B, 0x3C, 0x4E)
# Section 6: only slots 0 and 1 (the two ADXL345 addresses) are enabled at reset.
RESET_ENABLED_SLOTS = 2
STATE_DISABLED = 0  # STATUS.STATE encoding, the SPI sequencer's specification, section 10


def sample_source(rng):
    """Six data bytes per sample: mostly random, sometimes full scale or all 0xFF (SUSPECT)."""

    def next_sample():
        choice = rng.randrange(16)
        if choice == 0:
            return [0xFF] * 6
        if choice == 1:
            return [0xF0, 0x7F, 0x00, 0x80, 0x0F, 0x00]  # +2047, -2048, 0
        if choice == 2:
            return [0x00, 0x80, 0xF0, 0x7F, 0xF0, 0xFF]  # -2048, +2047, -1
        return [rng.randrange(256) for _ in range(6)]

    return next_sample


def report_latency(bench, name, cycles, limit):
    """Print a measured figure and keep the test's figures in the build folder."""
    line = f"LATENCY i2c {name} cycles={cycles} limit={limit}"
    print(line, flush=True)
    bench.dut._log.info(line)
    bench.latency_lines.append(line)
    (Path.cwd() / f"i2c_{bench.name}.latency.txt").write_text("\n".join(bench.latency_lines) + "\n")


async def check_timebase(bench):
    """timebase_o against the model's time base."""
    await RisingEdge(bench.dut.clk_i)
    seen = int(bench.dut.timebase_o.value)  # value before this edge
    want = bench.timebase.value_at(now_ns() - CLK_NS / 2)
    assert seen == want, f"timebase_o = {seen}, the specification's time base gives {want}"


def check_arrival_phases(bench):
    """The INT edges reached the pins strictly between clock edges, at spread phases."""
    phases_ps = [
        model.to_ps(time_ns - bench.first_edge_ns) % model.to_ps(CLK_NS)
        for changes in bench.int_lines.changes.values()
        for time_ns, _ in changes
    ]
    errors = []
    on_edge = sum(1 for phase in phases_ps if phase == 0)
    if on_edge:
        errors.append(f"{on_edge} INT edges landed exactly on a rising clock edge")
    if not phases_ps:
        errors.append("no INT edge at all")
    return errors


def check_init(bench, sensor, errors):
    errors += bench.init_errors(sensor)


async def check_registers_after_init(bench, errors):
    """Section 6 and 7 through AXI4-Lite: ID, each slot's table, state RUN, FORMAT 0x0F."""
    ident = await bench.read_reg(REG_ID)
    if ident != ID_VALUE_I2C:
        errors.append(f"ID reads 0x{ident:08X}, section 6 gives 0x{ID_VALUE_I2C:08X}")
    for sensor in range(bench.num_sensors):
        for index, entry in enumerate(I2C_INIT_TABLE):
            want = 1 << 31 | entry.addr << 16 | entry.mask << 8 | entry.data
            got = await bench.read_reg(bench.sensor_reg(sensor, SENS_INIT_ENTRY0 + 4 * index))
            if got != want:
                errors.append(
                    f"sensor {sensor} INIT_ENTRY{index} reads 0x{got:08X}, section 7 gives"
                    f" 0x{want:08X}"
                )
        state = await bench.sensor_state(sensor)
        if state != STATE_RUN:
            errors.append(f"sensor {sensor}: STATE {state} after init, not RUN ({STATE_RUN})")
        fmt = await bench.read_reg(bench.sensor_reg(sensor, SENS_FORMAT)) & 0xFF
        if fmt != model.format_after_init(bench.table):
            errors.append(f"sensor {sensor}: FORMAT 0x{fmt:02X}, expected 0x0F")


# -------------------------------------------------------------------------------------------------
# 1. Init of both ADXL345 addresses
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=120_000 * CLK_NS, timeout_unit="ns")
async def init_two_sensors(dut):
    """Slots 0 (0x53) and 1 (0x1D): each entry written and read back in order; sigrok-cli's
    decode of the traced writes equals the model's init writes for each address."""
    trace = Path.cwd() / "init_two_sensors_i2c.vcd"
    bench = I2cTopBench(dut, name="init", trace_path=trace)
    await bench.start()
    await bench.wait_init()
    await bench.wait_bus_quiet(500)
    errors = []
    for sensor in range(bench.num_sensors):
        check_init(bench, sensor, errors)
        if len(bench.transactions(sensor)) != INIT_ACCESSES:
            count = len(bench.transactions(sensor))
            errors.append(f"sensor {sensor}: {count} transfers, init has {INIT_ACCESSES}")
    await check_registers_after_init(bench, errors)
    bench.finish()
    decoded = writes_of(decode_transfers(trace))
    for sensor, address in enumerate(bench.addresses):
        got = [(register, value) for device, register, value in decoded if device == address]
        want = model.init_writes(bench.table)
        if got != want:
            errors.append(
                f"sensor {sensor} (0x{address:02X}): sigrok-cli decoded {got}, expected {want}"
            )
    others = sorted({device for device, _, _ in decoded} - set(bench.addresses))
    if others:
        errors.append(f"sigrok-cli decoded writes to devices {others}")
    assert not errors, "\n".join(errors)


# -------------------------------------------------------------------------------------------------
# 2. Steady streaming
# -------------------------------------------------------------------------------------------------


async def run_steady(bench, phases_ns=None):
    """Both sensors at 800 Hz for 64 periods from reset on, tready high; then every beat
    against the model, no loss, the time base and the SAMPLES counters (64 each)."""
    await bench.start()
    sensors = list(range(bench.num_sensors))
    sources = [sample_source(random.Random(bench.rng.random())) for _ in sensors]
    await bench.stream_until(sensors, STEADY_PERIODS, sources=sources, phases_ns=phases_ns)
    await bench.wait_bus_quiet()
    await bench.cycles(200)
    await check_timebase(bench)
    errors = check_arrival_phases(bench)
    for sensor in sensors:
        samples = await bench.read_reg(bench.sensor_reg(sensor, SENS_SAMPLES))
        if samples != STEADY_PERIODS:
            errors.append(
                f"sensor {sensor}: SAMPLES reads {samples}, {STEADY_PERIODS} reads were granted"
            )
    expectation = bench.finish()
    bench.check_no_loss(expectation, STEADY_PERIODS)
    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=(STEADY_PERIODS + 4) * ODR_CYCLES * CLK_NS, timeout_unit="ns")
async def steady_streaming(dut):
    """Two sensors at 800 Hz for 64 periods, each at its own random phase: every beat equal
    to the model, none lost."""
    await run_steady(I2cTopBench(dut, name="steady"))


@cocotb.test(timeout_time=(STEADY_PERIODS + 4) * ODR_CYCLES * CLK_NS, timeout_unit="ns")
async def steady_streaming_together(dut):
    """Two sensors at 800 Hz for 64 periods with their data-ready in the same cycle every
    period (the bus's worst sharing: one read waits for the other each time): every beat
    equal to the model, none lost."""
    bench = I2cTopBench(dut, name="together")
    phase = bench.rng.randrange(ODR_CYCLES) * CLK_NS + OFF_EDGE_NS
    await run_steady(bench, phases_ns=[phase] * bench.num_sensors)


# -------------------------------------------------------------------------------------------------
# 3. Latency
# -------------------------------------------------------------------------------------------------

LATENCY_ROUNDS = 5


@cocotb.test(timeout_time=400_000 * CLK_NS, timeout_unit="ns")
async def latency(dut):
    """INT pin rise to tvalid: each sensor alone with the bus idle, then both in one cycle."""
    bench = I2cTopBench(dut, name="latency")
    await bench.start()
    await bench.wait_init()
    await bench.wait_bus_quiet(200)
    worst_one = 0
    for round_index in range(LATENCY_ROUNDS * bench.num_sensors):
        sensor = round_index % bench.num_sensors
        before = len(bench.scoreboard.received)
        rise = await bench.fire_together([sensor])
        await bench.wait_beats(before + 1)
        cycles = bench.latency_cycles(rise, bench.scoreboard.received[before])
        dut._log.info("one sensor %d: %d cycles", sensor, cycles)
        worst_one = max(worst_one, cycles)
        await bench.wait_bus_quiet(200)
    report_latency(bench, "one_sensor", worst_one, LIMIT_ONE_SENSOR)
    worst_two = 0
    for _ in range(LATENCY_ROUNDS):
        before = len(bench.scoreboard.received)
        rise = await bench.fire_together([0, 1])
        await bench.wait_beats(before + 2)
        last = max(bench.scoreboard.received[before:before + 2], key=lambda beat: beat.time_ns)
        cycles = bench.latency_cycles(rise, last)
        dut._log.info("two sensors: last tvalid %d cycles", cycles)
        worst_two = max(worst_two, cycles)
        await bench.wait_bus_quiet(200)
    report_latency(bench, "two_sensors_last", worst_two, LIMIT_TWO_SENSORS)
    await bench.cycles(200)
    bench.finish()
    assert worst_one <= LIMIT_ONE_SENSOR, (
        f"one sensor: {worst_one} cycles from the INT pin to tvalid, the limit is"
        f" {LIMIT_ONE_SENSOR}"
    )
    assert worst_two <= LIMIT_TWO_SENSORS, (
        f"two sensors together: last tvalid {worst_two} cycles after the rise, the limit is"
        f" {LIMIT_TWO_SENSORS}"
    )


# -------------------------------------------------------------------------------------------------
# 4. Glitch filter
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=1_500_000 * CLK_NS, timeout_unit="ns")
async def glitch_filter(dut):
    """INT pulses of 1..7 cycles never start a transfer; 8 cycles or more always do (each
    length of 1..7 four times, 8 six times, longer ones at random; both sensors)."""
    bench = I2cTopBench(dut, name="glitch")
    await bench.start()
    await bench.wait_init()
    await bench.wait_bus_quiet(200)
    rng = bench.rng
    glitch = bench.config["glitch_cycles"]
    lengths = [length for length in range(1, glitch) for _ in range(4)] + [glitch] * 6
    lengths += [rng.randrange(glitch + 1, 3 * glitch) for _ in range(8)]
    rng.shuffle(lengths)
    long_pulses = {sensor: 0 for sensor in range(bench.num_sensors)}
    short_pulses = {sensor: 0 for sensor in range(bench.num_sensors)}

    def free(sensor):
        # A sensor with a long pulse not yet read gets no further pulse (it would overrun).
        read = len(bench.data_reads(sensor)) == long_pulses[sensor]
        return read and not bench.targets[sensor].addressed

    for length in lengths:
        while True:
            candidates = [
                sensor for sensor in range(bench.num_sensors) if length < glitch or free(sensor)
            ]
            if candidates:
                break
            await bench.cycles(50)
        sensor = rng.choice(candidates)
        if length >= glitch:
            # New data in the part's registers for the read the pulse starts.
            for offset, value in enumerate(bench.random_sample()):
                bench.targets[sensor].regs[model.REG_DATAX0 + offset] = value
            long_pulses[sensor] += 1
        else:
            short_pulses[sensor] += 1
        await bench.off_edge()
        await bench.int_pulse(sensor, length)
        await bench.cycles(rng.randrange(3, 60))
    await bench.wait_for(lambda: all(free(sensor) for sensor in range(bench.num_sensors)),
                         "the reads of every long pulse", 4 * ODR_CYCLES, step=100)
    await bench.wait_bus_quiet(200)
    await bench.cycles(500)
    errors = []
    for sensor in range(bench.num_sensors):
        reads = len(bench.data_reads(sensor))
        if reads != long_pulses[sensor]:
            errors.append(
                f"sensor {sensor}: {reads} DATA reads for {long_pulses[sensor]} pulses of"
                f" {glitch}+ cycles and {short_pulses[sensor]} shorter ones"
            )
    dut._log.info("pulses: long %s short %s", long_pulses, short_pulses)
    bench.finish()
    assert not errors, "\n".join(errors)


GLITCH_END_ROUNDS = 6
STATUS_STUCK = 5  # SENSOR STATUS bit (the SPI sequencer's specification, section 10)


@cocotb.test(timeout_time=300_000 * CLK_NS, timeout_unit="ns")
async def glitch_at_read_end(dut):
    """A pulse one cycle shorter than GLITCH_CYCLES just after a read's STOP, on the sensor
    just read (its INT has fallen with the STOP, section 8) and on the other sensor, starts
    no transfer and raises no STUCK: the pulse lands inside the stuck-INT window after the
    response but leaves a low cycle in it."""
    bench = I2cTopBench(dut, name="glitch_end")
    await bench.start()
    await bench.wait_init()
    await bench.wait_bus_quiet(200)
    glitch = bench.config["glitch_cycles"] - 1
    errors = []
    for round_index in range(GLITCH_END_ROUNDS):
        reader = round_index % bench.num_sensors
        other = (reader + 1) % bench.num_sensors
        target = bench.targets[reader]
        await bench.fire_together([reader])
        await bench.wait_for(lambda: target.int_level == 0, f"the read of sensor {reader}",
                             2 * bench.timing.read_cycles(6), step=1)
        stop_ns = now_ns()
        # At least two cycles after the fall was asked for, so that it reaches the pin and
        # the pin is low at one edge or more before the pulse.
        await bench.cycles(2 + bench.rng.randrange(4))
        cocotb.start_soon(bench.int_pulse(reader, glitch))
        await bench.cycles(bench.rng.randrange(4))
        cocotb.start_soon(bench.int_pulse(other, glitch))
        await bench.cycles(2000)
        late = [
            transfer
            for transfer in bench.monitor.transfers
            if transfer["start_ps"] / 1000 > stop_ns
        ]
        if late:
            errors.append(f"round {round_index}: {len(late)} transfer(s) after the pulses")
    for sensor in range(bench.num_sensors):
        status = await bench.read_reg(bench.sensor_reg(sensor, SENS_STATUS))
        if status >> STATUS_STUCK & 1:
            errors.append(f"sensor {sensor}: STATUS.STUCK set (0x{status:08X})")
        if status & STATUS_STATE_MASK != STATE_RUN:
            errors.append(f"sensor {sensor}: STATE {status & STATUS_STATE_MASK}, not RUN")
    bench.finish()
    assert not errors, "\n".join(errors)


# -------------------------------------------------------------------------------------------------
# 5. NUM_SENSORS 1 and 8 (wrapper top)
# -------------------------------------------------------------------------------------------------

ONE_SENSOR_PERIODS = 6


@cocotb.test(timeout_time=(ONE_SENSOR_PERIODS + 4) * ODR_CYCLES * CLK_NS, timeout_unit="ns")
async def one_sensor_streaming(dut):
    """NUM_SENSORS = 1 (0x53): init, then six 800 Hz periods, every beat equal to the model."""
    bench = I2cTopBench(dut, name="n1")
    await bench.start()
    source = sample_source(random.Random(bench.rng.random()))
    await bench.stream_until([0], ONE_SENSOR_PERIODS, sources=[source])
    await bench.wait_bus_quiet()
    await bench.cycles(200)
    errors = []
    check_init(bench, 0, errors)
    expectation = bench.finish()
    bench.check_no_loss(expectation, ONE_SENSOR_PERIODS)
    assert not errors, "\n".join(errors)


EIGHT_PERIODS = 3


EIGHT_TEST_CYCLES = 9 * 40_000 + (EIGHT_PERIODS + 3) * EIGHT_PERIOD_CYCLES  # 8 inits, then 200 Hz


@cocotb.test(timeout_time=EIGHT_TEST_CYCLES * CLK_NS, timeout_unit="ns")
async def eight_sensors(dut):
    """NUM_SENSORS = 8: two ADXL345 (0x53, 0x1D) and six ADXL345-class parts at other addresses.
    Slots 2..7 reset to the two ADXL345 addresses and disabled (section 6): right after reset
    ENABLE reads 0x03 and slots 2..7 read DISABLED; then their DEVICE_ADDR registers are
    written, all eight slots enabled and applied. Then every slot's init, and three 200 Hz
    periods on all eight."""
    addresses = [0x53, 0x1D, *EIGHT_EXTRA_ADDRESSES]
    bench = I2cTopBench(dut, name="n8", addresses=addresses)
    await bench.start()
    await bench.cycles(3)
    errors = []
    reset_enable = await bench.read_reg(REG_ENABLE)
    if reset_enable != (1 << RESET_ENABLED_SLOTS) - 1:
        errors.append(f"ENABLE reads 0x{reset_enable:02X} after reset, not 0x03 (section 6)")
    for slot in range(RESET_ENABLED_SLOTS, bench.num_sensors):
        state = await bench.sensor_state(slot)
        if state != STATE_DISABLED:
            errors.append(f"slot {slot}: STATE {state} after reset, not DISABLED")
    for slot in range(RESET_ENABLED_SLOTS, bench.num_sensors):
        await bench.write_reg(bench.sensor_reg(slot, SENS_DEVICE_ADDR), addresses[slot])
    await bench.write_reg(REG_ENABLE, (1 << bench.num_sensors) - 1)
    applied = await bench.apply()
    early = [
        transfer for transfer in bench.monitor.transfers if transfer["start_ps"] / 1000 < applied
    ]
    if len(early) > 2:
        errors.append(
            f"{len(early)} transfers started before the DEVICE_ADDR and ENABLE apply finished"
            f" at {applied:.0f} ns: slots 2..7 may have used a reset address"
        )
    for slot in range(bench.num_sensors):
        got = await bench.read_reg(bench.sensor_reg(slot, SENS_DEVICE_ADDR))
        if got != addresses[slot]:
            errors.append(
                f"slot {slot}: DEVICE_ADDR reads 0x{got:02X}, written 0x{addresses[slot]:02X}"
            )
    dut._log.info("DEVICE_ADDR of slots 2..7 applied at %.0f ns", applied)
    sources = [sample_source(random.Random(bench.rng.random())) for _ in range(bench.num_sensors)]
    await bench.stream_until(
        list(range(bench.num_sensors)), EIGHT_PERIODS, period_ns=EIGHT_PERIOD_NS, sources=sources
    )
    await bench.wait_bus_quiet(limit_cycles=4 * EIGHT_PERIOD_NS // CLK_NS)
    await bench.cycles(200)
    for slot in range(bench.num_sensors):
        check_init(bench, slot, errors)
    expectation = bench.finish()
    bench.check_no_loss(expectation, EIGHT_PERIODS)
    assert not errors, "\n".join(errors)


# -------------------------------------------------------------------------------------------------
# Pure Python checks of the bench's figures (no simulator)
# -------------------------------------------------------------------------------------------------


def test_bench_timing_figures():
    """The bench's cycle counts against the figures typed into section 4.4 and 10."""
    from i2c_top_bench import Timing

    timing = Timing(build_config())
    assert timing.period == 127
    assert timing.write_cycles(1) == 3_601
    assert timing.read_cycles(1) == 4_916
    assert timing.read_cycles(6) == 10_631
    assert timing.bus_free == 83
    assert timing.init_cycles(4) == 34_740
    assert ODR_CYCLES == 62_500


# -------------------------------------------------------------------------------------------------
# pytest entry points: one simulation per cocotb test, each with its own seed name
# -------------------------------------------------------------------------------------------------

DEFAULT_CONFIG = build_config()
N1_CONFIG = build_config(num_sensors=1)
N8_CONFIG = build_config(num_sensors=8, watchdog_cycles=EIGHT_WATCHDOG_CYCLES)


def _run(testcase, config=DEFAULT_CONFIG, build="i2c_top_default", wrapper=False):
    import simrun

    simrun.run(
        "tb_accel_i2c_cfg" if wrapper else "ivory_accel_i2c_seq",
        "test_i2c_top_streaming",
        build,
        testcase,
        extra_sources=[WRAPPER] if wrapper else (),
        parameters=wrapper_parameters(config) if wrapper else None,
        plusargs=top_plusargs(config),
        testcase=testcase,
        file_list=FILE_LIST,
        tests_dir=HERE,
        address_space_limit=TOP_ADDRESS_SPACE_LIMIT,
    )


def test_i2c_init_two_sensors():
    _run("init_two_sensors")


def test_i2c_steady_streaming():
    _run("steady_streaming")


def test_i2c_steady_streaming_together():
    _run("steady_streaming_together")


def test_i2c_latency():
    _run("latency")


def test_i2c_glitch_filter():
    _run("glitch_filter")


def test_i2c_glitch_at_read_end():
    _run("glitch_at_read_end")


def test_i2c_one_sensor():
    _run("one_sensor_streaming", N1_CONFIG, "i2c_top_n1", wrapper=True)


def test_i2c_eight_sensors():
    _run("eight_sensors", N8_CONFIG, "i2c_top_n8", wrapper=True)
