"""Top-level tests of the stuck-INT window after a read of ivory_accel_i2c_seq (the I2C sequencer's
specification, section 8, with the SPI sequencer's specification, section 6: stuck window,
re-read, stuck), on the default configuration:

- re-read: a target whose next sample lands during its own six-byte read holds its data
  registers and loads the sample at the STOP (ADXL345 data sheet, I2C section), so INT stays
  high but for less than a cycle. The window after the read ends with INT high: the sample is
  read again at once, timed at the window's last cycle, with no flag of its own; no STUCK, no
  POLL, no sample lost.
- STOP rise time: two sensors at 800 Hz while SDA takes r cycles to read high after the
  master releases it (r = 15, 300 ns, the Fast-mode maximum, and values below it); each
  target clears data-ready when it sees the STOP on the wire and its INT falls in the next
  cycle. The window of StuckWindowCycles (50) cycles after the response sees INT low: no
  STUCK, every beat equal to the model, none lost.

Expected values come from the specification through the sequencer model (tests/accel_seq/
model.py) and from the cycle counts of the sections named, never from the design.
"""

from __future__ import annotations

import random

import cocotb

import model
from i2c_bus import FOLLOW_PAD_NS, now_ps
from i2c_top_bench import (
    CLK_NS,
    CLK_PS,
    FILE_LIST,
    HERE,
    ODR_CYCLES,
    ODR_PERIOD_NS,
    SENS_SAMPLES,
    SENS_STATUS,
    STATE_RUN,
    STATUS_STATE_MASK,
    STUCK_WINDOW_CYCLES,
    TOP_ADDRESS_SPACE_LIMIT,
    I2cTopBench,
    build_config,
    healthy_source,
    now_ns,
    top_plusargs,
)

# Register map (the SPI sequencer's specification, section 10): STATUS [5] STUCK, IRQ_STATUS [2]
# STUCK.
REG_IRQ_STATUS = 0x020
STATUS_STUCK = 5
IRQ_STUCK = 2
# The specification, section 8: the controller's done_i comes one cycle after the engine's
# response, and the window is the StuckWindowCycles cycles after the cycle of done_i.
DONE_AFTER_RESPONSE_CYCLES = 1
SAMPLE_BYTES = 6
BITS_PER_BYTE_CLOCKS = 9

# -------------------------------------------------------------------------------------------------
# Shared
# -------------------------------------------------------------------------------------------------


class MasterSdaRecord:
    """The edges at which the block's own SDA output enable (i2c_sda_oe_o) falls: the master
    letting go of SDA (for the STOP among others). The enable is a flop output, so each
    change lies on a rising clock edge."""

    def __init__(self, dut):
        self.handle = dut.i2c_sda_oe_o
        self.releases_ps: list[int] = []
        cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await self.handle.value_change
            value = self.handle.value
            if value.is_resolvable and int(value) == 0:
                self.releases_ps.append(now_ps())

    def last_before(self, time_ps):
        earlier = [release for release in self.releases_ps if release <= time_ps]
        return earlier[-1] if earlier else None


async def sensor_registers(bench, label, errors, clear=False):
    """STATUS of every slot (no STUCK, state RUN) and IRQ_STATUS (no STUCK); returns the SAMPLES
    counters. clear: write one to the STUCK bits found set (W1C), so that the next reading
    tells whether STUCK came again."""
    samples = []
    for sensor in range(bench.num_sensors):
        status = await bench.read_reg(bench.sensor_reg(sensor, SENS_STATUS))
        if status >> STATUS_STUCK & 1:
            errors.append(f"{label}: sensor {sensor} STATUS.STUCK set (STATUS 0x{status:08X})")
            if clear:
                await bench.write_reg(bench.sensor_reg(sensor, SENS_STATUS), 1 << STATUS_STUCK)
        if status & STATUS_STATE_MASK != STATE_RUN:
            errors.append(
                f"{label}: sensor {sensor} STATE {status & STATUS_STATE_MASK}, not RUN"
                f" ({STATE_RUN}); STATUS 0x{status:08X}"
            )
        samples.append(await bench.read_reg(bench.sensor_reg(sensor, SENS_SAMPLES)))
    irq = await bench.read_reg(REG_IRQ_STATUS)
    if irq >> IRQ_STUCK & 1:
        errors.append(f"{label}: IRQ_STATUS.STUCK set (IRQ_STATUS 0x{irq:03X})")
        if clear:
            await bench.write_reg(REG_IRQ_STATUS, 1 << IRQ_STUCK)
    return samples


def finish_into(bench, errors, per_sensor):
    """The bench's monitor and scoreboard checks, then no sample lost: every failure into
    errors."""
    try:
        expectation = bench.finish()
    except AssertionError as error:
        errors.append(str(error))
        try:
            expectation = bench.expectation()
        except AssertionError as model_error:
            errors.append(f"no sample-loss check: {model_error}")
            return None
    try:
        bench.check_no_loss(expectation, per_sensor)
    except AssertionError as error:
        errors.append(str(error))
    return expectation


def report(dut, errors):
    for text in errors:
        dut._log.error(text)
    assert not errors, f"{len(errors)} problem(s):\n  " + "\n  ".join(errors[:40])


# -------------------------------------------------------------------------------------------------
# 1. Re-read
# -------------------------------------------------------------------------------------------------

REREAD_ROUNDS_PER_SENSOR = 2
# Samples of a round: the one that starts the read, the one taken during it (held to the
# STOP), and the part's next one, an 800 Hz period after that (the part goes on at its rate).
SAMPLES_PER_ROUND = 3


@cocotb.test(timeout_time=(REREAD_ROUNDS_PER_SENSOR * 2 * 3 + 4) * ODR_CYCLES * CLK_NS,
             timeout_unit="ns")
async def reread_during_burst(dut):
    """Each sensor twice: a sample; the part's next one taken during the six-byte read of it,
    held by the target until the STOP; and the one after, an 800 Hz period later. The window
    after the read ends with INT high: the block reads the held sample again at once, with
    TIME the time base of the window's last cycle and no POLLED flag, and stays in RUN; the
    window after the re-read sees INT low, and the next sample is read as usual. Every beat
    equal to the model, no sample lost, no STUCK."""
    bench = I2cTopBench(dut, name="reread")
    await bench.start()
    master = MasterSdaRecord(dut)
    await bench.wait_init()
    await bench.wait_bus_quiet(200)
    timing = bench.timing
    read_cycles = timing.read_cycles(SAMPLE_BYTES)
    # The master's ACK slots and data bytes of the burst (section 4.1): 6 x 9 clocks from the
    # first data bit on; the new sample comes anywhere in them but the last clock.
    burst_cycles = (SAMPLE_BYTES * BITS_PER_BYTE_CLOCKS - 1) * timing.period
    errors = []
    cases = []
    for round_index in range(REREAD_ROUNDS_PER_SENSOR * bench.num_sensors):
        sensor = round_index % bench.num_sensors
        target = bench.targets[sensor]
        label = f"round {round_index}, sensor {sensor}"
        reads_before = len(bench.data_reads(sensor))
        samples_before = len(target.samples)
        await bench.fire_together([sensor])
        await bench.wait_for(target.transmitting, f"{label}: the read of the data registers",
                             2 * read_cycles, step=1)
        await bench.cycles(bench.rng.randrange(burst_cycles))
        held_ns = now_ns()
        if not target.produce_sample(bench.random_sample()):
            errors.append(f"{label}: the read had ended before the new sample came; the test's"
                          " timing is wrong")
            break
        await bench.wait_for(lambda: target.current is None, f"{label}: the read's STOP",
                             2 * read_cycles, step=1)
        if len(target.samples) != samples_before + 2 or not target.int_level:
            errors.append(f"{label}: the target did not load the held sample at the STOP")
            break
        # The part's next sample one data-rate period after the held one.
        target.start_data_ready(ODR_PERIOD_NS, phase_ns=held_ns + ODR_PERIOD_NS - now_ns(),
                                sample_source=healthy_source(random.Random(bench.rng.random())))
        # Section 6: the re-read is granted as soon as the window ends; give it its read
        # length and a few hand-offs.
        limit = STUCK_WINDOW_CYCLES + read_cycles + 4 * (timing.bus_free + 2)
        try:
            await bench.wait_for(
                lambda: len(bench.data_reads(sensor)) >= reads_before + 2 and not target.int_level,
                f"{label}: a second read (the re-read) after the read that ended with INT high",
                limit, step=5)
        except AssertionError as error:
            errors.append(str(error))
        await bench.wait_for(lambda: len(target.samples) >= samples_before + SAMPLES_PER_ROUND,
                             f"{label}: the part's next sample", 2 * ODR_CYCLES, step=50)
        target.stop_data_ready()
        await bench.wait_for(lambda: not target.int_level and target.current is None,
                             f"{label}: the last sample read", 3 * ODR_CYCLES, step=50)
        await bench.wait_bus_quiet(200)
        cases.append((sensor, reads_before, samples_before, label))
    await bench.cycles(200)
    samples = await sensor_registers(bench, "after the re-reads", errors)
    per_sensor = SAMPLES_PER_ROUND * REREAD_ROUNDS_PER_SENSOR
    for sensor, count in enumerate(samples):
        if count != per_sensor:
            errors.append(f"sensor {sensor}: SAMPLES reads {count}, {per_sensor} samples were taken")
    # The re-read as section 6 times it, computed from the wire and the master's SDA release,
    # beside the model's prediction below.
    received = bench.scoreboard.by_sensor()
    for sensor, reads_before, samples_before, label in cases:
        reads = bench.data_reads(sensor)
        beats = received.get(sensor, [])
        if len(reads) < reads_before + 2 or len(beats) < reads_before + 2:
            continue  # reported above
        first = reads[reads_before]
        stop_ps = model.to_ps(first["end_ns"])
        release_ps = master.last_before(stop_ps)
        if release_ps is None or stop_ps - release_ps >= CLK_PS:
            errors.append(f"{label}: no master SDA release in the cycle of the STOP at"
                          f" {first['end_ns']:.0f} ns")
            continue
        # INT as the target drove it around the STOP: fallen and risen between two clock
        # edges (the part's drop of less than a cycle), so the synchronizer saw it high.
        changes = [(t, level) for t, level in bench.int_lines.changes[sensor]
                   if first["end_ns"] <= t <= first["end_ns"] + 2 * CLK_NS]
        if [level for _, level in changes] != [0, 1] or len(
                {bench.timebase.edge_index_ps(model.to_ps(t)) for t, _ in changes}) != 1:
            errors.append(f"{label}: INT around the STOP {changes}, not a drop inside one cycle")
        response_cycle = bench.timebase.cycle_at(release_ps / 1000)
        last_window_cycle = response_cycle + DONE_AFTER_RESPONSE_CYCLES + STUCK_WINDOW_CYCLES
        want_time = bench.timebase.value_of_cycle(last_window_cycle)
        fields = beats[reads_before + 1].fields
        if fields["timestamp"] != want_time:
            errors.append(
                f"{label}: the re-read beat has TIME {fields['timestamp']}; the window's last"
                f" cycle (response in the cycle of time base {bench.timebase.value_of_cycle(response_cycle)},"
                f" done one cycle later, {STUCK_WINDOW_CYCLES} cycles) has time base {want_time}")
        if fields["flags"] != 0:
            errors.append(f"{label}: the re-read beat has flags {model.flag_text(fields['flags'])},"
                          " none expected (no POLLED, nothing pending, not the first beat)")
        if list(reads[reads_before + 1]["data"]) != list(bench.targets[sensor].samples[
                samples_before + 1].bytes6):
            errors.append(f"{label}: the second read did not return the held sample")
        # Pending in the window's last cycle, the re-read starts as soon as the bus is free
        # (t_BUF, section 4.5) and the scheduler has handed it over (section 10: 2 cycles).
        start_cycle = bench.timebase.cycle_at(reads[reads_before + 1]["start_ns"])
        latest = (max(last_window_cycle, response_cycle + timing.bus_free) + 2
                  + model.GRANT_MARGIN_CYCLES)
        bench.dut._log.info("%s: re-read beat TIME %d (response cycle %d + %d), started %d cycles"
                            " after the response", label, fields["timestamp"], response_cycle,
                            last_window_cycle - response_cycle, start_cycle - response_cycle)
        if start_cycle > latest:
            errors.append(f"{label}: the re-read started {start_cycle - response_cycle} cycles"
                          f" after the response, {latest - response_cycle} at the latest")
    finish_into(bench, errors, per_sensor)
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 2. STOP rise time
# -------------------------------------------------------------------------------------------------

# SDA reads high r cycles after the master lets it go: 15 (300 ns, the Fast-mode maximum of
# t_r), then 13, 14 and 12 (260, 280 and 240 ns), every SDA rise so slow; last 22 (440 ns:
# section 8's pull-up rise that takes 300 ns from 30 % to 70 % and reaches 70 % about 430 ns
# after the release) for the master's own releases only, since the target model's data hold
# of up to 500 ns plus such a rise would pass the 0.9 us of t_VD;DAT.
STOP_RISE_CYCLES = (15, 13, 14, 12, 22)
MASTER_ONLY_FROM = 22  # r at which only the master's releases rise slowly
PERIODS_PER_RISE = 8
STREAM_SENSORS = (0, 1)


class SlowSdaBench(I2cTopBench):
    """The top bench with every SDA rise landing in the r-th cycle after its release, so that
    the pin reads high at the r-th rising edge after the master's release at an edge."""

    def __init__(self, dut, name, rise_cycles):
        super().__init__(dut, name=name)
        self.rise_cycles = rise_cycles

    def set_rise_cycles(self, rise_cycles):
        self.rise_cycles = rise_cycles
        earliest, latest = (rise_cycles - 1) * CLK_PS + 1, rise_cycles * CLK_PS - 1
        if rise_cycles >= MASTER_ONLY_FROM:
            # The targets' releases as a line that follows the pad (the bench's default).
            pad_ps = int(round(FOLLOW_PAD_NS * 1000))
            self.bus.sda.set_delays(pad_ps, pad_ps)
            self.bus.sda.set_rise_window(earliest, latest, causes={"master"})
        else:
            self.bus.sda.set_rise_window(earliest, latest)

    def before_release(self):
        self.set_rise_cycles(self.rise_cycles)


@cocotb.test(timeout_time=(len(STOP_RISE_CYCLES) * PERIODS_PER_RISE + 6) * ODR_CYCLES * CLK_NS,
             timeout_unit="ns")
async def stop_rise_time(dut):
    """Two sensors at 800 Hz, default configuration, SDA reading high r cycles after the
    master lets it go, for r = 15, 13, 14, 12 and 22 in turn (eight periods each, from reset
    on): every read's STOP reaches the wire r cycles after the response, each target's INT falls
    in the cycle after it saw the STOP, and no sensor is flagged STUCK; every beat equals the
    model and no sample is lost."""
    bench = SlowSdaBench(dut, "stop_rise", STOP_RISE_CYCLES[0])
    await bench.start()
    master = MasterSdaRecord(dut)
    errors = []
    await bench.off_edge()
    bench.start_stream(list(STREAM_SENSORS))
    stages = []  # (r, from_ns, to_ns)
    stage_start = now_ns()
    total = len(STOP_RISE_CYCLES) * PERIODS_PER_RISE
    for stage, rise_cycles in enumerate(STOP_RISE_CYCLES):
        goal = (stage + 1) * PERIODS_PER_RISE
        await bench.wait_for(
            lambda: all(len(bench.targets[s].samples) >= goal for s in STREAM_SENSORS),
            f"r = {rise_cycles}: {goal} samples of each sensor", (PERIODS_PER_RISE + 2) * ODR_CYCLES,
            step=100)
        if goal == total:
            bench.stop_stream()
        # Change the rise time only with the bus idle and nobody's read due.
        await bench.wait_for(
            lambda: bench.bus_idle() and not any(t.int_level or t.addressed for t in bench.targets),
            "an idle bus", 2 * ODR_CYCLES, step=5)
        stages.append((rise_cycles, stage_start, now_ns()))
        stage_start = now_ns()
        if stage + 1 < len(STOP_RISE_CYCLES):
            bench.set_rise_cycles(STOP_RISE_CYCLES[stage + 1])
        await sensor_registers(bench, f"r = {rise_cycles}", errors, clear=True)
    await bench.wait_bus_quiet()
    await bench.cycles(200)
    # The bench did what the test says: the STOP of every data read on the wire in the r-th
    # cycle after the master's release, and the target's INT fall in the cycle after that.
    checked = 0
    for sensor in STREAM_SENSORS:
        for read in bench.data_reads(sensor):
            stop_ps = model.to_ps(read["end_ns"])
            rise_cycles = next((r for r, start, end in stages if start <= read["end_ns"] <= end), None)
            if rise_cycles is None:
                errors.append(f"sensor {sensor}: read ending at {read['end_ns']:.0f} ns outside the stages")
                continue
            release_ps = master.last_before(stop_ps)
            if release_ps is None or not ((rise_cycles - 1) * CLK_PS < stop_ps - release_ps
                                          < rise_cycles * CLK_PS):
                errors.append(f"sensor {sensor}: STOP at {read['end_ns']:.0f} ns,"
                              f" {(stop_ps - (release_ps or 0)) / 1000:.1f} ns after the master's"
                              f" release; r = {rise_cycles} cycles asked for")
            falls = [t for t, level in bench.int_lines.changes[sensor]
                     if level == 0 and t >= read["end_ns"]]
            stop_edge = bench.timebase.edge_index_ps(stop_ps)
            if not falls or bench.timebase.edge_index_ps(model.to_ps(falls[0])) != stop_edge + 1:
                errors.append(f"sensor {sensor}: INT fall after the STOP at {read['end_ns']:.0f} ns"
                              f" at {falls[:1]}, not in the next cycle")
            checked += 1
    if checked != len(STREAM_SENSORS) * total:
        errors.append(f"{checked} data reads checked, {len(STREAM_SENSORS) * total} samples produced")
    bench.dut._log.info("stages %s; %d reads checked", stages, checked)
    finish_into(bench, errors, total)
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# pytest entry points: one simulation per cocotb test, each with its own seed name
# -------------------------------------------------------------------------------------------------

DEFAULT_CONFIG = build_config()


def _run(testcase):
    import simrun

    simrun.run(
        "ivory_accel_i2c_seq",
        "test_i2c_top_stuck_window",
        "i2c_top_stuck_window",
        f"i2c_top_{testcase}",
        plusargs=top_plusargs(DEFAULT_CONFIG),
        testcase=testcase,
        file_list=FILE_LIST,
        tests_dir=HERE,
        address_space_limit=TOP_ADDRESS_SPACE_LIMIT,
    )


def test_i2c_reread_during_burst():
    _run("reread_during_burst")


def test_i2c_stop_rise_time():
    _run("stop_rise_time")
