"""Top-level tests of timed polling (specification sections 6, 7, 9 and 10): MODE forces a sensor
into POLL and back while four stream; POLL_PERIOD changed by shadow and APPLY, longer than
WATCHDOG_CYCLES, and short on a busy bus. The polled sensor is compared with an expectation written
here from the specification, the others with model.py; the bus monitor runs in every test.
"""

from __future__ import annotations

from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge

import fault_expect as fe
import model
import pkg_structs
from top_bench import CLK_NS, NUM_SENSORS, ODR_CYCLES, ODR_PERIOD_NS, OFF_EDGE_NS, TopBench, now_ns

WATCHDOG_CYCLES = 31_250  # configuration default
POLL_PERIOD_DEFAULT = fe.POLL_PERIOD_DEFAULT

# Register map (specification section 10).
REG_APPLY = 0x010
REG_IRQ_STATUS = 0x020
REG_IRQ_ENABLE = 0x024
REG_MODE = 0x044
SENS_POLL_PERIOD = 0x20
SENS_STATUS = 0x24
SENS_SAMPLES = 0x2C
SENS_DROPS = 0x30
SENS_WATCHDOG_EVENTS = 0x34
IRQ_APPLY_DONE = 5

# Margins of the expectation. A grant this close to a request event could fall on either
# side of it (model.py). The controller enters POLL and starts its timer a few cycles after
# the apply (fe.POLL_ENTRY_SLACK_CYCLES). POLL returns to RUN once INT is seen low for
# glitch_cycles cycles: SyncStages + glitch_cycles after the apply, plus this slack.
GRANT_MARGIN_CYCLES = model.GRANT_MARGIN_CYCLES
POLL_ENTRY_SLACK_CYCLES = fe.POLL_ENTRY_SLACK_CYCLES
RETURN_SLACK_CYCLES = 4
# Bus figures at the default configuration (specification section 4.2): a six-byte read and
# a one-byte access with their gaps, in cycles between nCS falls.
SAMPLE_READ_SLOT = 684 + 12
ONE_BYTE_SLOT = 204 + 12
BUS_SLACK_CYCLES = 40


def longest_wait_cycles(cfg: model.Config) -> int:
    """Longest wait of a DATA request for the bus: the transfer on it and N-1 other reads
    (section 9), counted as N reads and one MAINT access, with a few cycles of handover."""
    return cfg.num_sensors * SAMPLE_READ_SLOT + ONE_BYTE_SLOT + BUS_SLACK_CYCLES


# A configuration change is applied only with the polled sensor's INT low and no read of it
# or INT edge this close to the apply (cycles); the bench waits for such a moment.
QUIET_AROUND_APPLY_CYCLES = 300


def flag(fields, bit):
    return fields["flags"] >> bit & 1


def axes_of(regs):
    """The beat's X, Y, Z from the six data registers DATAX0..DATAZ1 (specification section 7)."""
    return [model.assemble_axis(regs[2 * axis], regs[2 * axis + 1]) for axis in range(3)]


# -------------------------------------------------------------------------------------------------
# Expectation of the polled sensor (specification sections 6 and 7)
# -------------------------------------------------------------------------------------------------


@dataclass
class Change:
    """One apply as the polled sensor sees it: the active MODE bit and POLL_PERIOD from then on.

    The copy to the active registers lies between earliest_ns (APPLY written) and latest_ns
    (irq_o rose with APPLY_DONE)."""

    earliest_ns: float
    latest_ns: float
    force_poll: bool
    poll_period: int


@dataclass
class Phase:
    """A stretch of the polled sensor in one mode. A POLL phase either starts a stay in POLL
    (entered from RUN) or continues one with a new POLL_PERIOD."""

    kind: str  # "run" or "poll"
    start_lo_ns: float
    start_hi_ns: float
    period: int = 0
    change: Change | None = None
    new_stay: bool = True


@dataclass
class Request:
    """An event that makes a DATA read pending: a qualify pulse in RUN or a poll expiry."""

    time_ns: float  # start of the cycle of the qualify pulse or of the expiry
    stamp: int
    rise_ns: float | None
    polled: bool


@dataclass
class PollBeat(model.ExpectedBeat):
    """An expected beat with the time of the request it answers (for the fairness check)."""

    request_ns: float | None = None
    phase: int = 0


class PollTimeline:
    """Expected beats of the sensor whose MODE bit and POLL_PERIOD the test changes.

    RUN after init is model.py's. POLL: the timer first expires POLL_PERIOD cycles after entering
    POLL, then every POLL_PERIOD cycles, whatever the bus does; each expiry makes a read pending
    with POLLED and the time base of the expiry as TIME; an expiry while one is pending sets
    OVERRUN and its newer TIME is taken (as a second qualify pulse in RUN does); INT schedules
    nothing. MODE cleared: RUN once INT is seen low for glitch_cycles cycles; qualify pulses
    after that make reads pending. The first expiry of each POLL phase lies in a window of a
    few cycles; it is fixed from the stream inside that window, every later one is exact.
    """

    def __init__(self, sensor, cfg: model.Config, timebase: model.TimeBase, changes):
        self.sensor = sensor
        self.cfg = cfg
        self.timebase = timebase
        self.changes = list(changes)
        self.fmt = model.format_after_init()
        self.phases: list[Phase] = []
        self.instants: dict[int, list[int]] = {}  # poll phase -> expiry cycles
        self.windows: dict[int, tuple[int, int]] = {}
        self.reads_by_phase: list[list] = []

    def _phases(self, init_end_ns):
        phases = [Phase("run", init_end_ns, init_end_ns + model.RUN_ENTRY_CYCLES * CLK_NS)]
        forced = False
        period = POLL_PERIOD_DEFAULT
        return_cycles = model.SYNC_STAGES + self.cfg.glitch_cycles + RETURN_SLACK_CYCLES
        for change in self.changes:
            if change.earliest_ns < init_end_ns:
                raise model.ModelAmbiguity(f"sensor {self.sensor}: an apply before init finished")
            hi_ns = change.latest_ns + POLL_ENTRY_SLACK_CYCLES * CLK_NS
            if change.force_poll and not forced:
                phases.append(Phase("poll", change.earliest_ns, hi_ns, change.poll_period, change, True))
            elif change.force_poll and change.poll_period != period:
                phases.append(Phase("poll", change.earliest_ns, hi_ns, change.poll_period, change, False))
            elif forced and not change.force_poll:
                phases.append(Phase("run", change.earliest_ns, change.latest_ns + return_cycles * CLK_NS, 0, change))
            forced, period = change.force_poll, change.poll_period
        return phases

    def build(self, int_changes, transactions, received, end_ns):
        """Expected beats (before the FIFO) and errors; received: the stream's beat fields of
        this sensor, in order (used only to place each POLL phase's first expiry)."""
        cfg = self.cfg
        timebase = self.timebase
        errors = []
        init_part, reads, split_errors = model.split_transactions(self.sensor, transactions)
        errors += split_errors
        if len(init_part) < len(model.expected_init_transactions()):
            return [], errors + [f"sensor {self.sensor}: init did not finish"]
        runs = model.int_high_runs(self.sensor, int_changes, timebase, cfg, end_ns)
        qualify_of = {run.rise_ns: run.qualify_ns for run in runs if run.qualifies}
        phases = self._phases(init_part[-1]["end_ns"])
        self.phases = phases
        margin_ns = GRANT_MARGIN_CYCLES * CLK_NS
        per_phase = [[] for _ in phases]
        for read in reads:
            grant_ns = read["start_ns"] - CLK_NS
            index = max(i for i, phase in enumerate(phases) if phase.start_lo_ns <= grant_ns)
            if index and grant_ns <= phases[index].start_hi_ns + margin_ns:
                errors.append(
                    f"sensor {self.sensor}: DATA read at {read['start_ns']:.0f} ns inside the apply window"
                    f" {phases[index].start_lo_ns:.0f}..{phases[index].start_hi_ns:.0f} ns (stimulus)"
                )
            per_phase[index].append(read)
        self.reads_by_phase = per_phase

        # RUN after init: the transaction model.
        end0 = phases[1].start_lo_ns if len(phases) > 1 else end_ns
        runs0 = [run for run in runs if not run.qualifies or run.qualify_ns < end0]
        first_beats, first_errors = model.sensor_expected_beats(self.sensor, runs0, init_part, per_phase[0], cfg)
        errors += first_errors
        beats = []
        for beat in first_beats:
            beats.append(
                PollBeat(
                    fields=beat.fields,
                    read_start_ns=beat.read_start_ns,
                    read_end_ns=beat.read_end_ns,
                    rise_ns=beat.rise_ns,
                    request_ns=qualify_of.get(beat.rise_ns),
                    phase=0,
                )
            )

        last_instant = None
        last_period = POLL_PERIOD_DEFAULT
        pin = fe.PinWave(int_changes)
        for index in range(1, len(phases)):
            phase = phases[index]
            last = index + 1 == len(phases)
            phase_end_ns = end_ns if last else phases[index + 1].start_lo_ns
            unread_limit_ns = end_ns - longest_wait_cycles(cfg) * CLK_NS if last else phase_end_ns
            seq0 = len(beats)
            if phase.kind == "poll":
                first_received = received[seq0] if per_phase[index] and seq0 < len(received) else None
                instants, window, instant_errors = self._instants(
                    phase, last_instant, last_period, first_received, phase_end_ns
                )
                errors += instant_errors
                self.instants[index] = instants
                self.windows[index] = window
                if instants:
                    last_instant = instants[-1]
                last_period = phase.period
                requests = [
                    Request(timebase.edge_ns(instant), instant & model.TIME_MASK, None, True) for instant in instants
                ]
            else:
                errors += self._check_return_quiet(phase, pin)
                requests = [
                    Request(run.qualify_ns, run.stamp, run.rise_ns, False)
                    for run in runs
                    if run.qualifies and phase.start_hi_ns < run.qualify_ns < phase_end_ns
                ]
            phase_beats, walk_errors = self._walk(requests, per_phase[index], seq0, unread_limit_ns, index)
            beats += phase_beats
            errors += walk_errors
        return beats, errors

    def _instants(self, phase, last_instant, last_period, first_received, end_ns):
        """Expiry cycles of one POLL phase, its first-expiry window and any error."""
        timebase = self.timebase
        period = phase.period
        lo = timebase.cycle_at(phase.change.earliest_ns)
        hi = timebase.cycle_at(phase.change.latest_ns)
        if phase.new_stay:
            window = (lo + period - 1, hi + period + POLL_ENTRY_SLACK_CYCLES)
        else:
            # The specification does not say what happens to the interval running at the
            # apply: the timer may finish it, compare against the new period or restart.
            # Each of these puts the first expiry of the new period inside this window.
            window = (lo, max(last_instant + last_period, hi + period) + POLL_ENTRY_SLACK_CYCLES)
        errors = []
        first = window[0]
        if first_received is not None:
            stamp = first_received["timestamp"]
            skipped = max(0, -(-(stamp - window[1]) // period))  # expiries overrun before the first read
            candidate = stamp - skipped * period
            if window[0] <= candidate <= window[1]:
                first = candidate
            else:
                errors.append(
                    f"sensor {self.sensor}: first poll expiry at time base {candidate} (POLL_PERIOD {period});"
                    f" the apply at {phase.change.earliest_ns:.0f}..{phase.change.latest_ns:.0f} ns puts it in"
                    f" {window[0]}..{window[1]}"
                )
        instants = []
        end_cycle = timebase.cycle_at(end_ns)
        instant = first
        while instant < end_cycle:
            instants.append(instant)
            instant += period
        return instants, window, errors

    def _check_return_quiet(self, phase, pin):
        """The stimulus keeps INT low from the apply until RUN is certain (SyncStages +
        glitch_cycles cycles later, with slack); otherwise the cycle of the return is open."""
        errors = []
        lo = phase.start_lo_ns
        hi = phase.start_hi_ns + GRANT_MARGIN_CYCLES * CLK_NS
        edges = [time_ns for time_ns in pin.times if lo <= time_ns <= hi]
        if pin.level_at(phase.start_lo_ns) or edges:
            errors.append(
                f"sensor {self.sensor}: INT not low throughout {lo:.0f}..{hi:.0f} ns around the return to RUN"
                " (stimulus)"
            )
        return errors

    def _walk(self, requests, reads, seq0, unread_limit_ns, phase_index):
        """Match the phase's reads, in order, with the request events before each grant."""
        margin_ns = GRANT_MARGIN_CYCLES * CLK_NS
        beats = []
        errors = []
        pending = None  # (Request, overrun)
        position = 0
        for number, read in enumerate(reads):
            grant_ns = read["start_ns"] - CLK_NS
            while position < len(requests) and requests[position].time_ns < grant_ns - margin_ns:
                pending = (requests[position], pending is not None)
                position += 1
            near = []
            while position < len(requests) and requests[position].time_ns <= grant_ns + margin_ns:
                near.append(requests[position])
                position += 1
            if near and (pending is not None or len(near) > 1):
                errors.append(
                    f"sensor {self.sensor}: request events at {[r.time_ns for r in near]} ns within"
                    f" {GRANT_MARGIN_CYCLES} cycles of a grant at {grant_ns:.0f} ns with another pending"
                    " (the order cannot be told; stimulus)"
                )
            if near:
                pending = (near[-1], pending is not None or len(near) > 1)
            seq = seq0 + number
            if pending is None:
                errors.append(
                    f"sensor {self.sensor}: DATA read at {read['start_ns']:.0f} ns in phase {phase_index}"
                    f" ({self.phases[phase_index].kind}) without a pending data-ready or poll expiry"
                )
                request, overrun = Request(read["start_ns"], 0, None, self.phases[phase_index].kind == "poll"), False
            else:
                request, overrun = pending
            pending = None
            fields = model.make_beat_fields(
                self.sensor,
                request.stamp,
                seq,
                self.fmt,
                list(read["data"]),
                first=(seq == 0),
                overrun=overrun,
                polled=request.polled,
            )
            beats.append(
                PollBeat(
                    fields=fields,
                    read_start_ns=read["start_ns"],
                    read_end_ns=read["end_ns"],
                    rise_ns=request.rise_ns,
                    request_ns=request.time_ns,
                    phase=phase_index,
                )
            )
        for request in requests[position:]:
            if request.time_ns < unread_limit_ns:
                kind = "poll expiry" if request.polled else "data-ready"
                errors.append(f"sensor {self.sensor}: {kind} at {request.time_ns:.0f} ns was never read")
        return beats, errors


# -------------------------------------------------------------------------------------------------
# Bench
# -------------------------------------------------------------------------------------------------


class PollingBench(TopBench):
    """The block, four plants, the bus monitor, the stream sink, the register master and the record."""

    WAIT_STEP_CYCLES = 20
    READ_END_STEP_CYCLES = 2

    def __init__(self, dut):
        super().__init__(dut, NUM_SENSORS)
        self.errors: list[str] = []
        self.changes: dict[int, list[Change]] = {sensor: [] for sensor in range(NUM_SENSORS)}
        self.irq_rises: list[float] = []
        self.shadow_mode = 0
        self.shadow_period = {sensor: POLL_PERIOD_DEFAULT for sensor in range(NUM_SENSORS)}
        self.active_mode = 0
        self.active_period = dict(self.shadow_period)

    async def start(self):
        """The common start-up, then timebase_o checked and APPLY_DONE enabled."""
        dut = self.dut
        await super().start()
        cocotb.start_soon(self._watch_irq())
        await self.cycles(20)
        await self.off_edge()
        seen = int(dut.timebase_o.value)
        want = self.timebase.value_at(now_ns())
        if seen != want:
            self.errors.append(f"timebase_o = {seen}, the specification's time base gives {want}")
        # APPLY_DONE is the only interrupt enabled: irq_o marks the end of every apply.
        await self.write_reg(REG_IRQ_ENABLE, 1 << IRQ_APPLY_DONE)

    def before_release(self):
        self.start_healthy_sources()
        self.watch_ncs()

    async def _watch_irq(self):
        while True:
            await RisingEdge(self.dut.irq_o)
            self.irq_rises.append(now_ns())

    # ---------------------------------------------------------------------------------------------
    # Time and waiting
    # ---------------------------------------------------------------------------------------------

    def data_reads(self, sensor, since=None):
        return [
            t
            for t in self.plants[sensor].transactions
            if fe.is_data_read(t) and (since is None or t["start_ns"] > since)
        ]

    async def wait_reads(self, sensor, count, since, limit_cycles, what):
        await self.wait_for(lambda: len(self.data_reads(sensor, since)) >= count, what, limit_cycles)

    # ---------------------------------------------------------------------------------------------
    # Streaming
    # ---------------------------------------------------------------------------------------------

    def restart_stream_at(self, sensor, rise_ns):
        """Restart a plant's 3200 Hz data-ready so that its next sample loads at rise_ns."""
        self.stream_start[sensor] = rise_ns
        self.plants[sensor].start_data_ready(
            ODR_PERIOD_NS, phase_ns=rise_ns - now_ns(), sample_source=self.sources[sensor]
        )

    # ---------------------------------------------------------------------------------------------
    # Registers
    # ---------------------------------------------------------------------------------------------

    async def write_mode(self, mode):
        """Shadow MODE write, checked by read-back."""
        await self.write_reg(REG_MODE, mode)
        self.shadow_mode = mode
        seen = await self.read_reg(REG_MODE)
        if seen != mode:
            self.errors.append(f"MODE reads 0x{seen:X} after writing 0x{mode:X}")

    async def write_poll_period(self, sensor, period):
        """Shadow POLL_PERIOD write, checked by read-back (with every other sensor's)."""
        await self.write_reg(self.sensor_reg(sensor, SENS_POLL_PERIOD), period)
        self.shadow_period[sensor] = period
        await self.check_poll_periods(f"after writing POLL_PERIOD {period} of sensor {sensor}")

    async def check_poll_periods(self, label):
        for sensor in range(self.num_sensors):
            seen = await self.read_reg(self.sensor_reg(sensor, SENS_POLL_PERIOD))
            if seen != self.shadow_period[sensor]:
                self.errors.append(
                    f"{label}: sensor {sensor} POLL_PERIOD reads {seen}, written {self.shadow_period[sensor]}"
                )

    async def apply(self, limit_cycles=4 * ODR_CYCLES):
        """Write APPLY; the copy lies between the write and the rise of irq_o (APPLY_DONE).
        Then APPLY must read 0, IRQ_STATUS hold APPLY_DONE alone, and clearing it drop irq_o."""
        rises = len(self.irq_rises)
        earliest = now_ns()
        await self.write_reg(REG_APPLY, 1)
        await self.wait_for(lambda: len(self.irq_rises) > rises, "irq_o (APPLY_DONE) after APPLY", limit_cycles, step=2)
        latest = self.irq_rises[rises]
        if await self.read_reg(REG_APPLY) & 1:
            self.errors.append(f"APPLY reads 1 after APPLY_DONE (apply at {earliest:.0f} ns)")
        irq_status = await self.read_reg(REG_IRQ_STATUS)
        if irq_status != 1 << IRQ_APPLY_DONE:
            self.errors.append(f"IRQ_STATUS 0x{irq_status:02X} after an apply, expected APPLY_DONE alone")
        await self.write_reg(REG_IRQ_STATUS, 1 << IRQ_APPLY_DONE)
        await self.off_edge()
        if int(self.dut.irq_o.value):
            self.errors.append("irq_o still high after APPLY_DONE was cleared")
        for sensor in range(self.num_sensors):
            before = (bool(self.active_mode >> sensor & 1), self.active_period[sensor])
            after = (bool(self.shadow_mode >> sensor & 1), self.shadow_period[sensor])
            if after != before:
                self.changes[sensor].append(Change(earliest, latest, *after))
        self.active_mode = self.shadow_mode
        self.active_period = dict(self.shadow_period)
        self.dut._log.info("apply at %.0f..%.0f ns: MODE 0x%X, POLL_PERIOD %s", earliest, latest, self.active_mode,
                           self.active_period)
        return earliest, latest

    def expected_state(self, sensor):
        return pkg_structs.STATE_POLL if self.active_mode >> sensor & 1 else pkg_structs.STATE_RUN

    async def check_registers(self, label, polled):
        """Every sensor's STATUS (state, no sticky bit, no attempt), WATCHDOG_EVENTS and DROPS,
        the polled sensor's SAMPLES against the reads granted, IRQ_STATUS clear."""
        for sensor in range(self.num_sensors):
            status = await self.read_reg(self.sensor_reg(sensor, SENS_STATUS))
            want = self.expected_state(sensor)
            if status != want:
                self.errors.append(f"{label}: sensor {sensor} STATUS {fe.status_text(status)}, expected"
                                   f" {fe.status_text(want)}")
            events = await self.read_reg(self.sensor_reg(sensor, SENS_WATCHDOG_EVENTS))
            if events:
                self.errors.append(f"{label}: sensor {sensor} WATCHDOG_EVENTS {events}, expected 0")
            drops = await self.read_reg(self.sensor_reg(sensor, SENS_DROPS))
            if drops:
                self.errors.append(f"{label}: sensor {sensor} DROPS {drops} with tready high")
        margin_ns = GRANT_MARGIN_CYCLES * CLK_NS
        start = now_ns()
        samples = await self.read_reg(self.sensor_reg(polled, SENS_SAMPLES))
        end = now_ns()
        # SAMPLES counts grants: every nCS fall of the sensor after its init transfers, the
        # read on the bus included.
        init_count = len(model.expected_init_transactions())
        falls = sorted(self.snapshots[polled])
        low = max(0, sum(1 for fall in falls if fall <= start - margin_ns) - init_count)
        high = max(0, sum(1 for fall in falls if fall <= end + margin_ns) - init_count)
        if not low <= samples <= high:
            self.errors.append(f"{label}: sensor {polled} SAMPLES {samples}, DATA reads granted {low}..{high}")
        irq_status = await self.read_reg(REG_IRQ_STATUS)
        if irq_status:
            self.errors.append(f"{label}: IRQ_STATUS 0x{irq_status:02X}, expected 0 (no stale, stuck or failed)")

    async def wait_apply_moment(self, polled, limit_cycles=4 * ODR_CYCLES):
        """Wait until the polled sensor's read has just ended with its INT low, and its next INT
        rise is far: an apply then meets no pending read and no INT edge of that sensor."""
        plant = self.plants[polled]
        waited_from = now_ns()
        while True:
            await self.wait_read_end(polled, limit_cycles)
            await self.cycles(2)
            far = self.next_data_ready_ns(polled) - now_ns() > QUIET_AROUND_APPLY_CYCLES * CLK_NS
            if not plant.int_level and far:
                return
            if now_ns() - waited_from > limit_cycles * CLK_NS:
                raise AssertionError(f"sensor {polled}: no read followed by a quiet INT within {limit_cycles} cycles")

    # ---------------------------------------------------------------------------------------------
    # Expectation and the end of a test
    # ---------------------------------------------------------------------------------------------

    def received_fields(self, sensor):
        return [beat.fields for beat in self.scoreboard.received if beat.fields["sensor"] == sensor]

    def expectation(self, polled, end_ns):
        beats = {}
        errors = []
        runs = {}
        timeline = None
        for sensor in range(self.num_sensors):
            changes = self.int_lines.changes[sensor]
            transactions = [t for t in self.plants[sensor].transactions if t["start_ns"] < end_ns]
            runs[sensor] = model.int_high_runs(sensor, changes, self.timebase, self.cfg, end_ns)
            if sensor == polled:
                timeline = PollTimeline(sensor, self.cfg, self.timebase, self.changes[sensor])
                received = self.received_fields(sensor)
                sensor_beats, sensor_errors = timeline.build(changes, transactions, received, end_ns)
            else:
                if self.changes[sensor] and any(change.force_poll for change in self.changes[sensor]):
                    raise AssertionError(f"sensor {sensor}: polled, but not the test's polled sensor")
                init_part, reads, split_errors = model.split_transactions(sensor, transactions)
                sensor_beats, sensor_errors = model.sensor_expected_beats(
                    sensor, runs[sensor], init_part, reads, self.cfg
                )
                sensor_errors += split_errors
                sensor_errors += model.check_watchdog_quiet(sensor, runs[sensor], init_part, end_ns, self.cfg)
            beats[sensor] = sensor_beats
            errors += sensor_errors
        in_push_order = sorted(
            (beat for sensor_beats in beats.values() for beat in sensor_beats), key=lambda beat: beat.read_end_ns
        )
        model.apply_fifo(in_push_order, model.ReadyWave([], 1, self.timebase), self.cfg)
        return model.Expectation(beats=beats, errors=errors, runs=runs, reads={}), timeline

    def fairness_errors(self, expectation):
        """Section 9: no pending DATA request waits for more than N-1 other DATA grants, and every
        read starts within the longest bus wait after its request."""
        errors = []
        qualify_of = {
            sensor: {run.rise_ns: run.qualify_ns for run in runs if run.qualifies}
            for sensor, runs in expectation.runs.items()
        }
        starts = {sensor: [beat.read_start_ns for beat in expectation.beats[sensor]] for sensor in expectation.beats}
        margin_ns = GRANT_MARGIN_CYCLES * CLK_NS
        longest = longest_wait_cycles(self.cfg)
        for sensor, beats in expectation.beats.items():
            for beat in beats:
                request_ns = getattr(beat, "request_ns", None)
                if request_ns is None and beat.rise_ns is not None:
                    request_ns = qualify_of[sensor].get(beat.rise_ns)
                if request_ns is None:
                    continue
                others = sum(
                    1
                    for other, other_starts in starts.items()
                    if other != sensor
                    for start in other_starts
                    if request_ns + margin_ns < start < beat.read_start_ns
                )
                wait = (beat.read_start_ns - request_ns) / CLK_NS
                if others > self.num_sensors - 1 or wait > longest:
                    errors.append(
                        f"sensor {sensor}: read at {beat.read_start_ns:.0f} ns waited {wait:.0f} cycles and"
                        f" {others} other DATA grants after its request at {request_ns:.0f} ns"
                        f" (at most {self.num_sensors - 1} grants, {longest} cycles)"
                    )
        return errors

    async def finish(self, polled):
        """Stop data-ready, wait for a quiet bus; bus monitor, plants, scoreboard, fairness.
        Returns (timeline, expectation); problems go to self.errors."""
        self.stop_stream()
        await self.wait_bus_quiet()
        end_ns = now_ns()
        self.errors += self.bus_problems()
        for plant in self.plants:
            writes = [(addr, value) for addr, value, _ in plant.write_log]
            if writes != model.init_writes():
                self.errors.append(f"sensor {plant.index}: writes {writes}, one init table gives {model.init_writes()}")
        expectation, timeline = self.expectation(polled, end_ns)
        mismatches = self.scoreboard.compare(expectation)
        self.errors += mismatches
        self.errors += self.fairness_errors(expectation)
        kept = sum(len(expectation.kept(sensor)) for sensor in expectation.beats)
        self.dut._log.info("scoreboard: %d beats compared with the expectation, %d mismatches", kept, len(mismatches))
        return timeline, expectation

    def report(self):
        for text in self.errors:
            self.dut._log.error(text)
        assert not self.errors, f"{len(self.errors)} problem(s):\n  " + "\n  ".join(self.errors[:60])


# -------------------------------------------------------------------------------------------------
# Checks made straight on the stream (independent of PollTimeline)
# -------------------------------------------------------------------------------------------------


def check_poll_stay(bench, sensor, beat_range, period, label, allow_overrun=False):
    """POLLED beats of one stretch with one POLL_PERIOD: each TIME one period after the one before
    (or a whole number of periods with OVERRUN), the read 1..longest-wait cycles after its TIME,
    the axes equal to the plant's data registers when nCS fell. Returns the beats' TIMEs."""
    errors = []
    beats = bench.received_fields(sensor)
    reads = bench.data_reads(sensor)
    timebase = bench.timebase
    stamps = []
    longest = longest_wait_cycles(bench.cfg)
    for index in beat_range:
        if index >= len(beats) or index >= len(reads):
            errors.append(f"{label}: sensor {sensor} beat {index} missing")
            break
        fields = beats[index]
        if not flag(fields, pkg_structs.FLAG_POLLED):
            errors.append(f"{label}: sensor {sensor} beat {index} (seq {fields['seq']}) without POLLED")
        overrun = flag(fields, pkg_structs.FLAG_OVERRUN)
        if overrun and not allow_overrun:
            errors.append(f"{label}: sensor {sensor} beat {index} with OVERRUN on an idle enough bus")
        if stamps:
            step = (fields["timestamp"] - stamps[-1]) & model.TIME_MASK
            if overrun:
                good = step % period == 0 and step >= 2 * period
            else:
                good = step == period
            if not good:
                errors.append(
                    f"{label}: sensor {sensor} beat {index} TIME {step} cycles after the previous poll"
                    f" (POLL_PERIOD {period}, OVERRUN={overrun})"
                )
        stamps.append(fields["timestamp"])
        wait = timebase.cycle_at(reads[index]["start_ns"]) - fields["timestamp"]
        if not 1 <= wait <= longest:
            errors.append(f"{label}: sensor {sensor} poll read starts {wait} cycles after its TIME")
        regs = bench.snapshots[sensor].get(reads[index]["start_ns"])
        if regs is None or axes_of(regs) != [fields["x"], fields["y"], fields["z"]]:
            errors.append(
                f"{label}: sensor {sensor} beat {index} axes {[fields['x'], fields['y'], fields['z']]}, the plant's"
                f" registers at the read give {None if regs is None else axes_of(regs)}"
            )
    return errors, stamps


def check_seq_and_first(bench, sensor):
    """Sequence numbers count every sample without a gap; FIRST on beat 0 only (one init)."""
    errors = []
    beats = bench.received_fields(sensor)
    seqs = [fields["seq"] for fields in beats]
    if seqs != [index & 0xFF for index in range(len(beats))]:
        errors.append(f"sensor {sensor}: sequence numbers {seqs}")
    firsts = [index for index, fields in enumerate(beats) if flag(fields, pkg_structs.FLAG_FIRST)]
    if firsts != [0]:
        errors.append(f"sensor {sensor}: FIRST on beats {firsts}, expected on beat 0 only")
    return errors


def beats_in_phase(timeline, phase_index):
    """Indices (per sensor, in order) of the reads of one phase of the timeline."""
    before = sum(len(reads) for reads in timeline.reads_by_phase[:phase_index])
    return range(before, before + len(timeline.reads_by_phase[phase_index]))


async def start_polling(bench, polled, period=None):
    """Four sensors stream; after two reads of `polled`, its MODE bit (and POLL_PERIOD) + APPLY."""
    await bench.start_stream(range(NUM_SENSORS))
    await bench.wait_reads(polled, 2, None, 4 * ODR_CYCLES, f"two reads of sensor {polled}")
    await bench.wait_apply_moment(polled)
    if period is not None:
        await bench.write_poll_period(polled, period)
    await bench.write_mode(1 << polled)
    # A shadow write alone changes nothing.
    status = await bench.read_reg(bench.sensor_reg(polled, SENS_STATUS))
    if status != pkg_structs.STATE_RUN:
        bench.errors.append(f"sensor {polled}: STATUS {fe.status_text(status)} after the shadow writes, before APPLY")
    return await bench.apply()


# -------------------------------------------------------------------------------------------------
# 1. MODE forces polling, and back
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=6_000, timeout_unit="us")
async def forced_poll_mode(dut):
    """MODE bit + APPLY while four stream: POLL (state 3), POLLED beats every POLL_PERIOD with the
    plant's registers, INT ignored; MODE cleared + APPLY: RUN (state 2), interrupt-driven beats."""
    bench = PollingBench(dut)
    await bench.start()
    polled = bench.rng.randrange(NUM_SENSORS)
    dut._log.info("polled sensor %d", polled)
    polls = 4
    _, applied = await start_polling(bench, polled)
    await bench.cycles(200)
    await bench.check_registers("after MODE + APPLY", polled)
    await bench.wait_reads(polled, polls, applied, (polls + 1) * POLL_PERIOD_DEFAULT + 4000, f"{polls} polls")
    await bench.check_registers("in POLL", polled)
    qualified_in_poll = [
        run
        for run in model.int_high_runs(polled, bench.int_lines.changes[polled], bench.timebase, bench.cfg, now_ns())
        if run.qualifies and run.qualify_ns > applied
    ]
    await bench.wait_apply_moment(polled)
    await bench.write_mode(0)
    _, returned = await bench.apply()
    await bench.cycles(200)
    await bench.check_registers("after MODE cleared + APPLY", polled)
    await bench.wait_reads(polled, 3, returned, 4 * ODR_CYCLES, "three interrupt-driven reads")
    timeline, _ = await bench.finish(polled)
    errors = bench.errors
    # Straight on the stream.
    kinds = [phase.kind for phase in timeline.phases]
    if kinds != ["run", "poll", "run"]:
        errors.append(f"sensor {polled}: phases {kinds} (bench)")
    else:
        poll_beats = beats_in_phase(timeline, 1)
        if len(poll_beats) < polls + 1:
            errors.append(f"sensor {polled}: {len(poll_beats)} reads in POLL, expected at least {polls + 1}")
        stay_errors, _ = check_poll_stay(bench, polled, poll_beats, POLL_PERIOD_DEFAULT, "POLL")
        errors += stay_errors
        beats = bench.received_fields(polled)
        others = [index for index in range(len(beats)) if index not in poll_beats]
        if any(flag(beats[index], pkg_structs.FLAG_POLLED) for index in others):
            errors.append(f"sensor {polled}: POLLED outside POLL on beats {others}")
        after = [index for index in others if index > poll_beats.stop - 1]
        if len(after) < 3:
            errors.append(f"sensor {polled}: {len(after)} interrupt-driven beats after the return, expected 3")
        # INT ignored in POLL: it qualified there (the plant kept its data-ready), and every read
        # of the stay is a poll read (checked above: each one follows a poll TIME).
        if len(qualified_in_poll) < polls - 1:
            errors.append(f"sensor {polled}: INT qualified {len(qualified_in_poll)} times in POLL (stimulus)")
    for sensor in range(NUM_SENSORS):
        errors += check_seq_and_first(bench, sensor)
    bench.report()


# -------------------------------------------------------------------------------------------------
# 2. POLL_PERIOD changed while polling
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=6_000, timeout_unit="us")
async def poll_period_change(dut):
    """POLL_PERIOD of a polled sensor written: read back at once, the spacing still the old one
    until APPLY, the new one after it."""
    bench = PollingBench(dut)
    await bench.start()
    polled = bench.rng.randrange(NUM_SENSORS)
    new_period = bench.rng.randrange(5_000, 9_000)
    dut._log.info("polled sensor %d, POLL_PERIOD %d then %d", polled, POLL_PERIOD_DEFAULT, new_period)
    _, applied = await start_polling(bench, polled)
    await bench.wait_reads(polled, 2, applied, 3 * POLL_PERIOD_DEFAULT + 4000, "two polls")
    await bench.wait_apply_moment(polled)
    await bench.write_poll_period(polled, new_period)
    written = now_ns()
    await bench.wait_reads(polled, 2, written, 3 * POLL_PERIOD_DEFAULT + 4000, "two polls after the shadow write")
    await bench.check_registers("POLL_PERIOD written, before APPLY", polled)
    await bench.wait_apply_moment(polled)
    _, changed = await bench.apply()
    await bench.check_poll_periods("after APPLY")
    # The interval running at the apply may end with either period (the specification is silent).
    await bench.wait_reads(polled, 4, changed, POLL_PERIOD_DEFAULT + 4 * new_period + 4000, "four polls after APPLY")
    await bench.cycles(100)
    await bench.check_registers("new POLL_PERIOD", polled)
    timeline, _ = await bench.finish(polled)
    errors = bench.errors
    kinds = [(phase.kind, phase.period) for phase in timeline.phases]
    if kinds != [("run", 0), ("poll", POLL_PERIOD_DEFAULT), ("poll", new_period)]:
        errors.append(f"sensor {polled}: phases {kinds} (bench)")
    else:
        old = beats_in_phase(timeline, 1)
        new = beats_in_phase(timeline, 2)
        reads = bench.data_reads(polled)
        after_write = [index for index in old if reads[index]["start_ns"] > written]
        if len(old) < 4 or len(after_write) < 2:
            errors.append(f"sensor {polled}: {len(old)} polls before APPLY, {len(after_write)} after the shadow write")
        if len(new) < 4:
            errors.append(f"sensor {polled}: {len(new)} polls after APPLY, expected at least 4")
        old_errors, old_stamps = check_poll_stay(bench, polled, old, POLL_PERIOD_DEFAULT, "old POLL_PERIOD")
        new_errors, new_stamps = check_poll_stay(bench, polled, new, new_period, "new POLL_PERIOD")
        errors += old_errors + new_errors
        if old_stamps and new_stamps:
            step = (new_stamps[0] - old_stamps[-1]) & model.TIME_MASK
            window = timeline.windows.get(2)
            dut._log.info("first interval after APPLY: %d cycles (old %d, new %d; first expiry window %s)",
                          step, POLL_PERIOD_DEFAULT, new_period, window)
    for sensor in range(NUM_SENSORS):
        errors += check_seq_and_first(bench, sensor)
    bench.report()


# -------------------------------------------------------------------------------------------------
# 3. POLL_PERIOD longer than WATCHDOG_CYCLES
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=8_000, timeout_unit="us")
async def long_poll_period(dut):
    """POLL_PERIOD 50,000 cycles, over WATCHDOG_CYCLES: the sensor polls every 50,000 cycles, never
    goes stale (STALE 0, WATCHDOG_EVENTS 0, no re-init on the bus)."""
    long_period = 50_000
    polls = 4
    bench = PollingBench(dut)
    await bench.start()
    polled = bench.rng.randrange(NUM_SENSORS)
    dut._log.info("polled sensor %d, POLL_PERIOD %d", polled, long_period)
    _, applied = await start_polling(bench, polled, period=long_period)
    for number in range(polls):
        try:
            read = await bench.wait_read_end(polled, long_period + 4000)
        except AssertionError as error:
            # Say what the sensor did instead (a stale re-init restarts the poll timer).
            bench.errors.append(f"poll {number}: {error}")
            await bench.check_registers(f"no poll {number}", polled)
            bench.report()
        # Past WATCHDOG_CYCLES since the last completed poll read, before the next expiry.
        await bench.cycles(WATCHDOG_CYCLES + 3_000)
        label = f"{WATCHDOG_CYCLES + 3_000} cycles after poll {number}"
        if (now_ns() - read["end_ns"]) / CLK_NS <= WATCHDOG_CYCLES:
            bench.errors.append(f"{label}: the status read came too early (bench)")
        await bench.check_registers(label, polled)
    timeline, _ = await bench.finish(polled)
    errors = bench.errors
    kinds = [(phase.kind, phase.period) for phase in timeline.phases]
    if kinds != [("run", 0), ("poll", long_period)]:
        errors.append(f"sensor {polled}: phases {kinds} (bench)")
    else:
        stay = beats_in_phase(timeline, 1)
        if len(stay) < polls:
            errors.append(f"sensor {polled}: {len(stay)} polls, expected at least {polls}")
        stay_errors, _ = check_poll_stay(bench, polled, stay, long_period, "POLL_PERIOD 50,000")
        errors += stay_errors
    status = await bench.read_reg(bench.sensor_reg(polled, SENS_STATUS))
    if status >> 4 & 1 or status & 0x7 != pkg_structs.STATE_POLL:
        errors.append(f"sensor {polled}: STATUS {fe.status_text(status)} at the end, expected POLL without STALE")
    for sensor in range(NUM_SENSORS):
        errors += check_seq_and_first(bench, sensor)
    bench.report()


# -------------------------------------------------------------------------------------------------
# 4. Short POLL_PERIOD on a busy bus
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=4_000, timeout_unit="us")
async def short_poll_period(dut):
    """POLL_PERIOD 2,000 cycles on one sensor while three stream at 3200 Hz: every stream equal to
    the expectation, DATA waits within the round-robin bound; then the three data-ready lines
    rise together just before an expiry, so that the poll waits for three reads (over 2,000
    cycles) and the next expiry finds it pending: one beat with OVERRUN and the newer TIME."""
    short_period = 2_000
    bench = PollingBench(dut)
    await bench.start()
    polled = bench.rng.randrange(NUM_SENSORS)
    others = [sensor for sensor in range(NUM_SENSORS) if sensor != polled]
    dut._log.info("polled sensor %d, POLL_PERIOD %d", polled, short_period)
    _, applied = await start_polling(bench, polled, period=short_period)
    await bench.cycles(2 * ODR_CYCLES)
    await bench.check_registers("random phases", polled)
    # Aligned burst: the others' INT rise LEAD cycles before an expiry I. The first of them is
    # granted before I; the poll, last in the round-robin after it (the polled sensor was granted
    # last), waits for three reads: 3 x 696 - LEAD + a few > 2,000, so expiry I + 2,000 overruns.
    lead = 52
    timebase = bench.timebase
    target = None
    for _ in range(10):
        await bench.wait_read_end(polled, short_period + 4000)
        await bench.cycles(2)
        idle = all(not bench.plants[s].int_level and not bench.plants[s].selected for s in others)
        beats = bench.received_fields(polled)
        if not idle or not beats or not flag(beats[-1], pkg_structs.FLAG_POLLED):
            continue
        now_cycle = timebase.cycle_at(now_ns())
        instant = beats[-1]["timestamp"]
        while instant - lead < now_cycle + 300:
            instant += short_period
        target = instant
        rise_ns = timebase.edge_ns(instant - lead) + OFF_EDGE_NS
        for sensor in others:
            bench.restart_stream_at(sensor, rise_ns)
        break
    if target is None:
        raise AssertionError("no moment for the aligned burst (bench)")
    dut._log.info("aligned data-ready %d cycles before the expiry at time base %d", lead, target)
    await bench.wait_reads(polled, 1, timebase.edge_ns(target), 3 * short_period, "the delayed poll")
    await bench.cycles(ODR_CYCLES + 2 * short_period)
    await bench.check_registers("after the aligned burst", polled)
    timeline, _ = await bench.finish(polled)
    errors = bench.errors
    kinds = [(phase.kind, phase.period) for phase in timeline.phases]
    if kinds != [("run", 0), ("poll", short_period)]:
        errors.append(f"sensor {polled}: phases {kinds} (bench)")
    else:
        stay = beats_in_phase(timeline, 1)
        stay_errors, _ = check_poll_stay(bench, polled, stay, short_period, "POLL_PERIOD 2,000", allow_overrun=True)
        errors += stay_errors
        beats = bench.received_fields(polled)
        overruns = [index for index in stay if index < len(beats) and flag(beats[index], pkg_structs.FLAG_OVERRUN)]
        reads = bench.data_reads(polled)
        delayed = [index for index in stay if reads[index]["start_ns"] > timebase.edge_ns(target)]
        if not delayed or delayed[0] >= len(beats):
            errors.append(f"sensor {polled}: no poll read after the expiry at {target}")
        else:
            fields = beats[delayed[0]]
            wait = timebase.cycle_at(reads[delayed[0]]["start_ns"]) - target
            dut._log.info("poll of expiry %d read %d cycles later; OVERRUN on beats %s", target, wait, overruns)
            if not flag(fields, pkg_structs.FLAG_OVERRUN) or fields["timestamp"] != target + short_period:
                errors.append(
                    f"sensor {polled}: the poll of expiry {target}, read {wait} cycles later, gives TIME"
                    f" {fields['timestamp']} OVERRUN={flag(fields, pkg_structs.FLAG_OVERRUN)}; expected TIME"
                    f" {target + short_period} with OVERRUN"
                )
        if any(beats[index]["timestamp"] == target for index in stay if index < len(beats)):
            errors.append(f"sensor {polled}: a beat with the overrun expiry's TIME {target}")
    for sensor in range(NUM_SENSORS):
        errors += check_seq_and_first(bench, sensor)
    bench.report()


# -------------------------------------------------------------------------------------------------
# pytest entry points: one simulation per cocotb test, each with its own seed name
# -------------------------------------------------------------------------------------------------


def _run(testcase):
    import simrun

    simrun.run("ivory_accel_seq", "test_top_polling", "polling_top", testcase, testcase=testcase)


def test_forced_poll_mode():
    _run("forced_poll_mode")


def test_poll_period_change():
    _run("poll_period_change")


def test_long_poll_period():
    _run("long_poll_period")


def test_short_poll_period():
    _run("short_poll_period")
