"""Top-level fault tests of ivory_accel_seq (specification sections 4.5, 6, 7 and 11).

No data-ready (watchdog, stale re-init), stuck INT (timed polling and the way back), init
readback mismatch (retries, FAILED, REINIT), floating SDIO (SUSPECT), reset in operation at
chosen points of the bus, and two corner cases of the requirements: a 7-cycle INT glitch as
a burst ends and a shadow register write during an init retry. One sensor gets the fault;
the others stream at 3200 Hz and their beats are compared with the transaction model
(model.py). The faulty sensor's beats, status and counters are compared with
fault_expect.py, built on that model. Every test runs and checks the SPI bus monitor.
"""

from __future__ import annotations

import cocotb
from cocotb.triggers import ReadOnly, Timer

import fault_expect as fe
import model
import pkg_structs
from top_bench import (
    CLK_NS,
    FIRST_EDGE_NS,
    NUM_SENSORS,
    ODR_CYCLES,
    OFF_EDGE_NS,
    TopBench,
    now_ns,
)

WATCHDOG_CYCLES = 31_250  # configuration default
POLL_PERIOD = fe.POLL_PERIOD_DEFAULT

# Register map (specification section 10).
REG_APPLY = 0x010
REG_REINIT = 0x014
REG_IRQ_STATUS = 0x020
REG_IRQ_ENABLE = 0x024
SENS_INIT_ENTRY = 0x00
SENS_STATUS = 0x24
SENS_FORMAT = 0x28
SENS_SAMPLES = 0x2C
SENS_DROPS = 0x30
SENS_WATCHDOG_EVENTS = 0x34

IRQ_FAILED = 0
IRQ_STALE = 1
IRQ_STUCK = 2
IRQ_DROP = 3
IRQ_SUSPECT = 4
IRQ_APPLY_DONE = 5
IRQ_ALL = 0x3F
STATUS_STALE = 4
STATUS_STUCK = 5
STATUS_FAILED = 6
STATUS_SUSPECT = 7

# Specification section 7: all six bytes 0xFF give {0xFF, 0xF} = 0xFFF, -1, sign-extended.
SUSPECT_AXIS = 0xFFFF
# Sequence number width (specification section 7).
SEQ_MASK = 0xFF

# Bus figures at the default configuration (specification section 4.2), in cycles after
# nCS falls: bit j falls at (2j - 1) H and rises at 2j H; the 8th rising edge is the end of
# the command byte, the master releases SDIO one cycle later, the sensor drives from the
# 9th falling edge.
HALF = 6
EIGHTH_RISE = 16 * HALF
NINTH_FALL = 17 * HALF
ONE_BYTE_LOW = HALF + 16 * 2 * HALF + HALF
SAMPLE_READ_LOW = HALF + 56 * 2 * HALF + HALF
GAP = 2 * HALF


def spec_axis(low: int, high: int) -> int:
    """{DATAx1, DATAx0[7:4]} as 12-bit two's complement, sign-extended to 16 (specification section 7)."""
    value = (high << 4) | (low >> 4)
    return value | 0xF000 if value & 0x800 else value


class Epoch:
    """The time from one release of rst_ni to the next reset (or the end of the test)."""

    def __init__(self, release_ns, label):
        self.release_ns = release_ns
        self.timebase = model.TimeBase(release_ns, CLK_NS, FIRST_EDGE_NS)
        self.cut_ns = None
        self.label = label


class FaultBench(TopBench):
    """The block, four plants, the bus monitor, the stream sink, the register master and the record."""

    WAIT_STEP_CYCLES = 50
    READ_END_STEP_CYCLES = 20

    def __init__(self, dut, num_sensors=NUM_SENSORS):
        super().__init__(dut, num_sensors)
        self.epochs: list[Epoch] = []
        self.restarts = {sensor: [] for sensor in range(num_sensors)}
        self.status_cleared = {sensor: {} for sensor in range(num_sensors)}
        self.irq_cleared = {}
        self.apply_done = []
        self.irq_enable = 0
        self._before_release = None

    # ---------------------------------------------------------------------------------------------

    async def start(self, before_release=None):
        """The common start-up; before_release(bench) runs with the models up and rst_ni low."""
        self._before_release = before_release
        await super().start()
        self.epochs.append(Epoch(self.reset_release_ns, "power-on"))

    async def start_with_faulty_streaming(self) -> int:
        """Start-up of a single-fault test: interrupts enabled, one sensor drawn at random as
        the faulty one, every sensor streaming, and two reads of the faulty one finished."""
        await self.start()
        await self.enable_irqs()
        faulty = self.rng.randrange(NUM_SENSORS)
        self.dut._log.info("faulty sensor %d", faulty)
        await self.start_stream(range(NUM_SENSORS))
        await self.wait_for(
            lambda: len(self.data_reads(faulty)) >= 2, "two reads of the faulty sensor", 4 * ODR_CYCLES
        )
        await self.wait_read_end(faulty)
        return faulty

    def before_release(self):
        self.start_healthy_sources()
        self.watch_ncs()
        if self._before_release is not None:
            self._before_release(self)

    def _release(self, label):
        self.dut.rst_ni.value = 1
        self.epochs.append(Epoch(now_ns(), label))

    # ---------------------------------------------------------------------------------------------
    # Time and waiting
    # ---------------------------------------------------------------------------------------------

    @property
    def epoch(self) -> Epoch:
        return self.epochs[-1]

    # ---------------------------------------------------------------------------------------------
    # Record
    # ---------------------------------------------------------------------------------------------

    def epoch_transactions(self, sensor, epoch=None):
        epoch = epoch or self.epoch
        end = epoch.cut_ns if epoch.cut_ns is not None else float("inf")
        return [t for t in self.plants[sensor].transactions if epoch.release_ns <= t["start_ns"] < end]

    def data_reads(self, sensor, since=None):
        return [
            t
            for t in self.epoch_transactions(sensor)
            if fe.is_data_read(t) and (since is None or t["start_ns"] > since)
        ]

    def init_writes_after(self, sensor, time_ns):
        return [t for t in self.plants[sensor].transactions if t["start_ns"] > time_ns and t["rw"] == 0]

    async def wait_ncs_rise(self, sensor, limit_cycles=3 * ODR_CYCLES):
        """Wait (on nCS edges) for the end of this sensor's current or next transfer; returns
        the time nCS rose."""
        await self.wait_ncs_level(
            sensor, 0, limit_cycles, f"no transfer of sensor {sensor} within {limit_cycles} cycles"
        )
        return await self.wait_ncs_level(sensor, 1)

    # ---------------------------------------------------------------------------------------------
    # Streaming
    # ---------------------------------------------------------------------------------------------

    async def stop_and_quiet(self):
        self.stop_stream()
        await self.wait_bus_quiet()

    # ---------------------------------------------------------------------------------------------
    # Registers
    # ---------------------------------------------------------------------------------------------

    async def enable_irqs(self):
        await self.write_reg(REG_IRQ_ENABLE, IRQ_ALL)
        self.irq_enable = IRQ_ALL

    async def clear_status(self, sensor, bit):
        self.status_cleared[sensor][bit] = await self.write_reg(self.sensor_reg(sensor, SENS_STATUS), 1 << bit)

    async def clear_irq(self, bit):
        self.irq_cleared[bit] = await self.write_reg(REG_IRQ_STATUS, 1 << bit)

    async def reinit(self, sensor):
        """Write REINIT for one sensor; the restart lies between the write and its answer."""
        earliest = now_ns()
        latest = await self.write_reg(REG_REINIT, 1 << sensor)
        self.restarts[sensor].append(fe.Restart(earliest, latest + 2 * CLK_NS, kind="reinit"))
        return latest

    async def apply(self, changed_tables, limit_cycles=4 * ODR_CYCLES):
        """Write APPLY and wait until it reads 0; changed_tables: sensor -> its new table."""
        earliest = now_ns()
        await self.write_reg(REG_APPLY, 1)
        waited = 0
        while await self.read_reg(REG_APPLY) & 1:
            if waited > limit_cycles:
                raise AssertionError(f"APPLY still pending after {limit_cycles} cycles")
            await self.cycles(20)
            waited += 20
        latest = now_ns()
        self.apply_done.append(latest)
        for sensor, table in changed_tables.items():
            self.restarts[sensor].append(fe.Restart(earliest, latest, table=tuple(table), kind="apply"))
        return latest

    # ---------------------------------------------------------------------------------------------
    # Expectations
    # ---------------------------------------------------------------------------------------------

    def record(self, epoch=None, end_ns=None):
        epoch = epoch or self.epoch
        end = epoch.cut_ns if epoch.cut_ns is not None else (end_ns if end_ns is not None else now_ns())
        return fe.slice_record(
            epoch.timebase,
            epoch.release_ns,
            end,
            epoch.cut_ns is not None,
            self.int_lines.changes,
            {sensor: plant.transactions for sensor, plant in enumerate(self.plants)},
        )

    def timeline(self, sensor, record, epoch=None):
        epoch = epoch or self.epoch
        restarts = [r for r in self.restarts[sensor] if epoch.release_ns <= r.earliest_ns <= record.end_ns]
        timeline = fe.SensorTimeline(sensor, self.cfg, epoch.timebase, restarts=restarts)
        return timeline.run(record.int_changes[sensor], record.transactions[sensor], record.end_ns, epoch.cut_ns)

    def timelines(self):
        record = self.record()
        return {sensor: self.timeline(sensor, record) for sensor in range(self.num_sensors)}

    def received_in(self, epoch):
        end = epoch.cut_ns if epoch.cut_ns is not None else float("inf")
        return [beat for beat in self.scoreboard.received if epoch.release_ns < beat.time_ns <= end]

    def expectation(self, faulty, epoch=None):
        """Expected stream of one epoch: healthy sensors from model.py, the faulty ones from
        fault_expect.py (which must agree with model.py on the healthy ones)."""
        epoch = epoch or self.epoch
        record = self.record(epoch)
        received = {}
        for beat in self.received_in(epoch):
            received.setdefault(beat.fields["sensor"], []).append(beat.fields)
        beats = {}
        errors = []
        timelines = {}
        for sensor in range(self.num_sensors):
            timeline = self.timeline(sensor, record, epoch)
            timelines[sensor] = timeline
            errors += timeline.errors
            errors += fe.resolve_poll_stamps(timeline, received.get(sensor, []))
            own = fe.trim_optional(timeline.beats, len(received.get(sensor, [])))
            if sensor in faulty or record.cut:
                beats[sensor] = own
                continue
            changes = record.int_changes[sensor]
            runs = model.int_high_runs(sensor, changes, epoch.timebase, self.cfg, record.end_ns)
            init_part, reads, split_errors = model.split_transactions(sensor, record.transactions[sensor])
            model_beats, model_errors = model.sensor_expected_beats(sensor, runs, init_part, reads, self.cfg)
            errors += split_errors + model_errors
            errors += model.check_watchdog_quiet(sensor, runs, init_part, record.end_ns, self.cfg)
            if not fe.same_fields(model_beats, own):
                errors.append(
                    f"sensor {sensor}: fault_expect.py gives {len(own)} beats, model.py {len(model_beats)},"
                    " not the same fields (a defect of the test bench)"
                )
            beats[sensor] = model_beats
        in_push_order = sorted((b for sensor_beats in beats.values() for b in sensor_beats), key=lambda b: b.read_end_ns)
        model.apply_fifo(in_push_order, model.ReadyWave([], 1, epoch.timebase), self.cfg)
        return model.Expectation(beats=beats, errors=errors, runs={}, reads={}), timelines

    def compare_epoch(self, faulty, epoch=None, label=""):
        """Scoreboard of one epoch; returns the mismatches."""
        epoch = epoch or self.epoch
        expectation, timelines = self.expectation(faulty, epoch)
        scoreboard = model.Scoreboard(self.num_sensors)
        scoreboard.received = self.received_in(epoch)
        return [label + text for text in scoreboard.compare(expectation)], timelines, expectation

    def finish(self, faulty, check_aborts=True):
        """Bus monitor, plants and scoreboard; returns (problems, timelines, expectation)."""
        problems = self.bus_problems(check_aborts)
        mismatches, timelines, expectation = self.compare_epoch(faulty)
        problems += mismatches
        kept = sum(len(expectation.kept(sensor)) for sensor in expectation.beats)
        self.dut._log.info("scoreboard: %d beats compared with the model, %d mismatches", kept, len(mismatches))
        return problems, timelines, expectation

    # ---------------------------------------------------------------------------------------------
    # Status, counters and the interrupt against the expectation
    # ---------------------------------------------------------------------------------------------

    def expected_irq(self, timelines, time_ns):
        word = 0
        for bit, kind in ((IRQ_FAILED, "failed"), (IRQ_STALE, "stale"), (IRQ_STUCK, "stuck")):
            cleared = self.irq_cleared.get(bit, -1.0)
            if any(name == kind and cleared < when <= time_ns for tl in timelines.values() for name, when in tl.events):
                word |= 1 << bit
        cleared = self.irq_cleared.get(IRQ_SUSPECT, -1.0)
        flag = 1 << pkg_structs.FLAG_SUSPECT
        if any(
            beat.fields["flags"] & flag and cleared < beat.read_end_ns <= time_ns
            for tl in timelines.values()
            for beat in tl.beats
        ):
            word |= 1 << IRQ_SUSPECT
        cleared = self.irq_cleared.get(IRQ_APPLY_DONE, -1.0)
        if any(cleared < when <= time_ns + 2 * CLK_NS for when in self.apply_done):
            word |= 1 << IRQ_APPLY_DONE
        return word

    async def check_registers(self, label, sensors=None):
        """Read every sensor's STATUS, FORMAT, SAMPLES, DROPS and WATCHDOG_EVENTS, IRQ_STATUS and
        irq_o, and compare each with the expectation at the time of the read."""
        sensors = range(self.num_sensors) if sensors is None else sensors
        reads = []
        for sensor in sensors:
            for name, offset in (
                ("STATUS", SENS_STATUS),
                ("FORMAT", SENS_FORMAT),
                ("SAMPLES", SENS_SAMPLES),
                ("DROPS", SENS_DROPS),
                ("WATCHDOG_EVENTS", SENS_WATCHDOG_EVENTS),
            ):
                start = now_ns()
                value = await self.read_reg(self.sensor_reg(sensor, offset))
                reads.append((sensor, name, start, now_ns(), value))
        start = now_ns()
        irq_status = await self.read_reg(REG_IRQ_STATUS)
        irq_end = now_ns()
        await Timer(OFF_EDGE_NS, unit="ns")
        irq_pin = int(self.dut.irq_o.value)
        timelines = self.timelines()
        margin = fe.EVENT_MARGIN_CYCLES * CLK_NS
        errors = []
        for sensor, name, start_ns, end_ns, value in reads:
            timeline = timelines[sensor]
            times = [start_ns - margin, start_ns, end_ns, end_ns + margin]
            times += [t for t, _ in timeline.history if start_ns - margin <= t <= end_ns + margin]
            if name == "STATUS":
                cleared = self.status_cleared[sensor]
                wanted = set()
                for t in times:
                    try:
                        wanted.add(timeline.status_word(t, cleared, margin_cycles=0))
                    except model.ModelAmbiguity:
                        continue
                if value not in wanted:
                    texts = ", ".join(fe.status_text(word) for word in sorted(wanted))
                    errors.append(f"{label}: sensor {sensor} STATUS {fe.status_text(value)}, expected {texts}")
            elif name == "FORMAT":
                wanted = {timeline.format_at(t) for t in times}
                if value not in wanted:
                    errors.append(f"{label}: sensor {sensor} FORMAT 0x{value:02X}, expected {sorted(wanted)}")
            elif name == "SAMPLES":
                low = sum(1 for grant in timeline.grants if grant <= start_ns - margin)
                high = sum(1 for grant in timeline.grants if grant <= end_ns + margin)
                # A DATA read still on the bus was granted but is not in the record yet.
                high += self.data_read_in_flight(sensor, timeline, end_ns + margin)
                if not low <= value <= high:
                    errors.append(f"{label}: sensor {sensor} SAMPLES {value}, DATA reads granted {low}..{high}")
            elif name == "DROPS":
                if value != 0:
                    errors.append(f"{label}: sensor {sensor} DROPS {value} with tready high")
            elif name == "WATCHDOG_EVENTS":
                wanted = {timeline.count("stale", t) for t in times}
                if value not in wanted:
                    errors.append(f"{label}: sensor {sensor} WATCHDOG_EVENTS {value}, expected {sorted(wanted)}")
        wanted_irq = {self.expected_irq(timelines, t) for t in (start - margin, start, irq_end, irq_end + margin)}
        if irq_status not in wanted_irq:
            errors.append(f"{label}: IRQ_STATUS 0x{irq_status:02X}, expected {[hex(w) for w in sorted(wanted_irq)]}")
        want_pin = int(bool(irq_status & self.irq_enable))
        if irq_pin != want_pin:
            errors.append(f"{label}: irq_o {irq_pin} with IRQ_STATUS 0x{irq_status:02X} and IRQ_ENABLE 0x{self.irq_enable:02X}")
        for text in errors:
            self.dut._log.error(text)
        self.dut._log.info("%s: registers read, %d difference(s)", label, len(errors))
        return errors

    def data_read_in_flight(self, sensor, timeline, until_ns):
        """1 when the sensor's nCS fell at or before until_ns for a transfer that has not ended
        yet, with the sensor streaming (so a DATA read), else 0."""
        transactions = self.epoch_transactions(sensor)
        last_start = transactions[-1]["start_ns"] if transactions else self.epoch.release_ns
        falls = [t for t in self.snapshots[sensor] if last_start < t <= until_ns]
        streaming = timeline.state in (pkg_structs.STATE_RUN, pkg_structs.STATE_POLL)
        return int(bool(falls) and self.plants[sensor].selected and streaming)

    async def read_status(self, sensor):
        return await self.read_reg(self.sensor_reg(sensor, SENS_STATUS))

    # ---------------------------------------------------------------------------------------------
    # Reset in operation
    # ---------------------------------------------------------------------------------------------

    def in_init(self, sensor):
        return len(self.epoch_transactions(sensor)) < len(model.expected_init_transactions())

    async def wait_transfer(self, wanted, what, limit_cycles):
        """Wait for an nCS fall that wanted(sensor, is_read) accepts; returns (sensor, is_read).

        Returns in the read-only phase of the time step in which nCS fell (a clock edge).
        """
        start = now_ns()
        while True:
            await self.dut.spi_ncs_o.value_change
            await ReadOnly()
            if now_ns() - start > limit_cycles * CLK_NS:
                raise AssertionError(f"{what}: no such transfer within {limit_cycles} cycles")
            level = int(self.dut.spi_ncs_o.value)
            low = [sensor for sensor in range(self.num_sensors) if not level >> sensor & 1]
            if len(low) != 1:
                continue
            # R/W is the first command bit, driven from the lead on.
            is_read = int(self.dut.spi_sdio_o.value) == 1
            if wanted(low[0], is_read):
                return low[0], is_read

    async def assert_reset(self, errors, label):
        """Pull rst_ni low between clock edges; in the same time step every nCS must be high,
        SCLK high and the SDIO enable low (specification section 4.5)."""
        dut = self.dut
        before = dict(
            ncs=int(dut.spi_ncs_o.value),
            oe=int(dut.spi_sdio_oe_o.value),
            sclk=int(dut.spi_sclk_o.value),
        )
        dut.rst_ni.value = 0
        asserted = now_ns()
        self.stop_stream()
        await ReadOnly()
        if now_ns() != asserted:
            errors.append(f"{label}: the outputs were checked at {now_ns()} ns, not in the reset's time step")
        ncs = int(dut.spi_ncs_o.value)
        sclk = int(dut.spi_sclk_o.value)
        oe = int(dut.spi_sdio_oe_o.value)
        all_high = (1 << self.num_sensors) - 1
        if ncs != all_high or sclk != 1 or oe != 0:
            errors.append(
                f"{label}: in the reset's time step nCS=0x{ncs:X} SCLK={sclk} SDIO enable={oe}"
                f" (before: nCS=0x{before['ncs']:X} SCLK={before['sclk']} enable={before['oe']});"
                " expected every nCS high, SCLK high, enable low at once"
            )
        self.epoch.cut_ns = asserted
        return before

    async def hold_and_release(self, label):
        """Hold reset a few cycles with every INT low, release between edges, restart data-ready."""
        await self.cycles(2)
        for plant in self.plants:
            plant.stop_data_ready()
            plant.set_int(0)
        await self.cycles(self.rng.randrange(1, 12))
        await Timer(OFF_EDGE_NS, unit="ns")
        self._release(label)
        await self.start_stream(range(self.num_sensors), phase_range=(2000, ODR_CYCLES))

    async def check_timebase(self, errors, label):
        """timebase_o against the epoch's time base (the spec's; the design's output is checked)."""
        await self.off_edge()
        seen = int(self.dut.timebase_o.value)
        want = self.epoch.timebase.value_at(now_ns())
        if seen != want:
            errors.append(f"{label}: timebase_o = {seen}, the specification's time base gives {want}")


# -------------------------------------------------------------------------------------------------
# Checks shared by the tests
# -------------------------------------------------------------------------------------------------


def received_fields(bench, sensor, since_ns=0.0):
    return [beat.fields for beat in bench.scoreboard.received if beat.fields["sensor"] == sensor and beat.time_ns > since_ns]


def flag(fields, bit):
    return fields["flags"] >> bit & 1


def check_seq_and_first(bench, sensor, first_indices):
    """Sequence numbers count every sample without a gap; FIRST exactly on the listed beats."""
    errors = []
    beats = received_fields(bench, sensor, bench.epoch.release_ns)
    seqs = [fields["seq"] for fields in beats]
    want = [index & SEQ_MASK for index in range(len(beats))]
    if seqs != want:
        errors.append(f"sensor {sensor}: sequence numbers {seqs}, expected {want} (not reset by a re-init)")
    firsts = [index for index, fields in enumerate(beats) if flag(fields, pkg_structs.FLAG_FIRST)]
    if firsts != list(first_indices):
        errors.append(f"sensor {sensor}: FIRST on beats {firsts}, expected on {list(first_indices)}")
    return errors


def index_of_first_read_after(bench, sensor, time_ns):
    reads = bench.data_reads(sensor)
    for index, read in enumerate(reads):
        if read["start_ns"] > time_ns:
            return index
    return len(reads)


def report(dut, errors):
    for text in errors:
        dut._log.error(text)
    assert not errors, f"{len(errors)} problem(s):\n  " + "\n  ".join(errors[:60])


# -------------------------------------------------------------------------------------------------
# 1. No data-ready: watchdog, stale re-init
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=5_000, timeout_unit="us")
async def no_data_ready_stale(dut):
    """One plant's data-ready stops for over WATCHDOG_CYCLES: STALE, IRQ, one watchdog event,
    init again, FIRST on the next frame, sequence number continued; the others stream on."""
    bench = FaultBench(dut)
    faulty = await bench.start_with_faulty_streaming()
    plant = bench.plants[faulty]
    plant.stop_data_ready()
    stop_ns = now_ns()
    errors = await bench.check_registers("data-ready stopped")
    writes_before = len(plant.write_log)
    await bench.wait_for(
        lambda: bench.init_writes_after(faulty, stop_ns), "the init sequence again", WATCHDOG_CYCLES + 2 * ODR_CYCLES
    )
    reinit_ns = bench.init_writes_after(faulty, stop_ns)[0]["start_ns"]
    # The watchdog counts from the last qualify pulse: WATCHDOG_CYCLES, then the bus wait.
    runs = model.int_high_runs(faulty, bench.int_lines.changes[faulty], bench.epoch.timebase, bench.cfg, now_ns())
    last_qualify = max(run.qualify_ns for run in runs if run.qualifies)
    quiet_cycles = round((reinit_ns - last_qualify) / CLK_NS)
    dut._log.info("re-init %d cycles after the last qualified data-ready", quiet_cycles)
    if not WATCHDOG_CYCLES <= quiet_cycles <= WATCHDOG_CYCLES + fe.bus_wait_cycles(bench.cfg):
        errors.append(f"re-init {quiet_cycles} cycles after the last qualified data-ready, WATCHDOG_CYCLES = {WATCHDOG_CYCLES}")
    init_count = len(model.expected_init_transactions())
    await bench.wait_for(
        lambda: len([t for t in plant.transactions if t["start_ns"] >= reinit_ns]) >= init_count,
        "the re-init to finish",
        4 * ODR_CYCLES,
    )
    await bench.cycles(200)
    writes = [(addr, value) for addr, value, _ in plant.write_log[writes_before:]]
    if writes != model.init_writes():
        errors.append(f"sensor {faulty}: writes after the watchdog {writes}, the init table gives {model.init_writes()}")
    errors += await bench.check_registers("after the stale re-init")
    status = await bench.read_status(faulty)
    if not status >> STATUS_STALE & 1 or status & 0x7 != pkg_structs.STATE_RUN:
        errors.append(f"sensor {faulty}: STATUS {fe.status_text(status)} after the re-init, expected RUN with STALE")
    if await bench.read_reg(bench.sensor_reg(faulty, SENS_WATCHDOG_EVENTS)) != 1:
        errors.append(f"sensor {faulty}: WATCHDOG_EVENTS is not 1")
    # Data-ready resumes: the first frame carries FIRST, the sequence number goes on.
    await bench.start_stream([faulty])
    first_after = len(bench.data_reads(faulty))
    await bench.wait_for(lambda: len(bench.data_reads(faulty, since=reinit_ns)) >= 3, "three reads after the re-init",
                         5 * ODR_CYCLES)
    await bench.stop_and_quiet()
    problems, timelines, _ = bench.finish({faulty})
    errors += problems
    if timelines[faulty].count("stale") != 1:
        errors.append(f"sensor {faulty}: {timelines[faulty].count('stale')} stale events in the expectation, expected 1")
    errors += check_seq_and_first(bench, faulty, [0, first_after])
    for sensor in range(NUM_SENSORS):
        if sensor != faulty:
            errors += check_seq_and_first(bench, sensor, [0])
    errors += await bench.check_registers("at the end")
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 2. Stuck INT: timed polling and back
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=6_000, timeout_unit="us")
async def stuck_int_polling(dut):
    """INT stays high after a read: one re-read, then STUCK, IRQ, POLL with POLLED frames every
    POLL_PERIOD carrying the plant's registers; INT low again: RUN and interrupt-driven frames."""
    bench = FaultBench(dut)
    faulty = await bench.start_with_faulty_streaming()
    plant = bench.plants[faulty]
    plant.fault_stuck_int = True
    stuck_ns = now_ns()
    polls = 4
    await bench.wait_for(lambda: len(bench.data_reads(faulty, since=stuck_ns)) >= fe.READS_BEFORE_STUCK + polls,
                         f"the stuck read, its re-read and {polls} polls", (polls + 3) * ODR_CYCLES)
    await bench.cycles(200)
    errors = await bench.check_registers("in POLL")
    status = await bench.read_status(faulty)
    if status & 0x7 != pkg_structs.STATE_POLL or not status >> STATUS_STUCK & 1:
        errors.append(f"sensor {faulty}: STATUS {fe.status_text(status)} in POLL, expected state 3 with STUCK")
    # Clear the fault: the next poll read lets INT fall, low for far more than glitch_cycles.
    plant.fault_stuck_int = False
    clear_ns = now_ns()
    await bench.wait_for(lambda: len(bench.data_reads(faulty, since=clear_ns)) >= 1, "the poll read after clearing",
                         2 * ODR_CYCLES)
    await bench.cycles(200)
    if plant.int_level:
        errors.append(f"sensor {faulty}: INT still high after the fault was cleared (bench)")
    errors += await bench.check_registers("back in RUN")
    status = await bench.read_status(faulty)
    if status & 0x7 != pkg_structs.STATE_RUN:
        errors.append(f"sensor {faulty}: STATUS {fe.status_text(status)} after INT fell, expected RUN (2)")
    await bench.wait_for(lambda: len(bench.data_reads(faulty, since=clear_ns)) >= 4, "three interrupt-driven reads",
                         5 * ODR_CYCLES)
    await bench.stop_and_quiet()
    problems, timelines, _ = bench.finish({faulty})
    errors += problems
    # Directly on the stream: POLLED frames exactly POLL_PERIOD apart, each one holding the
    # plant's registers at its read; the frames after the return are interrupt-driven again.
    beats = received_fields(bench, faulty)
    reads = bench.data_reads(faulty)
    polled = [index for index, fields in enumerate(beats) if flag(fields, pkg_structs.FLAG_POLLED)]
    contiguous = bool(polled) and polled == list(range(polled[0], polled[0] + len(polled)))
    if len(polled) != polls + 1 or not contiguous:
        errors.append(f"sensor {faulty}: POLLED on beats {polled}, expected {polls + 1} in a row")
    stamps = [beats[index]["timestamp"] for index in polled]
    spacing = [(later - earlier) & model.TIME_MASK for earlier, later in zip(stamps, stamps[1:])]
    if any(step != POLL_PERIOD for step in spacing):
        errors.append(f"sensor {faulty}: POLLED timestamps {spacing} cycles apart, POLL_PERIOD = {POLL_PERIOD}")
    snapshots = dict(bench.snapshots[faulty])
    timebase = bench.epoch.timebase
    for index in polled:
        if index >= len(reads):
            break
        regs = snapshots.get(reads[index]["start_ns"])
        fields = beats[index]
        want = None if regs is None else [spec_axis(regs[2 * axis], regs[2 * axis + 1]) for axis in range(3)]
        if want != [fields["x"], fields["y"], fields["z"]]:
            errors.append(f"sensor {faulty}: POLLED beat {index} axes {[fields['x'], fields['y'], fields['z']]}, the plant's"
                          f" registers at the read give {want}")
        wait = timebase.cycle_at(reads[index]["start_ns"]) - fields["timestamp"]
        if not 1 <= wait <= fe.bus_wait_cycles(bench.cfg):
            errors.append(f"sensor {faulty}: POLLED read starts {wait} cycles after its poll instant")
    after = beats[polled[-1] + 1 :] if polled else []
    if any(flag(fields, pkg_structs.FLAG_POLLED) for fields in after) or len(after) < 3:
        errors.append(f"sensor {faulty}: {len(after)} beats after POLL, expected at least 3 interrupt-driven")
    if timelines[faulty].count("stuck") != 1 or timelines[faulty].count("run") != 1:
        errors.append(f"sensor {faulty}: expectation events {timelines[faulty].events}")
    # The beat before the first POLLED one is the re-read of the stuck read before it: no flag,
    # TIME the time base of the stuck window's last cycle, 1 + 2H cycles after nCS rose
    # (specification section 6).
    if timelines[faulty].count("reread") != 1:
        errors.append(f"sensor {faulty}: {timelines[faulty].count('reread')} re-reads in the expectation, expected 1")
    if polled and polled[0] >= fe.READS_BEFORE_STUCK and polled[0] < len(reads):
        reread = beats[polled[0] - 1]
        stuck_read = reads[polled[0] - fe.READS_BEFORE_STUCK]
        window_end = timebase.cycle_at(stuck_read["end_ns"]) + 1 + bench.cfg.sclk_div
        want = timebase.value_of_cycle(window_end)
        if reread["timestamp"] != want or reread["flags"]:
            errors.append(f"sensor {faulty}: re-read beat {polled[0] - 1} time {reread['timestamp']} flags"
                          f" {model.flag_text(reread['flags'])}, expected time {want} and no flag")
    else:
        errors.append(f"sensor {faulty}: no re-read beat before the POLLED beats {polled}")
    errors += check_seq_and_first(bench, faulty, [0])
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 3. Init readback mismatch: retries, FAILED, REINIT
# -------------------------------------------------------------------------------------------------


def readbacks_of(plant, addr, since_ns):
    return [t for t in plant.transactions if t["start_ns"] > since_ns and t["rw"] == 1 and t["addr"] == addr and not t["mb"]]


@cocotb.test(timeout_time=6_000, timeout_unit="us")
async def init_readback_retries(dut):
    """One, two and three corrupted readbacks: the sensor retries (ATTEMPTS counts) and streams."""
    bench = FaultBench(dut)
    faulty = bench.rng.randrange(NUM_SENSORS)
    plant_of = lambda: bench.plants[faulty]  # noqa: E731 (the plants exist only after start)
    registers = [entry.addr for entry in model.DEFAULT_INIT_TABLE]
    bench.rng.shuffle(registers)
    rounds = [(registers[0], 1), (registers[1], 2), (registers[2], 3)]
    dut._log.info("faulty sensor %d, corrupted readbacks %s", faulty, rounds)

    def corrupt_first(bench_):
        bench_.plants[faulty].fault_readback = {rounds[0][0]: rounds[0][1]}

    await bench.start(before_release=corrupt_first)
    await bench.enable_irqs()
    await bench.start_stream(range(NUM_SENSORS))
    errors = []
    since = 0.0
    for number, (addr, count) in enumerate(rounds):
        if number:
            await bench.wait_read_end(faulty)
            plant_of().fault_readback = {addr: count}
            since = now_ns()
            await bench.reinit(faulty)
        await bench.wait_for(lambda: len(bench.data_reads(faulty, since=since)) >= 2,
                             f"streaming after {count} corrupted readbacks", 5 * ODR_CYCLES)
        await bench.cycles(100)
        errors += await bench.check_registers(f"after {count} corrupted readback(s) of 0x{addr:02X}")
        status = await bench.read_status(faulty)
        if status >> 8 & 0x7 != count or status & 0x7 != pkg_structs.STATE_RUN or status >> STATUS_FAILED & 1:
            errors.append(f"sensor {faulty}: STATUS {fe.status_text(status)}, expected RUN with ATTEMPTS {count}")
        if plant_of().fault_readback.get(addr) != 0:
            errors.append(f"sensor {faulty}: {plant_of().fault_readback.get(addr)} corrupted readbacks of 0x{addr:02X} unused")
        readbacks = readbacks_of(plant_of(), addr, since)
        if len(readbacks) != count + 1:
            errors.append(f"sensor {faulty}: {len(readbacks)} readbacks of 0x{addr:02X}, expected {count} failed and one good")
    await bench.stop_and_quiet()
    problems, timelines, _ = bench.finish({faulty})
    errors += problems
    if timelines[faulty].count("mismatch") != sum(count for _, count in rounds):
        errors.append(f"sensor {faulty}: {timelines[faulty].count('mismatch')} failed attempts in the expectation")
    starts = [0] + [index_of_first_read_after(bench, faulty, r.earliest_ns) for r in bench.restarts[faulty]]
    errors += check_seq_and_first(bench, faulty, starts)
    report(dut, errors)


@cocotb.test(timeout_time=6_000, timeout_unit="us")
async def init_readback_failed(dut):
    """Four failed attempts: FAILED (state 4, sticky, IRQ), no further transfer, INT ignored;
    REINIT with the fault removed brings the sensor back to streaming."""
    bench = FaultBench(dut)
    faulty = bench.rng.randrange(NUM_SENSORS)
    corrupt = fe.INIT_ATTEMPTS + 1  # one more than the attempts: the last one must stay unused
    dut._log.info("faulty sensor %d", faulty)

    def corrupt_int_enable(bench_):
        bench_.plants[faulty].fault_readback = {model.REG_INT_ENABLE: corrupt}

    await bench.start(before_release=corrupt_int_enable)
    await bench.enable_irqs()
    plant = bench.plants[faulty]
    await bench.start_stream(range(NUM_SENSORS))
    attempts_transactions = fe.INIT_ATTEMPTS * len(model.expected_init_transactions())
    await bench.wait_for(lambda: len(plant.transactions) >= attempts_transactions, "four init attempts", 3 * ODR_CYCLES)
    failed_ns = plant.transactions[attempts_transactions - 1]["end_ns"]
    await bench.cycles(300)
    errors = await bench.check_registers("FAILED")
    status = await bench.read_status(faulty)
    if status & 0x7 != pkg_structs.STATE_FAILED or not status >> STATUS_FAILED & 1 or status >> 8 & 7 != 4:
        errors.append(f"sensor {faulty}: STATUS {fe.status_text(status)}, expected FAILED (4), sticky FAILED, ATTEMPTS 4")
    if plant.fault_readback.get(model.REG_INT_ENABLE) != corrupt - fe.INIT_ATTEMPTS:
        errors.append(f"sensor {faulty}: readbacks of INT_ENABLE after FAILED ({plant.fault_readback})")
    # INT_ENABLE was written, so the plant's data-ready runs; three more pulses of its INT.
    for _ in range(3):
        await bench.off_edge()
        plant.set_int(0)
        await bench.cycles(30)
        plant.set_int(1)
        await bench.cycles(bench.rng.randrange(2000, 4000))
    await bench.cycles(2 * ODR_CYCLES)
    late = [t for t in bench.monitor.transfers if t["sensor"] == faulty and t["start_ns"] > failed_ns]
    if late or len(plant.transactions) != attempts_transactions:
        errors.append(f"sensor {faulty}: {len(late)} transfers on the bus while FAILED")
    errors += await bench.check_registers("FAILED, INT ignored")
    # REINIT, the fault gone: init, then streaming (INT is already high: served at once).
    plant.fault_readback = {}
    await bench.reinit(faulty)
    reinit_ns = now_ns()
    await bench.wait_for(lambda: len(bench.data_reads(faulty, since=reinit_ns)) >= 3, "streaming after REINIT",
                         5 * ODR_CYCLES)
    await bench.cycles(100)
    errors += await bench.check_registers("after REINIT")
    status = await bench.read_status(faulty)
    if status & 0x7 != pkg_structs.STATE_RUN or not status >> STATUS_FAILED & 1 or status >> 8 & 7:
        errors.append(f"sensor {faulty}: STATUS {fe.status_text(status)}, expected RUN, FAILED still set, ATTEMPTS 0")
    await bench.clear_status(faulty, STATUS_FAILED)
    await bench.clear_irq(IRQ_FAILED)
    errors += await bench.check_registers("after clearing FAILED")
    if int(dut.irq_o.value):
        errors.append("irq_o high after FAILED was cleared")
    await bench.stop_and_quiet()
    problems, timelines, _ = bench.finish({faulty})
    errors += problems
    if timelines[faulty].count("failed") != 1:
        errors.append(f"sensor {faulty}: expectation events {timelines[faulty].events}")
    errors += check_seq_and_first(bench, faulty, [0])
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 4. Floating SDIO
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=4_000, timeout_unit="us")
async def floating_sdio_suspect(dut):
    """SDIO floats after init: frames forwarded with SUSPECT and every axis 0xFFFF; sticky
    SUSPECT and IRQ; normal frames again once the sensor drives."""
    bench = FaultBench(dut)
    faulty = await bench.start_with_faulty_streaming()
    plant = bench.plants[faulty]
    plant.fault_float = True
    float_ns = now_ns()
    await bench.wait_for(lambda: len(bench.data_reads(faulty, since=float_ns)) >= 3, "three reads while SDIO floats",
                         4 * ODR_CYCLES, step=20)
    plant.fault_float = False
    clear_ns = now_ns()
    await bench.cycles(100)
    errors = await bench.check_registers("after the floating reads")
    status = await bench.read_status(faulty)
    if not status >> STATUS_SUSPECT & 1:
        errors.append(f"sensor {faulty}: STATUS {fe.status_text(status)}, SUSPECT not set")
    if not (await bench.read_reg(REG_IRQ_STATUS)) >> IRQ_SUSPECT & 1:
        errors.append("IRQ_STATUS.SUSPECT not set")
    await bench.wait_for(lambda: len(bench.data_reads(faulty, since=clear_ns)) >= 2, "reads after SDIO is driven again",
                         4 * ODR_CYCLES)
    await bench.clear_status(faulty, STATUS_SUSPECT)
    await bench.clear_irq(IRQ_SUSPECT)
    errors += await bench.check_registers("after clearing SUSPECT")
    await bench.stop_and_quiet()
    problems, _, _ = bench.finish({faulty})
    errors += problems
    beats = received_fields(bench, faulty)
    reads = bench.data_reads(faulty)
    floating = [index for index, read in enumerate(reads) if float_ns < read["start_ns"] < clear_ns]
    for index, fields in enumerate(beats):
        suspect = flag(fields, pkg_structs.FLAG_SUSPECT)
        axes = [fields["x"], fields["y"], fields["z"]]
        if index in floating and (not suspect or axes != [SUSPECT_AXIS] * 3):
            errors.append(f"sensor {faulty}: beat {index} read while SDIO floated: SUSPECT={suspect} axes {axes}")
        if index not in floating and suspect:
            errors.append(f"sensor {faulty}: beat {index} SUSPECT outside the floating reads")
    if len(floating) != 3:
        errors.append(f"sensor {faulty}: {len(floating)} reads while SDIO floated, expected 3")
    errors += check_seq_and_first(bench, faulty, [0])
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 5. Reset in operation
# -------------------------------------------------------------------------------------------------

# Where a reset lands inside a transfer, in cycles after nCS falls (a few ns are added).
RESET_PHASES = ("command", "before_turnaround", "turnaround", "data", "lag")
BASE_RESET_POINTS = [
    (phase, cls) for cls in ("maint", "data") for phase in (*RESET_PHASES, "gap")
] + [("idle", None), ("after_release", None)]


def phase_offset(rng, phase, cls):
    """Cycles from nCS falling to the reset for a point inside a transfer."""
    low_cycles = ONE_BYTE_LOW if cls == "maint" else SAMPLE_READ_LOW
    if phase == "command":
        return rng.randrange(1, EIGHTH_RISE)  # lead and the first seven command bits
    if phase == "before_turnaround":
        return EIGHTH_RISE  # after the 8th rising edge, before the master releases SDIO
    if phase == "turnaround":
        return rng.randrange(EIGHTH_RISE + 1, NINTH_FALL)  # released, the sensor not driving yet
    if phase == "data":
        # Inside a data byte: after its first rising edge, before its last.
        data_byte = 0 if cls == "maint" else rng.randrange(6)
        bit = 8 + 8 * data_byte + rng.randrange(1, 8)
        return 2 * HALF * bit + rng.randrange(0, 2 * HALF)
    if phase == "lag":
        return rng.randrange(low_cycles - 2 * HALF, low_cycles)  # after the last rising edge
    raise ValueError(phase)


async def reset_at(bench, phase, cls, errors, label):
    """Wait for the chosen point, assert reset there and check the pins and the plant's view."""
    rng = bench.rng
    limit = 4 * ODR_CYCLES
    sensor = None
    expect_read = phase in ("before_turnaround", "turnaround")
    if phase == "after_release":
        await bench.cycles(rng.randrange(0, 2 * HALF))
        await Timer(OFF_EDGE_NS, unit="ns")
    elif phase == "idle":
        await bench.wait_for(lambda: not any(bench.in_init(s) for s in range(NUM_SENSORS)), f"{label}: init", limit)
        while True:
            await bench.cycles(rng.randrange(20, 400))
            await Timer(OFF_EDGE_NS, unit="ns")
            if bench.bus_idle() and now_ns() - bench.last_transfer_end_ns() > (GAP + 1) * CLK_NS:
                break
    else:
        if cls == "data":
            # Every sensor streams by then, so the epoch also shows every init finished.
            await bench.wait_for(lambda: not any(bench.in_init(s) for s in range(NUM_SENSORS)), f"{label}: init", limit)
        skip = rng.randrange(0, 12) if cls == "maint" else 0
        seen = []

        def wanted(candidate, is_read):
            if (cls == "maint") != bench.in_init(candidate):
                return False
            if expect_read and not is_read:
                return False
            seen.append(candidate)
            return len(seen) > skip

        sensor, _ = await bench.wait_transfer(wanted, label, limit)
        if phase == "gap":
            await bench.wait_ncs_rise(sensor)
            await bench.cycles(rng.randrange(0, GAP))
        else:
            await bench.cycles(phase_offset(rng, phase, cls))
        await Timer(OFF_EDGE_NS, unit="ns")
    plant = bench.plants[sensor] if sensor is not None else None
    aborted_before = plant.aborted if plant is not None else 0
    was_selected = plant.selected if plant is not None else False
    before = await bench.assert_reset(errors, label)
    if phase == "before_turnaround" and before["oe"] != 1:
        errors.append(f"{label}: SDIO enable was {before['oe']} before the reset; the point missed the turnaround")
    if phase == "turnaround" and before["oe"] != 0:
        errors.append(f"{label}: SDIO enable still high before the reset; the point missed the turnaround")
    await bench.cycles(1)
    if phase in ("gap", "idle", "after_release"):
        if before["ncs"] != (1 << NUM_SENSORS) - 1:
            errors.append(f"{label}: an nCS was low at a reset meant between transfers (nCS=0x{before['ncs']:X})")
        return dict(phase=phase, cls=cls, sensor=sensor)
    if not was_selected:
        errors.append(f"{label}: sensor {sensor} was not selected when the reset came")
        return dict(phase=phase, cls=cls, sensor=sensor)
    last = plant.transactions[-1]
    if abs(last["end_ns"] - bench.epoch.cut_ns) > 1e-3:
        errors.append(f"{label}: sensor {sensor}'s transfer did not end at the reset ({fe.describe(last)})")
    if phase in ("command", "data"):
        if plant.aborted != aborted_before + 1 or last["complete"]:
            errors.append(f"{label}: sensor {sensor} does not see an aborted transaction ({fe.describe(last)})")
    elif phase in ("before_turnaround", "turnaround"):
        if last["bits"] != 8 or last["data"] or last["rw"] != 1 or last.get("drove"):
            errors.append(f"{label}: sensor {sensor} should see a read command and no data ({fe.describe(last)})")
    elif phase == "lag":
        wanted_bytes = 1 if cls == "maint" else 6
        if len(last["data"]) != wanted_bytes:
            errors.append(f"{label}: sensor {sensor}: reset in the lag, {fe.describe(last)}")
    return dict(phase=phase, cls=cls, sensor=sensor)


def check_epochs(bench, points):
    """Every epoch model-equal: init from entry 0 for every sensor, beats as expected."""
    errors = []
    for index, epoch in enumerate(bench.epochs):
        point = points[index] if index < len(points) else None
        if point is None:
            ended = "the end"
        else:
            ended = point["phase"] + (f"/{point['cls']}" if point["cls"] else "")
        label = f"epoch {index} ({epoch.label}, ended by {ended}): "
        mismatches, timelines, expectation = bench.compare_epoch(set(range(NUM_SENSORS)), epoch, label)
        errors += mismatches
        kept = sum(len(expectation.kept(sensor)) for sensor in expectation.beats)
        bench.dut._log.info("%s%d beats expected, %d mismatches", label, kept, len(mismatches))
        long_enough = point is None or point["phase"] == "idle" or point["cls"] == "data"
        for sensor, timeline in timelines.items():
            if long_enough and not timeline.count("init_done"):
                errors.append(f"{label}sensor {sensor} did not finish init")
    return errors


async def final_epoch(bench, errors):
    """After the last reset: every sensor streams again, checked against model.expect as well."""
    await bench.wait_for(
        lambda: all(len(bench.data_reads(sensor)) >= 2 for sensor in range(NUM_SENSORS)), "streaming after the last reset",
        5 * ODR_CYCLES,
    )
    await bench.stop_and_quiet()
    record = bench.record()
    expectation = model.expect(bench.cfg, bench.epoch.timebase, record.int_changes, record.transactions, record.end_ns)
    scoreboard = model.Scoreboard(NUM_SENSORS)
    scoreboard.received = bench.received_in(bench.epoch)
    errors += [f"last epoch, model.expect: {text}" for text in scoreboard.compare(expectation)]


@cocotb.test(timeout_time=20_000, timeout_unit="us")
async def reset_in_operation(dut):
    """Reset at 24 points (command bytes, turnaround, data phases, lag, gap, idle bus, right after
    a release): outputs released in the same time step, the plants see aborted transfers, init
    runs again for every sensor and the stream restarts model-equal."""
    bench = FaultBench(dut)
    await bench.start()
    errors = []
    points = list(BASE_RESET_POINTS)
    points += [bench.rng.choice(BASE_RESET_POINTS) for _ in range(24 - len(points))]
    bench.rng.shuffle(points)
    await bench.start_stream(range(NUM_SENSORS), phase_range=(2000, ODR_CYCLES))
    done = []
    for number, (phase, cls) in enumerate(points):
        label = f"reset {number} ({phase}{'/' + cls if cls else ''})"
        done.append(await reset_at(bench, phase, cls, errors, label))
        dut._log.info("%s at %.0f ns", label, bench.epoch.cut_ns)
        await bench.hold_and_release(f"after reset {number}")
        if phase != "after_release" and number % 4 == 0:
            await bench.check_timebase(errors, label)
    await final_epoch(bench, errors)
    errors += check_epochs(bench, done)
    try:
        bench.monitor.check()
    except AssertionError as error:
        errors.append(f"SPI bus monitor: {error}")
    resets_on_bus = [t for t in bench.monitor.transfers if t.get("reset")]
    dut._log.info("%d resets, %d of them cut a transfer; plants counted %d aborted transfers",
                  len(points), len(resets_on_bus), sum(plant.aborted for plant in bench.plants))
    if len(points) < 20:
        errors.append(f"only {len(points)} reset points")
    report(dut, errors)


@cocotb.test(timeout_time=5_000, timeout_unit="us")
async def reset_before_turnaround(dut):
    """A reset between the first byte and the SDIO turnaround, of an init readback and of a DATA
    read: SDIO released at once, no second driver, the sensor never drives; init again and the
    stream restarts model-equal."""
    bench = FaultBench(dut)
    await bench.start()
    await bench.start_stream(range(NUM_SENSORS), phase_range=(2000, ODR_CYCLES))
    errors = []
    points = [("before_turnaround", "maint"), ("before_turnaround", "data"), ("before_turnaround", "data")]
    done = []
    for number, (phase, cls) in enumerate(points):
        label = f"reset {number} ({phase}/{cls})"
        done.append(await reset_at(bench, phase, cls, errors, label))
        await bench.hold_and_release(f"after reset {number}")
    await final_epoch(bench, errors)
    errors += check_epochs(bench, done)
    try:
        bench.monitor.check()
    except AssertionError as error:
        errors.append(f"SPI bus monitor: {error}")
    cut = [t for t in bench.monitor.transfers if t.get("reset")]
    if len(cut) != len(points) or any(len(t["rising_ns"]) != 8 or t["oe_fall_ns"] is not None for t in cut):
        errors.append(f"bus monitor: cut transfers {[(len(t['rising_ns']), t['oe_fall_ns']) for t in cut]},"
                      " expected 8 rising edges and the enable still high until the reset")
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 6. Corner cases of the requirements
# -------------------------------------------------------------------------------------------------


async def pulse(plant, cycles_high):
    plant.set_int(1)
    await Timer(cycles_high * CLK_NS, unit="ns")
    plant.set_int(0)


@cocotb.test(timeout_time=5_000, timeout_unit="us")
async def glitch_as_burst_ends(dut):
    """A 7-cycle INT glitch right after nCS rises at the end of a sensor's read (and one on an
    idle sensor in the same instant) starts no transfer; every stream stays model-equal."""
    bench = FaultBench(dut)
    await bench.start()
    await bench.start_stream(range(NUM_SENSORS))
    glitch = bench.cfg.glitch_cycles - 1
    await bench.wait_for(lambda: all(bench.data_reads(s) for s in range(NUM_SENSORS)), "first reads", 4 * ODR_CYCLES)
    glitches = {sensor: 0 for sensor in range(NUM_SENSORS)}
    for number in range(8):
        reader = number % NUM_SENSORS
        await bench.wait_ncs_rise(reader)
        await Timer(bench.rng.randrange(1, 4) * CLK_NS + OFF_EDGE_NS, unit="ns")
        cocotb.start_soon(pulse(bench.plants[reader], glitch))
        glitches[reader] += 1
        others = [
            s
            for s in range(NUM_SENSORS)
            if s != reader
            and not bench.plants[s].int_level
            and not bench.plants[s].selected
            and bench.next_data_ready_ns(s) - now_ns() > 40 * CLK_NS
        ]
        if others:
            other = bench.rng.choice(others)
            cocotb.start_soon(pulse(bench.plants[other], glitch))
            glitches[other] += 1
    await bench.cycles(2 * ODR_CYCLES // 3)
    await bench.stop_and_quiet()
    problems, _, _ = bench.finish(set())
    errors = list(problems)
    for sensor, plant in enumerate(bench.plants):
        reads = bench.data_reads(sensor)
        if len(reads) != len(plant.samples) or any(s.read_bytes != s.bytes6 for s in plant.samples):
            errors.append(f"sensor {sensor}: {len(reads)} DATA reads for {len(plant.samples)} samples"
                          f" and {glitches[sensor]} glitches of {glitch} cycles")
        errors += check_seq_and_first(bench, sensor, [0])
    dut._log.info("glitches per sensor: %s", glitches)
    report(dut, errors)


@cocotb.test(timeout_time=4_000, timeout_unit="us")
async def shadow_write_during_retry(dut):
    """A shadow INIT_ENTRY write while the sensor retries its init changes nothing in the retry;
    the new table (new range and an extra entry) is used only after APPLY."""
    bench = FaultBench(dut)
    faulty = bench.rng.randrange(NUM_SENSORS)
    corrupted = model.REG_BW_RATE
    dut._log.info("faulty sensor %d", faulty)

    def corrupt_twice(bench_):
        bench_.plants[faulty].fault_readback = {corrupted: 2}

    await bench.start(before_release=corrupt_twice)
    await bench.enable_irqs()
    plant = bench.plants[faulty]
    await bench.start_stream(range(NUM_SENSORS))
    errors = []
    bad = model.DEFAULT_INIT_TABLE[2].data ^ 0x01
    await bench.wait_for(lambda: any(t["data"] == [bad] for t in readbacks_of(plant, corrupted, 0.0)),
                         "the first failed readback", 2 * ODR_CYCLES, step=5)
    old_table = [fe.TableEntry(entry.addr, entry.data, entry.mask) for entry in model.DEFAULT_INIT_TABLE]
    new_table = [fe.TableEntry(model.REG_DATA_FORMAT, 0x4E)] + old_table[1:] + [fe.TableEntry(0x1D, 0x30)]
    written = {0: new_table[0].register_value(), 4: new_table[4].register_value()}
    for entry, value in written.items():
        await bench.write_reg(bench.sensor_reg(faulty, SENS_INIT_ENTRY + 4 * entry), value)
    failed_so_far = [t for t in readbacks_of(plant, corrupted, 0.0) if t["data"] == [bad]]
    transactions_at_write = len(plant.transactions)
    # The first attempt ends with the failed readback of BW_RATE (entry 2); the retry that
    # follows must still be on its way when the write has been answered.
    if len(failed_so_far) != 1 or not 6 <= transactions_at_write < 6 + 6:
        errors.append(
            f"the shadow write was answered after {len(failed_so_far)} failed readbacks and"
            f" {transactions_at_write} transfers, not during the retry"
        )
    for entry, value in written.items():
        seen = await bench.read_reg(bench.sensor_reg(faulty, SENS_INIT_ENTRY + 4 * entry))
        if seen != value:
            errors.append(f"sensor {faulty}: INIT_ENTRY{entry} reads 0x{seen:08X}, written 0x{value:08X}")
    await bench.wait_for(lambda: len(bench.data_reads(faulty)) >= 2, "streaming after the retries", 4 * ODR_CYCLES)
    await bench.cycles(100)
    errors += await bench.check_registers("after the retries, before APPLY")
    writes = [(addr, value) for addr, value, _ in plant.write_log]
    # Two attempts end at the BW_RATE readback (entry 2), the third writes the whole old table.
    want = model.init_writes()[:3] * 2 + model.init_writes()
    if writes != want:
        errors.append(f"sensor {faulty}: writes before APPLY {writes}, the old table's attempts give {want}")
    await bench.wait_read_end(faulty)
    writes_before = len(plant.write_log)
    await bench.apply({faulty: new_table})
    await bench.wait_for(lambda: len(bench.data_reads(faulty, since=bench.apply_done[-1])) >= 2,
                         "streaming with the new table", 4 * ODR_CYCLES)
    await bench.cycles(100)
    errors += await bench.check_registers("after APPLY")
    writes = [(addr, value) for addr, value, _ in plant.write_log[writes_before:]]
    want = [(entry.addr, entry.data) for entry in new_table]
    if writes != want:
        errors.append(f"sensor {faulty}: writes after APPLY {writes}, the new table gives {want}")
    if await bench.read_reg(bench.sensor_reg(faulty, SENS_FORMAT)) != 0x4E:
        errors.append(f"sensor {faulty}: FORMAT is not the new table's DATA_FORMAT 0x4E")
    await bench.stop_and_quiet()
    problems, _, _ = bench.finish({faulty})
    errors += problems
    formats = [fields["format"] for fields in received_fields(bench, faulty)]
    first_new = index_of_first_read_after(bench, faulty, bench.apply_done[-1])
    if formats[:first_new] != [0x4F] * first_new or formats[first_new:] != [0x4E] * (len(formats) - first_new):
        errors.append(f"sensor {faulty}: FORMAT in the beats {formats}, expected 0x4F then 0x4E from beat {first_new}")
    errors += check_seq_and_first(bench, faulty, [0, first_new])
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# pytest entry points: one simulation per cocotb test, each with its own seed name
# -------------------------------------------------------------------------------------------------


def _run(testcase):
    import simrun

    simrun.run("ivory_accel_seq", "test_top_faults", "faults_top", testcase, testcase=testcase)


def test_no_data_ready_stale():
    _run("no_data_ready_stale")


def test_stuck_int_polling():
    _run("stuck_int_polling")


def test_init_readback_retries():
    _run("init_readback_retries")


def test_init_readback_failed():
    _run("init_readback_failed")


def test_floating_sdio_suspect():
    _run("floating_sdio_suspect")


def test_reset_in_operation():
    _run("reset_in_operation")


def test_reset_before_turnaround():
    _run("reset_before_turnaround")


def test_glitch_as_burst_ends():
    _run("glitch_as_burst_ends")


def test_shadow_write_during_retry():
    _run("shadow_write_during_retry")
