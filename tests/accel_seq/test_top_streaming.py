"""Top-level tests of ivory_accel_seq: init sequence, steady streaming, latency, data-ready
corner cases and backpressure, every beat checked against the transaction model.

Each cocotb test drives the block's pins through plant models of the sensors, runs the SPI
bus monitor, and compares the AXI4-Stream output with model.py at the end. The pytest
functions at the bottom build the default top and the wrapper top for one and for eight
sensors, and run one cocotb test per seed name.
"""

from __future__ import annotations

import random
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge, Timer

import model
import pkg_structs
from sigrok_spi import SpiTraceRecorder, decode_writes
from top_bench import CLK_NS, ODR_PERIOD_NS, OFF_EDGE_NS, TopBench, now_ns

ODR_PERIOD_CYCLES = ODR_PERIOD_NS // CLK_NS

# Latency targets of the specification, section 12 (the customer's figures).
LIMIT_ONE_SENSOR = 760
LIMIT_FOUR_SENSORS = 3040
LIMIT_EIGHT_SENSORS = 15625

FLAG_DROP = pkg_structs.FLAG_DROP
FLAG_OVERRUN = pkg_structs.FLAG_OVERRUN
FLAG_FIRST = pkg_structs.FLAG_FIRST


def has_flag(beat, bit) -> bool:
    return bool(beat.fields["flags"] >> bit & 1)


class Bench(TopBench):
    """The block with its sensors, bus monitor, stream sink and scoreboard."""

    def __init__(self, dut, num_sensors, trace_path=None, name="top"):
        super().__init__(dut, num_sensors)
        self.name = name
        self.latency_lines = []
        self.trace_path = trace_path
        self.recorder = None

    def before_release(self):
        if self.trace_path is not None:
            self.recorder = SpiTraceRecorder(
                self.trace_path,
                self.dut.spi_sclk_o,
                self.dut.spi_ncs_o,
                self.num_sensors,
                self.dut.spi_sdio_o,
                self.dut.spi_sdio_oe_o,
            )
            self.recorder.start()

    # ---------------------------------------------------------------------------------------------

    async def cycles(self, count):
        """A delay of `count` clock periods (the phase to the clock kept)."""
        await self.delay(count)

    def init_done(self, sensor):
        init_count = len(model.expected_init_transactions())
        return len(self.plants[sensor].transactions) >= init_count

    async def wait_init(self, poll_cycles=50):
        while not all(self.init_done(sensor) for sensor in range(self.num_sensors)):
            await self.cycles(poll_cycles)

    async def wait_bus_quiet(self, quiet_cycles=40, poll_cycles=5):
        """Wait until no nCS is low and none rose within quiet_cycles."""
        while True:
            if self.bus_idle() and now_ns() - self.last_transfer_end_ns() >= quiet_cycles * CLK_NS:
                return
            await self.cycles(poll_cycles)

    def data_reads(self, sensor):
        return self.plants[sensor].transactions[len(model.expected_init_transactions()) :]

    async def wait_beats(self, count, poll_cycles=20):
        while len(self.scoreboard.received) < count:
            await self.cycles(poll_cycles)

    def expectation(self, check_watchdog=True):
        return model.expect(
            self.cfg,
            self.timebase,
            self.int_lines.changes,
            {sensor: plant.transactions for sensor, plant in enumerate(self.plants)},
            now_ns(),
            ready_changes=self.tready_changes,
            ready_initial=self.tready_initial,
            check_watchdog=check_watchdog,
        )

    def finish(self, check_watchdog=True):
        """Bus monitor, plant and scoreboard checks; returns the model's expectation."""
        problems = self.bus_problems()
        expectation = self.expectation(check_watchdog)
        try:
            self.scoreboard.check(expectation)
        except AssertionError as error:
            problems.append(str(error))
        if problems:
            raise AssertionError("\n".join(problems))
        return expectation

    def tvalid_ns(self, beat):
        """Start of the cycle in which a beat's tvalid was high first (tready held high)."""
        return beat.time_ns - CLK_NS

    def latency_cycles(self, rise_ns, beat):
        return self.timebase.cycles_between(rise_ns, self.tvalid_ns(beat))


def sample_source(rng):
    """Six data bytes per sample: mostly random, sometimes full scale or all 0xFF."""

    def next_sample():
        choice = rng.randrange(16)
        if choice == 0:
            return [0xFF] * 6  # floating SDIO pattern: SUSPECT
        if choice == 1:
            return [0xF0, 0x7F, 0x00, 0x80, 0x0F, 0x00]  # +2047, -2048, 0
        if choice == 2:
            return [0x00, 0x80, 0xF0, 0x7F, 0xF0, 0xFF]  # -2048, +2047, -1
        return [rng.randrange(256) for _ in range(6)]

    return next_sample


def report_latency(bench, name, cycles, limit):
    """Print a measured figure and keep the test's figures in the build folder."""
    line = f"LATENCY {name} cycles={cycles} limit={limit}"
    print(line, flush=True)
    bench.dut._log.info(line)
    bench.latency_lines.append(line)
    (Path.cwd() / f"{bench.name}.latency.txt").write_text("\n".join(bench.latency_lines) + "\n")


def check_no_loss(bench, expectation, per_sensor):
    """Every sample each plant generated was read once and arrived as one beat."""
    errors = []
    received = bench.scoreboard.by_sensor()
    for sensor, plant in enumerate(bench.plants):
        samples = plant.samples
        if len(samples) != per_sensor:
            errors.append(
                f"sensor {sensor}: the plant generated {len(samples)} samples, not {per_sensor}"
            )
        unread = [index for index, sample in enumerate(samples) if sample.read_bytes is None]
        if unread:
            errors.append(f"sensor {sensor}: samples {unread} never read")
        changed = [
            index
            for index, sample in enumerate(samples)
            if sample.read_bytes is not None and list(sample.read_bytes) != list(sample.bytes6)
        ]
        if changed:
            errors.append(f"sensor {sensor}: samples {changed} read with other bytes")
        reads = expectation.reads[sensor]
        served = [list(sample.read_bytes or []) for sample in samples]
        if [list(read["data"]) for read in reads] != served:
            errors.append(f"sensor {sensor}: DATA reads on the bus differ from the plant's samples")
        rises = [run.rise_ns for run in expectation.runs[sensor] if run.qualifies]
        if rises != [sample.int_rise_ns for sample in samples]:
            errors.append(f"sensor {sensor}: qualified INT rises differ from the plant's samples")
        seqs = [beat.fields["seq"] for beat in received.get(sensor, [])]
        if seqs != [index & 0xFF for index in range(per_sensor)]:
            errors.append(
                f"sensor {sensor}: sequence {seqs[:8]}... is not 0..{per_sensor - 1} without a gap"
            )
        if expectation.dropped(sensor):
            dropped = len(expectation.dropped(sensor))
            errors.append(f"sensor {sensor}: {dropped} beats dropped with tready high")
    if errors:
        raise AssertionError("\n".join(errors))


async def check_timebase(bench):
    """timebase_o against the model's time base (the design's output, checked, not used)."""
    await RisingEdge(bench.dut.clk_i)
    seen = int(bench.dut.timebase_o.value)  # value before this edge
    want = bench.timebase.value_at(now_ns() - CLK_NS / 2)
    assert seen == want, f"timebase_o = {seen}, the specification's time base gives {want}"


# -------------------------------------------------------------------------------------------------
# 1. Init sequence
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def init_sequence(dut):
    """Each sensor gets the four init writes in order, each read back; sigrok-cli agrees."""
    trace = Path.cwd() / "init_sequence_spi.vcd"
    bench = Bench(dut, 4, trace_path=trace)
    await bench.start()
    await bench.wait_init()
    await bench.cycles(1000)
    bench.recorder.close()
    errors = []
    want_writes = model.init_writes()
    for sensor, plant in enumerate(bench.plants):
        errors += model.check_init_transactions(sensor, plant.transactions)
        if len(plant.transactions) != len(model.expected_init_transactions()):
            errors.append(f"sensor {sensor}: {len(plant.transactions)} transactions, expected 8")
        writes = [(addr, value) for addr, value, _ in plant.write_log]
        if writes != want_writes:
            errors.append(f"sensor {sensor}: plant saw writes {writes}, expected {want_writes}")
        readbacks = plant.transactions[1::2]
        for entry, readback in zip(model.DEFAULT_INIT_TABLE, readbacks):
            if list(readback["data"]) != [entry.data]:
                errors.append(
                    f"sensor {sensor}: readback of 0x{entry.addr:02X} returned {readback['data']}"
                )
        decoded = decode_writes(trace, sensor)
        if list(decoded) != want_writes:
            errors.append(f"sensor {sensor}: sigrok-cli decoded {decoded}, expected {want_writes}")
    bench.finish()
    assert not errors, "\n".join(errors)


# -------------------------------------------------------------------------------------------------
# 2. Steady streaming
# -------------------------------------------------------------------------------------------------

STEADY_PERIODS = 64


async def stream_until(bench, samples_per_sensor, phases_ns, sources):
    """Run every plant's data-ready until it has generated samples_per_sensor samples."""
    await RisingEdge(bench.dut.clk_i)
    for plant, phase, source in zip(bench.plants, phases_ns, sources):
        plant.start_data_ready(ODR_PERIOD_NS, phase_ns=phase, sample_source=source)
    running = set(range(bench.num_sensors))
    while running:
        await bench.cycles(200)
        for sensor in sorted(running):
            if len(bench.plants[sensor].samples) >= samples_per_sensor:
                bench.plants[sensor].stop_data_ready()
                running.discard(sensor)


def random_phases(bench):
    """Independent phases, each a few ns past a clock edge."""
    return [
        bench.rng.randrange(ODR_PERIOD_CYCLES) * CLK_NS + OFF_EDGE_NS
        for _ in range(bench.num_sensors)
    ]


def check_arrival_phases(bench):
    """The INT edges reached the pins at phases spread over the clock cycle, none on an edge
    (the bench's asynchronous arrival is in effect)."""
    phases_ps = [
        model.to_ps(time_ns - bench.first_edge_ns) % model.to_ps(CLK_NS)
        for changes in bench.int_lines.changes.values()
        for time_ns, _ in changes
    ]
    on_edge = sum(1 for phase in phases_ps if phase == 0)
    spread = {phase // 1000 for phase in phases_ps}
    errors = []
    if on_edge:
        errors.append(f"{on_edge} INT edges landed exactly on a rising clock edge")
    if len(phases_ps) >= 200 and len(spread) < CLK_NS:
        errors.append(f"INT edges landed in only {len(spread)} of the {CLK_NS} ns of the cycle")
    return errors


@cocotb.test(timeout_time=(STEADY_PERIODS + 4) * ODR_PERIOD_CYCLES * CLK_NS, timeout_unit="ns")
async def steady_streaming(dut):
    """Four sensors at 3200 Hz for 64 periods, tready high: every beat model-equal, none lost."""
    bench = Bench(dut, 4)
    await bench.start()
    phases = random_phases(bench)
    sources = [sample_source(random.Random(bench.rng.random())) for _ in range(bench.num_sensors)]
    dut._log.info("data-ready phases (ns): %s", phases)
    await stream_until(bench, STEADY_PERIODS, phases, sources)
    await bench.wait_bus_quiet()
    await bench.cycles(200)
    await check_timebase(bench)
    expectation = bench.finish()
    check_no_loss(bench, expectation, STEADY_PERIODS)
    errors = check_arrival_phases(bench)
    assert not errors, "\n".join(errors)


# -------------------------------------------------------------------------------------------------
# 3. Latency
# -------------------------------------------------------------------------------------------------


def preset_sample(bench, sensor):
    """New random bytes in a plant's data registers, for reads driven by set_int()."""
    for offset in range(model.SAMPLE_BYTES):
        bench.plants[sensor].regs[model.REG_DATAX0 + offset] = bench.rng.randrange(256)


async def fire_together(bench, sensors):
    """Raise INT of every sensor listed in the same instant, between clock edges; returns the
    earliest time a rise reached its pin (they all land in the same cycle)."""
    for sensor in sensors:
        preset_sample(bench, sensor)
    await bench.off_edge()
    arrivals = [bench.plants[sensor].set_int(1) for sensor in sensors]
    return min(arrivals)


def last_granted(bench):
    """Last sensor granted a DATA read so far, from the transactions (reset: none, so N-1)."""
    latest = None
    for sensor in range(bench.num_sensors):
        reads = bench.data_reads(sensor)
        if reads and (latest is None or reads[-1]["start_ns"] > latest[0]):
            latest = (reads[-1]["start_ns"], sensor)
    return bench.num_sensors - 1 if latest is None else latest[1]


def reads_after(bench, time_ns):
    reads = []
    for sensor in range(bench.num_sensors):
        reads += [
            (read["start_ns"], sensor, read)
            for read in bench.data_reads(sensor)
            if read["start_ns"] > time_ns
        ]
    return sorted(reads, key=lambda item: item[0])


def check_back_to_back(bench, reads, order):
    """Reads in the expected order, each one starting right after the gap that ends the last."""
    errors = []
    sensors = [sensor for _, sensor, _ in reads]
    if sensors != order:
        errors.append(f"DATA reads in order {sensors}, round-robin gives {order}")
    limit = (bench.cfg.gap_cycles() + 4) * CLK_NS
    for (_, _, earlier), (_, sensor, later) in zip(reads, reads[1:]):
        idle = later["start_ns"] - earlier["end_ns"]
        if idle > limit:
            errors.append(
                f"sensor {sensor}: read started {idle / CLK_NS:.0f} cycles after the last ended"
            )
    return errors


@cocotb.test(timeout_time=40_000 * CLK_NS, timeout_unit="ns")
async def latency(dut):
    """INT rise to tvalid: one sensor with the bus idle, then four sensors in the same cycle."""
    bench = Bench(dut, 4, name="latency")
    await bench.start()
    await bench.wait_init()
    await bench.wait_bus_quiet(100)

    sensor = bench.rng.randrange(bench.num_sensors)
    rise = await fire_together(bench, [sensor])
    await bench.wait_beats(1)
    one = bench.latency_cycles(rise, bench.scoreboard.received[0])
    report_latency(bench, "one_sensor", one, LIMIT_ONE_SENSOR)

    await bench.wait_bus_quiet(100)
    order = model.data_round_robin_order(last_granted(bench), set(range(4)), 4)
    rise = await fire_together(bench, range(4))
    await bench.wait_beats(5)
    four = bench.latency_cycles(rise, bench.scoreboard.received[-1])
    report_latency(bench, "four_sensors", four, LIMIT_FOUR_SENSORS)
    errors = check_back_to_back(bench, reads_after(bench, rise), order)

    await bench.wait_bus_quiet(100)
    bench.finish()
    assert one <= LIMIT_ONE_SENSOR, f"one sensor: {one} cycles, limit {LIMIT_ONE_SENSOR}"
    assert four <= LIMIT_FOUR_SENSORS, f"four sensors: {four} cycles, limit {LIMIT_FOUR_SENSORS}"
    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def latency_eight(dut):
    """NUM_SENSORS = 8: eight sensors fire in the same cycle, all served within one period."""
    bench = Bench(dut, 8, name="latency_eight")
    await bench.start()
    await bench.wait_init()
    await bench.wait_bus_quiet(100)
    order = model.data_round_robin_order(last_granted(bench), set(range(8)), 8)
    rise = await fire_together(bench, range(8))
    await bench.wait_beats(8)
    received = bench.scoreboard.received
    eight = bench.latency_cycles(rise, received[-1])
    report_latency(bench, "eight_sensors", eight, LIMIT_EIGHT_SENSORS)
    errors = check_back_to_back(bench, reads_after(bench, rise), order)
    await bench.wait_bus_quiet(100)
    bench.finish()
    assert eight <= LIMIT_EIGHT_SENSORS, f"eight: {eight} cycles, limit {LIMIT_EIGHT_SENSORS}"
    assert not errors, "\n".join(errors)


# -------------------------------------------------------------------------------------------------
# 4. Corner cases
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=40_000 * CLK_NS, timeout_unit="ns")
async def same_cycle_ints(dut):
    """Two INTs qualifying in the same cycle are both served, back to back, model-equal; OVERRUN."""
    bench = Bench(dut, 4)
    await bench.start()
    await bench.wait_init()
    errors = []
    for pair in ((1, 3), (0, 2), (2, 3)):
        await bench.wait_bus_quiet(100)
        order = model.data_round_robin_order(last_granted(bench), set(pair), 4)
        rise = await fire_together(bench, pair)
        await bench.cycles(3 * bench.cfg.sample_read_cycles())
        reads = reads_after(bench, rise)
        if len(reads) != 2:
            errors.append(f"sensors {pair}: {len(reads)} reads after the INTs, expected 2")
        errors += check_back_to_back(bench, reads, order)

    # Four together; the sensor served last sees INT fall and rise again while it waits:
    # a second data-ready before its grant, so its beat carries OVERRUN and the newer stamp.
    await bench.wait_bus_quiet(100)
    order = model.data_round_robin_order(last_granted(bench), set(range(4)), 4)
    last = order[-1]
    rise = await fire_together(bench, range(4))
    await bench.cycles(bench.cfg.sample_read_cycles())
    bench.plants[last].set_int(0)
    await bench.cycles(4)
    bench.plants[last].set_int(1)
    await bench.cycles(4 * bench.cfg.sample_read_cycles())
    errors += check_back_to_back(bench, reads_after(bench, rise), order)
    await bench.wait_bus_quiet(100)
    expectation = bench.finish()
    overrun = [beat for beat in expectation.kept(last) if has_flag(beat, FLAG_OVERRUN)]
    if len(overrun) != 1:
        errors.append(f"sensor {last}: {len(overrun)} OVERRUN beats for the second INT, not 1")
    assert not errors, "\n".join(errors)


async def raise_int_when(bench, sensor, condition, poll_ns=200):
    while not condition():
        await Timer(poll_ns, unit="ns")
    await bench.off_edge()
    return bench.plants[sensor].set_int(1)


@cocotb.test(timeout_time=40_000 * CLK_NS, timeout_unit="ns")
async def int_high_at_init_exit(dut):
    """INT already high when a sensor leaves INIT: served once at once, with FIRST."""
    bench = Bench(dut, 4)
    await bench.start()
    preset = {}
    for plant in bench.plants:
        preset[plant.index] = [bench.rng.randrange(256) for _ in range(6)]
        for offset, value in enumerate(preset[plant.index]):
            plant.regs[model.REG_DATAX0 + offset] = value
    # Sensor 1: INT rises during its first init write's readback. Sensor 3: INT rises right
    # after the INT_ENABLE write, before its readback, as a real part's data-ready would.
    early = cocotb.start_soon(raise_int_when(bench, 1, lambda: len(bench.plants[1].write_log) >= 1))
    late = cocotb.start_soon(raise_int_when(bench, 3, lambda: len(bench.plants[3].write_log) >= 4))
    await bench.wait_init()
    rise_early = await early
    rise_late = await late
    await bench.wait_bus_quiet(100)
    await bench.cycles(3000)
    errors = []
    init_count = len(model.expected_init_transactions())
    for sensor, rise in ((1, rise_early), (3, rise_late)):
        transactions = bench.plants[sensor].transactions
        readback_end = transactions[init_count - 1]["end_ns"]
        if not rise < readback_end:
            errors.append(f"sensor {sensor}: INT rose at {rise} ns, INIT ended {readback_end} ns")
        reads = bench.data_reads(sensor)
        if len(reads) != 1:
            errors.append(f"sensor {sensor}: {len(reads)} DATA reads, expected exactly one")
        elif list(reads[0]["data"]) != preset[sensor]:
            errors.append(f"sensor {sensor}: plant served {reads[0]['data']}, not {preset[sensor]}")
        if bench.plants[sensor].int_level:
            errors.append(f"sensor {sensor}: INT still high after the read")
    for sensor in (0, 2):
        if bench.data_reads(sensor):
            errors.append(f"sensor {sensor}: DATA read without data-ready")
    bench.finish()
    received = bench.scoreboard.by_sensor()
    for sensor in (1, 3):
        beats = received.get(sensor, [])
        if len(beats) != 1 or not has_flag(beats[0], FLAG_FIRST):
            errors.append(f"sensor {sensor}: {len(beats)} beats, expected one with FIRST")
    assert not errors, "\n".join(errors)


async def int_pulse(bench, sensor, cycles_high):
    """A pin pulse sampled high at exactly cycles_high rising edges (starts between edges)."""
    bench.plants[sensor].set_int(1)
    await Timer(cycles_high * CLK_NS, unit="ns")
    bench.plants[sensor].set_int(0)


async def wait_ncs_fall(bench, sensor):
    """Wait until nCS of sensor is low (a transfer of it has started)."""
    return await bench.wait_ncs_level(sensor, 0)


async def wait_ncs_rise(bench, sensor):
    """Wait for nCS of sensor to rise (the end of its transfer in progress)."""
    return await bench.wait_ncs_level(sensor, 1)


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def glitch_at_burst_end(dut):
    """A 7-cycle INT glitch just as a burst ends starts no transfer, on that sensor or another."""
    bench = Bench(dut, 4)
    await bench.start()
    await bench.wait_init()
    glitch = bench.cfg.glitch_cycles - 1
    errors = []
    for reader in range(4):
        other = (reader + 1 + bench.rng.randrange(3)) % 4
        third = sorted({0, 1, 2, 3} - {reader, other})[bench.rng.randrange(2)]
        await bench.wait_bus_quiet(100)
        await fire_together(bench, [reader])
        await wait_ncs_fall(bench, reader)
        # Third sensor: a glitch that starts four cycles before nCS rises and ends after it.
        await Timer((bench.cfg.sample_read_cycles() - 4) * CLK_NS + OFF_EDGE_NS, unit="ns")
        cocotb.start_soon(int_pulse(bench, third, glitch))
        end = await wait_ncs_rise(bench, reader)
        # Another sensor: a glitch from the cycle in which nCS rose.
        await Timer(OFF_EDGE_NS, unit="ns")
        cocotb.start_soon(int_pulse(bench, other, glitch))
        # The sensor just read: its INT fell with nCS; a glitch two cycles later.
        await Timer(2 * CLK_NS, unit="ns")
        cocotb.start_soon(int_pulse(bench, reader, glitch))
        await bench.cycles(2000)
        late = reads_after(bench, end)
        if late:
            sensors = [sensor for _, sensor, _ in late]
            errors.append(f"round {reader}: transfers of sensors {sensors} after the glitches")
    bench.finish()
    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=150_000 * CLK_NS, timeout_unit="ns")
async def random_int_pulses(dut):
    """Random INT pulses: 1..7 cycles never start a transfer, 8 or more always do."""
    bench = Bench(dut, 4)
    await bench.start()
    await bench.wait_init()
    await bench.wait_bus_quiet(100)
    rng = bench.rng
    glitch = bench.cfg.glitch_cycles
    lengths = [n for n in range(1, glitch) for _ in range(4)] + [glitch] * 6
    lengths += [rng.randrange(glitch + 1, 3 * glitch) for _ in range(14)]
    rng.shuffle(lengths)
    long_pulses = {sensor: 0 for sensor in range(4)}
    short_pulses = {sensor: 0 for sensor in range(4)}

    def free(sensor):
        # A sensor with a long pulse not yet read gets no further pulse: it would be an overrun.
        plant = bench.plants[sensor]
        return not plant.selected and len(bench.data_reads(sensor)) == long_pulses[sensor]

    for length in lengths:
        while True:
            candidates = [sensor for sensor in range(4) if length < glitch or free(sensor)]
            if candidates:
                break
            await bench.cycles(50)
        sensor = rng.choice(candidates)
        if length >= glitch:
            preset_sample(bench, sensor)
        await bench.off_edge()
        await int_pulse(bench, sensor, length)
        if length >= glitch:
            long_pulses[sensor] += 1
        else:
            short_pulses[sensor] += 1
        await bench.cycles(rng.randrange(3, 60))
    while not all(free(sensor) for sensor in range(4)):
        await bench.cycles(100)
    await bench.wait_bus_quiet(100)
    await bench.cycles(500)
    errors = []
    for sensor in range(4):
        reads = len(bench.data_reads(sensor))
        if reads != long_pulses[sensor]:
            errors.append(
                f"sensor {sensor}: {reads} DATA reads for {long_pulses[sensor]} pulses of"
                f" {glitch}+ cycles and {short_pulses[sensor]} shorter ones"
            )
    dut._log.info("pulses: long %s short %s", long_pulses, short_pulses)
    bench.finish()
    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=12 * ODR_PERIOD_CYCLES * CLK_NS, timeout_unit="ns")
async def one_sensor_streaming(dut):
    """NUM_SENSORS = 1: init, then a few 3200 Hz periods, every beat model-equal, none lost."""
    bench = Bench(dut, 1)
    await bench.start()
    periods = 6
    sources = [sample_source(random.Random(bench.rng.random()))]
    await stream_until(bench, periods, random_phases(bench), sources)
    await bench.wait_bus_quiet()
    await bench.cycles(200)
    expectation = bench.finish()
    check_no_loss(bench, expectation, periods)


# -------------------------------------------------------------------------------------------------
# 5. Backpressure
# -------------------------------------------------------------------------------------------------

HOLD_PERIODS = 10


@cocotb.test(timeout_time=24 * ODR_PERIOD_CYCLES * CLK_NS, timeout_unit="ns")
async def backpressure(dut):
    """tready low for ten periods: 16 beats kept, the rest dropped, DROP next; random tready."""
    bench = Bench(dut, 4)
    await bench.start()
    sources = [sample_source(random.Random(bench.rng.random())) for _ in range(4)]
    await RisingEdge(dut.clk_i)
    for plant, phase, source in zip(bench.plants, random_phases(bench), sources):
        plant.start_data_ready(ODR_PERIOD_NS, phase_ns=phase, sample_source=source)
    while not all(len(plant.samples) >= 2 for plant in bench.plants):
        await bench.cycles(200)
    await bench.wait_bus_quiet()
    hold_start = now_ns()
    bench.sink.pause = True
    await bench.cycles(HOLD_PERIODS * ODR_PERIOD_CYCLES)
    await bench.wait_bus_quiet()
    hold_end = now_ns()
    bench.sink.pause = False
    await bench.cycles(2 * ODR_PERIOD_CYCLES)
    random_start = now_ns()
    bench.sink.set_pause_generator(iter(lambda: bench.rng.random() < 0.5, None))
    await bench.cycles(3 * ODR_PERIOD_CYCLES)
    bench.sink.clear_pause_generator()
    bench.sink.pause = False
    random_end = now_ns()
    await bench.cycles(ODR_PERIOD_CYCLES)
    for plant in bench.plants:
        plant.stop_data_ready()
    await bench.wait_bus_quiet()
    await bench.cycles(200)
    expectation = bench.finish()

    errors = []
    beats = [beat for sensor in expectation.beats for beat in expectation.beats[sensor]]
    in_hold = [beat for beat in beats if hold_start < beat.read_end_ns < hold_end]
    kept_in_hold = [beat for beat in in_hold if not beat.dropped]
    dropped = [beat for beat in beats if beat.dropped]
    if len(kept_in_hold) != bench.cfg.fifo_depth:
        errors.append(
            f"{len(kept_in_hold)} of {len(in_hold)} frames kept while tready was low,"
            f" expected {bench.cfg.fifo_depth}"
        )
    if len(dropped) != len(in_hold) - bench.cfg.fifo_depth or not dropped:
        errors.append(f"{len(dropped)} frames dropped, {len(in_hold)} read while tready was low")
    in_random = [beat for beat in beats if random_start < beat.read_end_ns < random_end]
    if not in_random:
        errors.append("no frame while tready was random")
    received = bench.scoreboard.received
    with_drop = [beat for beat in received if has_flag(beat, FLAG_DROP)]
    after = sorted(
        (beat for beat in beats if beat.read_end_ns > hold_end), key=lambda beat: beat.read_end_ns
    )
    if len(with_drop) != 1 or not after or with_drop[0].fields["seq"] != after[0].fields["seq"] or (
        with_drop[0].fields["sensor"] != after[0].fields["sensor"]
    ):
        errors.append(f"{len(with_drop)} beats carry DROP; expected the first one after the drops")
    for sensor, sensor_beats in bench.scoreboard.by_sensor().items():
        seqs = [beat.fields["seq"] for beat in sensor_beats]
        missing = sorted(set(range(len(expectation.beats.get(sensor, [])))) - set(seqs))
        want_missing = [beat.fields["seq"] for beat in expectation.dropped(sensor)]
        if missing != want_missing:
            errors.append(f"sensor {sensor}: sequence gaps {missing}, drops {want_missing}")
    dut._log.info(
        "backpressure: %d frames in the hold, %d kept, %d dropped; %d frames with random tready",
        len(in_hold),
        len(kept_in_hold),
        len(dropped),
        len(in_random),
    )
    assert not errors, "\n".join(errors)


# -------------------------------------------------------------------------------------------------
# Model self-checks (pure Python, no simulator)
# -------------------------------------------------------------------------------------------------


def test_model_axis_assembly():
    """Axis values typed from the specification's assembly rule, computed by hand."""
    assert model.assemble_axis(0xF0, 0x7F) == 0x07FF  # +2047
    assert model.assemble_axis(0x00, 0x80) == 0xF800  # -2048
    assert model.assemble_axis(0xF0, 0xFF) == 0xFFFF  # -1
    assert model.assemble_axis(0x1F, 0x00) == 0x0001  # low nibble of DATAx0 is dropped
    assert model.assemble_axis(0x30, 0x12) == 0x0123
    fields = model.make_beat_fields(2, 0x12345678, 0x101, 0x4F, [0xFF] * 6, first=True)
    value = pkg_structs.pack("sample_beat_t", **fields)
    assert value & 0xFFFFFFFF == 0x12345678
    assert (value >> 32) & 0x7 == 2
    assert (value >> 40) & 0xFF == 0x12  # SUSPECT | FIRST
    assert (value >> 48) & 0xFF == 0x01  # sequence number wraps at 8 bits
    assert (value >> 56) & 0xFF == 0x4F
    assert (value >> 64) & 0xFFFF == 0xFFFF


def test_model_timebase_and_qualifier():
    """Time base zero at the second edge after reset release; 8 high samples qualify, 7 do not."""
    cfg = model.Config()
    timebase = model.TimeBase(207.0)  # edges at 220, 240: zero in the cycle from 240 ns
    assert timebase.zero_edge_ns == 240.0
    assert timebase.value_at(240.0) == 0 and timebase.value_at(259.9) == 0
    assert timebase.value_at(260.0) == 1
    rise = 240.0 + 100 * 20 + 7  # in the cycle where the time base reads 100
    changes = [(rise, 1), (rise + 7 * 20, 0), (rise + 400, 1), (rise + 400 + 8 * 20, 0)]
    runs = model.int_high_runs(0, changes, timebase, cfg, 100_000.0)
    assert [run.samples for run in runs] == [7, 8]
    assert [run.qualifies for run in runs] == [False, True]
    assert runs[1].stamp == 120
    # Qualify ten cycles after the cycle of the rise (specification section 5).
    assert timebase.cycle_at(runs[1].qualify_ns) - timebase.cycle_at(runs[1].rise_ns) == 10


def test_model_fifo_drop_rule():
    """Drop-newest at depth 2: frames meeting a full FIFO are dropped, the next one gets DROP."""
    cfg = model.Config(fifo_depth=2)
    timebase = model.TimeBase(7.0)
    ready = model.ReadyWave([(1000.0, 0), (50_000.0, 1)], 1, timebase)
    beats = []
    for index, end in enumerate([2000.0, 10_000.0, 20_000.0, 30_000.0, 60_000.0, 70_000.0]):
        fields = model.make_beat_fields(0, index, index, 0x4F, [index] * 6)
        beats.append(
            model.ExpectedBeat(
                fields=fields, read_start_ns=end - 100, read_end_ns=end, rise_ns=None
            )
        )
    outcome = model.apply_fifo(beats, ready, cfg)
    assert outcome == [False, False, True, True, False, False]
    flags = [beat.fields["flags"] & 1 for beat in beats]
    assert flags == [0, 0, 0, 0, 1, 0]


def test_random_arrival_phases():
    """INT changes land one cycle after the request at a phase strictly between edges, in order
    per pin, so a pulse asked for over n cycles is high at n rising edges; read-data delays stay
    inside t_SDO and off the edges."""
    from plant import RandomArrival, T_SDO_NS

    arrival = RandomArrival(random.Random("arrival self-check"), 20, 10)
    period, first = 20_000, 10_000
    phases = set()
    for cycle in range(2000):
        for offset in (0, 1, 7_000, 19_999):
            request = first + cycle * period + offset
            landing = arrival.landing_ps(request)
            assert (landing - first) // period == cycle + 1
            assert (landing - first) % period != 0
            phases.add((landing - first) % period // 1000)
        width = 1 + cycle % 9
        rise = arrival.landing_ps(first + cycle * period + 7_000)
        fall = arrival.landing_ps(first + (cycle + width) * period + 7_000, after_ps=rise)
        high_edges = (fall - first) // period - (rise - first) // period
        assert high_edges == width
        again = arrival.landing_ps(first + cycle * period + 7_000, after_ps=rise)
        assert again >= rise and (again - first) // period == cycle + 1
    assert phases == set(range(20)), "every ns of the cycle is drawn"
    for _ in range(5000):
        now = first + 123 * period
        delay = arrival.delay_within_ps(now, T_SDO_NS * 1000)
        assert 1 <= delay <= T_SDO_NS * 1000 and (now + delay - first) % period != 0


def test_model_round_robin():
    assert model.data_round_robin_order(3, {0, 1, 2, 3}, 4) == [0, 1, 2, 3]
    assert model.data_round_robin_order(1, {0, 1, 3}, 4) == [3, 0, 1]


# -------------------------------------------------------------------------------------------------
# pytest entry points: one simulation per cocotb test, each with its own seed name
# -------------------------------------------------------------------------------------------------

WRAPPERS = Path(__file__).resolve().parent / "wrappers"


def _run(testcase, toplevel="ivory_accel_seq", build="top_default", extra=(), parameters=None):
    import simrun

    simrun.run(
        toplevel,
        "test_top_streaming",
        build,
        testcase,
        extra_sources=extra,
        parameters=parameters,
        testcase=testcase,
        address_space_limit=simrun.TOP_LEVEL_ADDRESS_SPACE_LIMIT,
    )


def test_init_sequence():
    _run("init_sequence")


def test_steady_streaming():
    _run("steady_streaming")


def test_latency():
    _run("latency")


def test_latency_eight():
    _run("latency_eight", "tb_accel_seq_cfg", "top_n8", (WRAPPERS / "tb_accel_seq_cfg.sv",), {"NUM_SENSORS": 8})


def test_same_cycle_ints():
    _run("same_cycle_ints")


def test_int_high_at_init_exit():
    _run("int_high_at_init_exit")


def test_glitch_at_burst_end():
    _run("glitch_at_burst_end")


def test_random_int_pulses():
    _run("random_int_pulses")


def test_one_sensor_streaming():
    _run("one_sensor_streaming", "tb_accel_seq_cfg", "top_n1", (WRAPPERS / "tb_accel_seq_cfg.sv",), {"NUM_SENSORS": 1})


def test_backpressure():
    _run("backpressure")
