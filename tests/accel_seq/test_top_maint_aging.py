"""Top-level tests of MAINT aging in the scheduler (specification sections 4.2, 6, 9, 10 and 12).

Four sensors (default build). Sensor 0 is forced into timed polling through MODE; sensor 1 is
restarted by REINIT through AXI4-Lite while the others stream at 3200 Hz.

saturated_polling: POLL_PERIOD 100, far shorter than one six-byte read, so sensor 0 has a DATA
request pending at every grant and DATA-first alone would never grant a MAINT access. Section 9
ages MAINT: a MAINT request that has waited MaintAgeDefault = 15,625 cycles takes the next
grant. The bound on sensor 1's init comes from sections 4.2 and 9 at the default configuration
(H = sclk_div / 2 = 6):

- a six-byte read holds nCS low H + 56 x 2H + H = 684 cycles, and the gap 2H = 12 follows: 696;
- a one-byte init write or readback holds nCS low H + 16 x 2H + H = 204 cycles;
- one access waits at most the aging time and the transfer in flight when its age is reached
  (a six-byte read granted just before, with its gap): 15,625 + 696 = 16,321 cycles, plus
  HANDOVER_SLACK_CYCLES (40) for the response, the next request, the grant and the hand-over to
  the engine: 16,361 cycles from the previous access's nCS rise (the REINIT answer for the
  first) to its own nCS fall;
- the table's eight accesses (four writes, four readbacks): 8 x (16,361 + 204) = 132,520 cycles
  from the REINIT answer to the nCS rise of the last readback; STATUS then reads RUN.

Since DATA is pending at every grant, no access may start before its request has waited
15,625 cycles either (measured from the previous nCS rise, never later than the request; with
GRANT_MARGIN_CYCLES of tolerance), and the bus must stay busy back to back all the while (the
evidence of saturation). A DATA read never waits for more than N-1 = 3 other DATA grants and
one MAINT grant (section 9 allows one more per 15,625 cycles waited; every wait here is far
shorter), nor longer than 4 x 696 + 216 cycles and the slack (fault_expect).

Expected beats: sensors 2 and 3 and sensor 1 (split at its re-init, sequence numbers running on)
come from model.py. Sensor 0 is compared with an expectation written here: model.py before the
apply that forces polling, then one POLLED beat per read whose TIME is the latest poll expiry
before its grant and whose OVERRUN says that more than one expiry fell since the previous grant;
the expiries lie POLL_PERIOD apart from the first one, POLL_PERIOD after entering POLL. Where an
expiry falls within GRANT_MARGIN_CYCLES of a grant either side is accepted. The TIME's phase is
taken from the stream when the apply window (APPLY written to APPLY_DONE) is wider than the
period.

below_saturation: POLL_PERIOD 15,625. No MAINT grant may overtake a pending DATA request: at
the grant of every MAINT access (one cycle before its nCS fall) no other sensor has a qualified
data-ready or poll expiry unserved. The stimulus makes such contests on purpose: REINIT is
written 600 cycles before a poll expiry of sensor 0, and the data-ready of sensors 2 and 3 is
raised together during sensor 1's second init access and that of sensor 2 again during its
sixth; each of them must be served before sensor 1's next access.

The SPI bus monitor runs throughout; sensor 0 is disabled by ENABLE and APPLY at the end so
that the bus falls quiet.
"""

from __future__ import annotations

from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge, Timer

import fault_expect as fe
import model
import pkg_structs
from top_bench import CLK_NS, NUM_SENSORS, ODR_CYCLES, ODR_PERIOD_NS, OFF_EDGE_NS, TopBench, now_ns

# Register map (specification section 10).
REG_APPLY = 0x010
REG_REINIT = 0x014
REG_IRQ_STATUS = 0x020
REG_IRQ_ENABLE = 0x024
REG_ENABLE = 0x040
REG_MODE = 0x044
SENS_POLL_PERIOD = 0x20
SENS_STATUS = 0x24
SENS_FORMAT = 0x28
SENS_SAMPLES = 0x2C
SENS_DROPS = 0x30
SENS_WATCHDOG_EVENTS = 0x34
IRQ_APPLY_DONE = 5

CFG = model.Config()
POLLED = 0
REINIT_SENSOR = 1
INTERRUPT_SENSORS = (1, 2, 3)
SATURATING_PERIOD = 100
BELOW_SATURATION_PERIOD = 15_625

# Section 9: a MAINT request that has waited this long takes the next grant.
MAINT_AGE_CYCLES = 15_625
# Section 4.2 at the default configuration.
SAMPLE_READ_NCS = CFG.sample_read_cycles()  # 684
ONE_BYTE_NCS = CFG.one_byte_cycles()  # 204
GAP = CFG.gap_cycles()  # 12
SAMPLE_READ_SLOT = SAMPLE_READ_NCS + GAP  # 696
# Response, the controller's next request, the grant and the hand-over to the engine.
HANDOVER_SLACK_CYCLES = fe.BUS_SLACK_CYCLES
INIT_ACCESSES = len(model.expected_init_transactions())
ACCESS_WAIT_BOUND = MAINT_AGE_CYCLES + SAMPLE_READ_SLOT + HANDOVER_SLACK_CYCLES  # 16,361
ACCESS_WAIT_FLOOR = MAINT_AGE_CYCLES - model.GRANT_MARGIN_CYCLES
INIT_BOUND = INIT_ACCESSES * (ACCESS_WAIT_BOUND + ONE_BYTE_NCS)  # 132,520
DATA_WAIT_BOUND = fe.bus_wait_cycles(CFG)
# A grant follows the gap after nCS rises in the first cycle the engine is ready, and nCS
# falls one cycle after the grant: back to back, the bus is idle at most this long.
SATURATED_IDLE_CYCLES = GAP + model.GRANT_MARGIN_CYCLES
# STATUS is read this often during the init, and every few cycles near its end.
STATUS_POLL_CYCLES = 2_000
STATUS_RUN_SLACK_CYCLES = 40
# The apply that forces polling: the polled sensor's INT low, its read just ended, and its next
# data-ready at least this far away.
QUIET_AROUND_APPLY_CYCLES = 2_000
# Below saturation: REINIT this many cycles before a poll expiry of sensor 0.
REINIT_LEAD_CYCLES = 600
# INT raised this many cycles after the nCS fall of an aimed access: it qualifies 10 cycles
# later, well inside the 204 cycles of the access.
AIM_CYCLES = 40
# The controller presents its next table access this soon after the response; a DATA grant
# later than that after an access of sensor 1 met its MAINT request pending.
MAINT_REQUEST_CYCLES = 8


def cycles_of(time_ns: float) -> float:
    return time_ns / CLK_NS


def flag(fields, bit) -> int:
    return fields["flags"] >> bit & 1


def is_maint(transaction) -> bool:
    """A complete one-byte access without MB: an init write or readback."""
    return bool(transaction.get("complete")) and transaction.get("mb") == 0 and len(transaction.get("data", [])) == 1


@dataclass
class DataRead:
    """A DATA read on the bus with the time its request became pending."""

    sensor: int
    request_ns: float
    start_ns: float
    polled: bool

    @property
    def grant_ns(self) -> float:
        return self.start_ns - CLK_NS


@dataclass
class Access:
    """A MAINT access on the bus."""

    sensor: int
    start_ns: float
    end_ns: float

    @property
    def grant_ns(self) -> float:
        return self.start_ns - CLK_NS


class AgingBench(TopBench):
    """The block, four plants, the bus monitor, the stream sink, the register master and the record."""

    def __init__(self, dut, poll_period):
        super().__init__(dut, NUM_SENSORS)
        self.poll_period = poll_period
        self.errors: list[str] = []
        self.irq_rises: list[float] = []
        self.poll_apply = None  # (earliest_ns, latest_ns) of the apply that forced polling
        self.reinit = None  # (issued_ns, answered_ns)
        self.disable_apply = None
        self.status_log: list[tuple[float, float, int]] = []

    async def start(self):
        await super().start()
        cocotb.start_soon(self._watch_irq())
        await self.cycles(20)
        await self.write_reg(REG_IRQ_ENABLE, 1 << IRQ_APPLY_DONE)

    def before_release(self):
        self.start_healthy_sources()

    async def _watch_irq(self):
        while True:
            await RisingEdge(self.dut.irq_o)
            self.irq_rises.append(now_ns())

    # ---------------------------------------------------------------------------------------------
    # Record
    # ---------------------------------------------------------------------------------------------

    def data_reads(self, sensor, since=None):
        return [
            t
            for t in self.plants[sensor].transactions
            if fe.is_data_read(t) and (since is None or t["start_ns"] > since)
        ]

    def bus_log(self):
        """Every transfer on the bus in order, as (sensor, transaction)."""
        entries = [(sensor, t) for sensor, plant in enumerate(self.plants) for t in plant.transactions]
        return sorted(entries, key=lambda entry: entry[1]["start_ns"])

    def maint_accesses(self):
        return [Access(sensor, t["start_ns"], t["end_ns"]) for sensor, t in self.bus_log() if is_maint(t)]

    def reinit_accesses(self):
        """Sensor 1's accesses after REINIT (the second init table)."""
        return [t for t in self.plants[REINIT_SENSOR].transactions[INIT_ACCESSES:] if not fe.is_data_read(t)]

    async def until_ns(self, time_ns):
        if time_ns <= now_ns():
            raise AssertionError(f"bench: {time_ns:.0f} ns already passed at {now_ns():.0f} ns")
        await Timer(round((time_ns - now_ns()) * 1000), unit="ps")

    def restart_stream_at(self, sensor, rise_ns):
        """Restart a plant's 3200 Hz data-ready so that its next sample loads at rise_ns."""
        self.stream_start[sensor] = rise_ns
        self.plants[sensor].start_data_ready(
            ODR_PERIOD_NS, phase_ns=rise_ns - now_ns(), sample_source=self.sources[sensor]
        )

    # ---------------------------------------------------------------------------------------------
    # Registers
    # ---------------------------------------------------------------------------------------------

    async def status(self, sensor):
        start = now_ns()
        value = await self.read_reg(self.sensor_reg(sensor, SENS_STATUS))
        if sensor == REINIT_SENSOR:
            self.status_log.append((start, now_ns(), value))
        return value

    async def apply(self):
        """Write APPLY; the copy lies between the write and the rise of irq_o (APPLY_DONE)."""
        rises = len(self.irq_rises)
        earliest = now_ns()
        await self.write_reg(REG_APPLY, 1)
        await self.wait_for(lambda: len(self.irq_rises) > rises, "irq_o (APPLY_DONE) after APPLY", 4 * ODR_CYCLES,
                            step=2)
        latest = self.irq_rises[rises]
        if await self.read_reg(REG_APPLY) & 1:
            self.errors.append(f"APPLY reads 1 after APPLY_DONE (apply at {earliest:.0f} ns)")
        irq_status = await self.read_reg(REG_IRQ_STATUS)
        if irq_status != 1 << IRQ_APPLY_DONE:
            self.errors.append(f"IRQ_STATUS 0x{irq_status:02X} after an apply, expected APPLY_DONE alone")
        await self.write_reg(REG_IRQ_STATUS, 1 << IRQ_APPLY_DONE)
        return earliest, latest

    async def write_checked(self, addr, value, what):
        await self.write_reg(addr, value)
        seen = await self.read_reg(addr)
        if seen != value:
            self.errors.append(f"{what} reads 0x{seen:X} after writing 0x{value:X}")

    async def force_polling(self):
        """After a read of sensor 0 with its INT low and its next data-ready far: POLL_PERIOD and
        MODE written (shadows: STATUS still RUN), then APPLY."""
        plant = self.plants[POLLED]
        waited_from = now_ns()
        while True:
            await self.wait_read_end(POLLED)
            await self.cycles(2)
            far = self.next_data_ready_ns(POLLED) - now_ns() > QUIET_AROUND_APPLY_CYCLES * CLK_NS
            if not plant.int_level and far:
                break
            if now_ns() - waited_from > 4 * ODR_PERIOD_NS:
                raise AssertionError("sensor 0: no read followed by a quiet INT (bench)")
        await self.write_checked(self.sensor_reg(POLLED, SENS_POLL_PERIOD), self.poll_period, "POLL_PERIOD of sensor 0")
        await self.write_checked(REG_MODE, 1 << POLLED, "MODE")
        status = await self.status(POLLED)
        if status != pkg_structs.STATE_RUN:
            self.errors.append(f"sensor 0: STATUS {fe.status_text(status)} after the shadow writes, before APPLY")
        self.poll_apply = await self.apply()
        self.dut._log.info("MODE and POLL_PERIOD %d applied at %.0f..%.0f ns", self.poll_period, *self.poll_apply)

    async def write_reinit(self):
        issued = now_ns()
        answered = await self.write_reg(REG_REINIT, 1 << REINIT_SENSOR)
        self.reinit = (issued, answered)
        value = await self.read_reg(REG_REINIT)
        if value:
            self.errors.append(f"REINIT reads 0x{value:X}, expected 0")
        status = await self.status(REINIT_SENSOR)
        if status != pkg_structs.STATE_INIT:
            self.errors.append(f"sensor 1: STATUS {fe.status_text(status)} after REINIT, expected INIT, attempts 0")
        self.dut._log.info("REINIT of sensor 1 at %.0f..%.0f ns", issued, answered)

    async def disable_polled(self):
        """Stop every data-ready, ENABLE without sensor 0 and APPLY, then wait for a quiet bus."""
        self.stop_stream()
        await self.write_checked(REG_ENABLE, ((1 << NUM_SENSORS) - 1) & ~(1 << POLLED), "ENABLE")
        self.disable_apply = await self.apply()
        await self.wait_bus_quiet(quiet_cycles=300)

    async def check_registers(self):
        """At the end, the bus quiet: STATUS, FORMAT, SAMPLES (every DATA read granted),
        WATCHDOG_EVENTS, DROPS of every sensor, IRQ_STATUS clear."""
        for sensor in range(NUM_SENSORS):
            status = await self.status(sensor)
            want = pkg_structs.STATE_DISABLED if sensor == POLLED else pkg_structs.STATE_RUN
            if status != want:
                self.errors.append(f"end: sensor {sensor} STATUS {fe.status_text(status)}, expected"
                                   f" {fe.status_text(want)}")
            fmt = await self.read_reg(self.sensor_reg(sensor, SENS_FORMAT))
            if fmt != model.format_after_init():
                self.errors.append(f"end: sensor {sensor} FORMAT 0x{fmt:02X}")
            samples = await self.read_reg(self.sensor_reg(sensor, SENS_SAMPLES))
            reads = len(self.data_reads(sensor))
            if samples != reads:
                self.errors.append(f"end: sensor {sensor} SAMPLES {samples}, {reads} DATA reads on the bus")
            for offset, name in ((SENS_WATCHDOG_EVENTS, "WATCHDOG_EVENTS"), (SENS_DROPS, "DROPS")):
                value = await self.read_reg(self.sensor_reg(sensor, offset))
                if value:
                    self.errors.append(f"end: sensor {sensor} {name} {value}, expected 0")
        irq_status = await self.read_reg(REG_IRQ_STATUS)
        if irq_status:
            self.errors.append(f"end: IRQ_STATUS 0x{irq_status:02X}, expected 0")

    # ---------------------------------------------------------------------------------------------
    # Sensor 1's init after REINIT
    # ---------------------------------------------------------------------------------------------

    async def follow_reinit(self, limit_cycles, aims=None, status_poll=False):
        """Wait for each of the eight accesses after REINIT (each within limit_cycles of the
        previous nCS rise). aims: access number -> sensors whose data-ready is raised AIM_CYCLES
        after that access's nCS fall. Returns the nCS rise of the last access."""
        aims = aims or {}
        previous_ns = self.reinit[1]
        self._polling_status = status_poll
        if status_poll:
            cocotb.start_soon(self._poll_status())
        for number in range(1, INIT_ACCESSES + 1):
            remaining = limit_cycles - cycles_of(now_ns() - previous_ns)
            fall = await self.wait_ncs_level(
                REINIT_SENSOR, 0, max(remaining, 1), f"sensor 1: init access {number} after REINIT not started within"
                f" {limit_cycles} cycles of the previous one"
            )
            for sensor in aims.get(number, ()):
                if self.plants[sensor].int_level or self.plants[sensor].selected:
                    self.errors.append(f"sensor {sensor}: INT high or on the bus at the aimed access {number} (bench)")
                self.restart_stream_at(sensor, fall + AIM_CYCLES * CLK_NS + OFF_EDGE_NS)
            if number == INIT_ACCESSES and status_poll:
                # The first read after RUN is taken at once (INT has been high since the first
                # sample after REINIT); the plant's next sample comes after it, never during it.
                self.restart_stream_at(REINIT_SENSOR, fall + 6_000 * CLK_NS)
            previous_ns = await self.wait_ncs_level(REINIT_SENSOR, 1)
        # The poller ends after its current wait; STATUS is read at once from here on.
        self._polling_status = False
        return previous_ns

    async def _poll_status(self):
        while self._polling_status:
            await self.status(REINIT_SENSOR)
            await self.delay(STATUS_POLL_CYCLES)

    def check_status_log(self, last_end_ns):
        """Sensor 1's STATUS read during its init (answered before the last readback ended):
        INIT with a fresh attempt count and no sticky bit."""
        during = [(start, end, value) for start, end, value in self.status_log
                  if self.reinit[1] <= start and end < last_end_ns]
        for start, _, value in during:
            if value != pkg_structs.STATE_INIT:
                self.errors.append(f"sensor 1: STATUS {fe.status_text(value)} at {start:.0f} ns during its init,"
                                   " expected INIT, attempts 0")
        return len(during)

    async def wait_status_run(self, end_ns):
        """Read sensor 1's STATUS until it reads RUN; returns the cycles from end_ns to that read."""
        while True:
            start = now_ns()
            status = await self.status(REINIT_SENSOR)
            if status == pkg_structs.STATE_RUN:
                return cycles_of(start - end_ns)
            if status != pkg_structs.STATE_INIT:
                self.errors.append(f"sensor 1: STATUS {fe.status_text(status)} at the end of its init")
            if cycles_of(now_ns() - end_ns) > STATUS_RUN_SLACK_CYCLES:
                self.errors.append(
                    f"sensor 1: STATUS not RUN {STATUS_RUN_SLACK_CYCLES} cycles after its last readback"
                    f" ({fe.status_text(status)})"
                )
                return None
            await self.delay(2)

    # ---------------------------------------------------------------------------------------------
    # Expectation
    # ---------------------------------------------------------------------------------------------

    def segments(self, sensor, inits):
        """A plant's transactions as `inits` runs of (init accesses, DATA reads after them)."""
        transactions = self.plants[sensor].transactions
        errors = []
        segments = []
        position = 0
        for index in range(inits):
            init = transactions[position : position + INIT_ACCESSES]
            errors += [f"init run {index}: {text}" for text in model.check_init_transactions(sensor, init)]
            for entry, readback in zip(model.DEFAULT_INIT_TABLE, init[1::2]):
                if list(readback.get("data", [])) != [entry.data]:
                    errors.append(f"sensor {sensor} init run {index}: readback of 0x{entry.addr:02X} gave"
                                  f" {readback.get('data')} (the plant holds what was written)")
            position += INIT_ACCESSES
            reads = []
            while position < len(transactions) and fe.is_data_read(transactions[position]):
                reads.append(transactions[position])
                position += 1
            segments.append((init, reads))
        for transaction in transactions[position:]:
            errors.append(f"sensor {sensor}: transfer outside its init runs and reads: {fe.describe(transaction)}")
        return segments, errors

    def interrupt_beats(self, sensor, runs, segments, seq_offset=0, run_filter=None):
        """model.py's beats of an interrupt-driven sensor over its init runs, sequence numbers
        running on; returns (beats, DataRead list, errors)."""
        errors = []
        beats = []
        data_reads = []
        boundary = None
        qualify_of = {run.rise_ns: run.qualify_ns for run in runs if run.qualifies}
        for index, (init, reads) in enumerate(segments):
            last = index == len(segments) - 1
            # A data-ready that qualified after the last read of an init run is served in the
            # next one, by its level at the entry to RUN.
            limit = None if last or not reads else reads[-1]["start_ns"] - CLK_NS
            own = [
                run
                for run in runs
                if run.qualifies
                and (boundary is None or run.qualify_ns > boundary)
                and (limit is None or run.qualify_ns <= limit)
                and (run_filter is None or run_filter(run))
            ]
            seg_beats, seg_errors = model.sensor_expected_beats(sensor, own, init, reads, self.cfg)
            errors += [f"init run {index}: {text}" for text in seg_errors]
            if len(init) == INIT_ACCESSES:
                entry_ns = init[-1]["end_ns"] + model.RUN_ENTRY_CYCLES * CLK_NS
            else:
                entry_ns = 0.0
            for beat in seg_beats:
                beat.fields["seq"] = (beat.fields["seq"] + seq_offset) & 0xFF
                qualify = qualify_of.get(beat.rise_ns)
                request = entry_ns if qualify is None else max(qualify, entry_ns)
                data_reads.append(DataRead(sensor, request, beat.read_start_ns, False))
            seq_offset += len(reads)
            beats += seg_beats
            if reads:
                boundary = reads[-1]["start_ns"] - CLK_NS
            elif init:
                boundary = init[-1]["end_ns"] if boundary is None else boundary
        return beats, data_reads, errors

    def poll_beats(self, reads, received, seq0):
        """Expected POLLED beats of sensor 0 for its reads after the apply (specification sections
        6 and 7); received: its beats from the stream in the same order (used only to pick among
        outcomes the specification allows). Returns (beats, DataRead list, errors)."""
        errors = []
        period = self.poll_period
        margin = model.GRANT_MARGIN_CYCLES
        timebase = self.timebase
        lo = timebase.cycle_at(self.poll_apply[0]) + period - 1
        hi = timebase.cycle_at(self.poll_apply[1]) + period + fe.POLL_ENTRY_SLACK_CYCLES
        if not reads:
            return [], [], ["sensor 0: no read after the apply that forced polling"]
        grants = [timebase.cycle_at(read["start_ns"]) - 1 for read in reads]
        # The expiries' phase: the first beat's TIME is one of them.
        if received:
            phase = received[0]["timestamp"] % period
        else:
            phase = lo % period
        first_candidates = [cycle for cycle in range(lo, hi + 1) if cycle % period == phase]
        if not first_candidates:
            errors.append(f"sensor 0: first POLLED TIME {received[0]['timestamp']} is not POLL_PERIOD {period}"
                          f" after entering POLL at time base {lo - period + 1}..{hi - period}")
            first_candidates = [lo]
        end_cycle = grants[-1] + margin + 1
        instants = list(range(first_candidates[0], end_cycle + 1, period))
        first_read = reads[0]["start_ns"]
        if cycles_of(first_read - timebase.edge_ns(first_candidates[0])) < 1:
            errors.append(f"sensor 0: poll read at {first_read:.0f} ns before the first expiry")
        beats = []
        data_reads = []
        previous = None
        for number, (read, grant) in enumerate(zip(reads, grants)):
            outcomes = set()
            if previous is None:
                low_options = [candidate - 1 for candidate in first_candidates]
            else:
                low_options = [previous - margin, previous + margin]
            for low in low_options:
                for high in (grant - margin, grant + margin):
                    pending = [cycle for cycle in instants if low < cycle <= high]
                    if pending:
                        outcomes.add((pending[-1], len(pending) > 1))
            if not outcomes:
                errors.append(f"sensor 0: poll read at {read['start_ns']:.0f} ns without a poll expiry pending")
                outcomes = {(grant, False)}
            got = received[number] if number < len(received) else None
            choice = None
            if got is not None:
                key = (got["timestamp"], bool(flag(got, pkg_structs.FLAG_OVERRUN)))
                if key in outcomes:
                    choice = key
            if choice is None:
                choice = sorted(outcomes)[-1]
            stamp, overrun = choice
            fields = model.make_beat_fields(
                POLLED, stamp, seq0 + number, model.format_after_init(), list(read["data"]), first=False,
                overrun=overrun, polled=True,
            )
            beats.append(model.ExpectedBeat(fields=fields, read_start_ns=read["start_ns"],
                                            read_end_ns=read["end_ns"], rise_ns=None))
            # Pending since the first expiry after the previous grant (the later reading when
            # it is close to that grant).
            since_low = first_candidates[-1] - 1 if previous is None else previous + margin
            since = next((cycle for cycle in instants if cycle > since_low), stamp)
            data_reads.append(DataRead(POLLED, timebase.edge_ns(min(since, stamp)), read["start_ns"], True))
            previous = grant
        return beats, data_reads, errors

    def expectation(self, end_ns):
        """Expected beats of every sensor and the DATA reads with their request times."""
        errors = []
        beats = {}
        data_reads = []
        runs = {
            sensor: model.int_high_runs(sensor, self.int_lines.changes[sensor], self.timebase, self.cfg, end_ns)
            for sensor in range(NUM_SENSORS)
        }
        received = {sensor: self.received_fields(sensor) for sensor in range(NUM_SENSORS)}
        for sensor in INTERRUPT_SENSORS:
            inits = 2 if sensor == REINIT_SENSOR else 1
            segments, seg_errors = self.segments(sensor, inits)
            errors += seg_errors
            sensor_beats, sensor_reads, beat_errors = self.interrupt_beats(sensor, runs[sensor], segments)
            errors += beat_errors
            init_last = segments[-1][0]
            errors += model.check_watchdog_quiet(sensor, runs[sensor], init_last, end_ns, self.cfg)
            beats[sensor] = sensor_beats
            data_reads += sensor_reads
        # Sensor 0: interrupt-driven up to the apply, POLLED after it.
        apply_lo, apply_hi = self.poll_apply
        segments, seg_errors = self.segments(POLLED, 1)
        errors += seg_errors
        init, reads = segments[0]
        before = [read for read in reads if read["start_ns"] - CLK_NS < apply_lo]
        after = reads[len(before):]
        for read in after:
            if read["start_ns"] - CLK_NS <= apply_hi:
                errors.append(f"sensor 0: DATA read at {read['start_ns']:.0f} ns inside the apply window (stimulus)")
        run_beats, run_reads, run_errors = self.interrupt_beats(
            POLLED, runs[POLLED], [(init, before)], run_filter=lambda run: run.qualify_ns < apply_lo
        )
        errors += run_errors
        poll, poll_reads, poll_errors = self.poll_beats(after, received[POLLED][len(run_beats):], len(run_beats))
        errors += poll_errors
        beats[POLLED] = run_beats + poll
        data_reads += run_reads + poll_reads
        in_push_order = sorted((b for s in beats.values() for b in s), key=lambda beat: beat.read_end_ns)
        model.apply_fifo(in_push_order, model.ReadyWave(self.tready_changes, self.tready_initial, self.timebase),
                         self.cfg)
        return model.Expectation(beats=beats, errors=errors, runs=runs, reads={}), data_reads

    def received_fields(self, sensor):
        return [beat.fields for beat in self.scoreboard.received if beat.fields["sensor"] == sensor]

    # ---------------------------------------------------------------------------------------------
    # Checks
    # ---------------------------------------------------------------------------------------------

    def fairness(self, data_reads):
        """Section 9: a pending DATA request waits for at most N-1 other DATA grants and one MAINT
        grant (one more for every 15,625 cycles waited; every wait here is shorter). Returns the
        worst (wait cycles, other DATA grants, MAINT grants) seen."""
        margin_ns = model.GRANT_MARGIN_CYCLES * CLK_NS
        accesses = self.maint_accesses()
        worst = [0, 0, 0]
        for read in data_reads:
            low = read.request_ns + margin_ns
            others = sum(
                1 for other in data_reads if other.sensor != read.sensor and low < other.grant_ns < read.grant_ns
            )
            maint = sum(1 for access in accesses if low < access.grant_ns < read.grant_ns)
            wait = cycles_of(read.grant_ns - read.request_ns)
            worst = [max(worst[0], wait), max(worst[1], others), max(worst[2], maint)]
            if others > NUM_SENSORS - 1 or maint > 1 or wait > DATA_WAIT_BOUND:
                self.errors.append(
                    f"sensor {read.sensor}: DATA read at {read.start_ns:.0f} ns waited {wait:.0f} cycles,"
                    f" {others} other DATA grants and {maint} MAINT grants after its request at"
                    f" {read.request_ns:.0f} ns (at most {NUM_SENSORS - 1}, 1 and {DATA_WAIT_BOUND} cycles)"
                )
        return worst

    def check_reinit_on_bus(self):
        """Sensor 1's second table seen by the bus monitor: each entry's write, then its readback,
        in table order; the other sensors wrote their table once."""
        transfers = [t for t in self.monitor.transfers if t["sensor"] == REINIT_SENSOR and not t["reset"]]
        table_runs = [t for t in transfers if t.get("nbytes") == 1]
        second = table_runs[INIT_ACCESSES : 2 * INIT_ACCESSES]
        expected = model.expected_init_transactions()
        seen = [(t.get("rw"), t.get("addr"), t.get("wbytes") if t.get("rw") == 0 else None) for t in second]
        want = [(e["rw"], e["addr"], e.get("data")) for e in expected]
        if len(table_runs) != 2 * INIT_ACCESSES or seen != want:
            self.errors.append(f"sensor 1: one-byte transfers after REINIT on the bus {seen}, the table gives {want}"
                               f" ({len(table_runs)} one-byte transfers in all)")
        for plant in self.plants:
            writes = [(addr, value) for addr, value, _ in plant.write_log]
            tables = 2 if plant.index == REINIT_SENSOR else 1
            if writes != model.init_writes() * tables:
                self.errors.append(f"sensor {plant.index}: register writes {writes}, expected the table {tables}x")

    def check_first_flags(self):
        reinit_reads = len(self.segments(REINIT_SENSOR, 2)[0][0][1])
        for sensor in range(NUM_SENSORS):
            beats = self.received_fields(sensor)
            firsts = [index for index, fields in enumerate(beats) if flag(fields, pkg_structs.FLAG_FIRST)]
            want = [0, reinit_reads] if sensor == REINIT_SENSOR else [0]
            if firsts != want:
                self.errors.append(f"sensor {sensor}: FIRST on beats {firsts}, expected {want}")

    async def finish(self):
        """Bus monitor, plants, registers; the stream against the expectation; fairness."""
        end_ns = now_ns()
        self.errors += self.bus_problems()
        self.check_reinit_on_bus()
        expectation, data_reads = self.expectation(end_ns)
        mismatches = self.scoreboard.compare(expectation)
        self.errors += mismatches
        kept = sum(len(expectation.kept(sensor)) for sensor in expectation.beats)
        self.dut._log.info("scoreboard: %d beats compared, %d mismatches", kept, len(mismatches))
        if disabled := self.disable_apply:
            late = [t for t in self.plants[POLLED].transactions if t["start_ns"] > disabled[1]]
            if late:
                self.errors.append(f"sensor 0: {len(late)} transfers after it was disabled")
        self.check_first_flags()
        await self.check_registers()
        worst = self.fairness(data_reads)
        self.dut._log.info(
            "DATA reads: %d; longest wait %d cycles (bound %d), at most %d other DATA grants and %d MAINT"
            " grants while pending", len(data_reads), worst[0], DATA_WAIT_BOUND, worst[1], worst[2]
        )
        return expectation, data_reads

    def report(self):
        for text in self.errors:
            self.dut._log.error(text)
        assert not self.errors, f"{len(self.errors)} problem(s):\n  " + "\n  ".join(self.errors[:60])


async def stream_until_running(bench):
    """Four sensors stream at random phases until each has had a DATA read."""
    await bench.start_stream(range(NUM_SENSORS))
    await bench.wait_for(
        lambda: all(bench.data_reads(sensor) for sensor in range(NUM_SENSORS)),
        "a DATA read of every sensor",
        3 * ODR_CYCLES,
    )


# -------------------------------------------------------------------------------------------------
# 1. Saturating polls: sensor 1's init completes through the aging
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=420_000 * CLK_NS, timeout_unit="ns")
async def saturated_polling(dut):
    """POLL_PERIOD 100 on sensor 0 while 1, 2, 3 stream; REINIT of sensor 1: each init access
    waits 15,621..16,361 cycles, the table in order within 132,520 cycles, then RUN and FIRST."""
    bench = AgingBench(dut, SATURATING_PERIOD)
    await bench.start()
    await stream_until_running(bench)
    await bench.force_polling()
    await bench.cycles(2_000)
    status = await bench.status(POLLED)
    if status != pkg_structs.STATE_POLL:
        bench.errors.append(f"sensor 0: STATUS {fe.status_text(status)} after the apply, expected POLL")
    # REINIT right after a read of sensor 1, its INT low.
    while True:
        await bench.wait_read_end(REINIT_SENSOR)
        await bench.cycles(2)
        if not bench.plants[REINIT_SENSOR].int_level:
            break
    await bench.write_reinit()
    last_end = await bench.follow_reinit(ACCESS_WAIT_BOUND + 2_000, status_poll=True)
    to_run = await bench.wait_status_run(last_end)
    status_reads = bench.check_status_log(last_end)
    if status_reads < 30:
        bench.errors.append(f"sensor 1: STATUS read only {status_reads} times during its init (bench)")
    issued, answered = bench.reinit
    accesses = bench.reinit_accesses()
    waits = []
    previous_ns = issued
    for number, access in enumerate(accesses, start=1):
        wait_floor = cycles_of(access["start_ns"] - previous_ns)
        wait = cycles_of(access["start_ns"] - (answered if number == 1 else previous_ns))
        waits.append(wait)
        if wait > ACCESS_WAIT_BOUND or wait_floor < ACCESS_WAIT_FLOOR:
            bench.errors.append(
                f"sensor 1: init access {number} started {wait:.0f} cycles after the previous nCS rise"
                f" (or the REINIT answer); the aging puts it in {ACCESS_WAIT_FLOOR}..{ACCESS_WAIT_BOUND}"
            )
        previous_ns = access["end_ns"]
    total = cycles_of(last_end - answered)
    if total > INIT_BOUND:
        bench.errors.append(f"sensor 1: init took {total:.0f} cycles from the REINIT answer, bound {INIT_BOUND}")
    # Saturation: the bus never idle longer than the gap and the grant all through the init.
    log = [t for _, t in bench.bus_log() if answered < t["start_ns"] <= last_end]
    idle = [cycles_of(later["start_ns"] - earlier["end_ns"]) for earlier, later in zip(log, log[1:])]
    data_during = sum(1 for t in log if fe.is_data_read(t))
    if not idle or max(idle) > SATURATED_IDLE_CYCLES:
        bench.errors.append(f"bus idle up to {max(idle, default=None)} cycles during the init: not saturated"
                            f" (stimulus; {SATURATED_IDLE_CYCLES} back to back)")
    dut._log.info(
        "AGING init access waits %s cycles (min %.0f, max %.0f; bound %d..%d); init %.0f cycles from REINIT"
        " answer to last readback (bound %d), STATUS RUN read %s cycles later; %d DATA reads during it;"
        " longest bus idle %s cycles",
        [round(w) for w in waits], min(waits, default=0), max(waits, default=0), ACCESS_WAIT_FLOOR,
        ACCESS_WAIT_BOUND, total, INIT_BOUND, to_run, data_during, max(idle, default=None),
    )
    # Sensor 1 streams again: three DATA reads after its init (the first at once, by its level).
    await bench.wait_for(
        lambda: len(bench.data_reads(REINIT_SENSOR, since=last_end)) >= 3, "three reads of sensor 1 after init",
        3 * ODR_CYCLES,
    )
    await bench.disable_polled()
    await bench.finish()
    bench.report()


# -------------------------------------------------------------------------------------------------
# 2. Below saturation: no MAINT grant overtakes a pending DATA request
# -------------------------------------------------------------------------------------------------


def pending_at(data_reads, grant_ns, exclude):
    """DATA requests pending (clearly before grant_ns and granted clearly after it)."""
    margin_ns = model.GRANT_MARGIN_CYCLES * CLK_NS
    return [
        read
        for read in data_reads
        if read.sensor != exclude and read.request_ns < grant_ns - margin_ns and read.grant_ns > grant_ns + margin_ns
    ]


@cocotb.test(timeout_time=200_000 * CLK_NS, timeout_unit="ns")
async def below_saturation(dut):
    """POLL_PERIOD 15,625: DATA requests pending at a MAINT grant never lose to it; the aimed
    contests (a poll expiry, two data-ready lines together, one alone) all go to DATA."""
    bench = AgingBench(dut, BELOW_SATURATION_PERIOD)
    await bench.start()
    await stream_until_running(bench)
    await bench.force_polling()
    # The poll expiries: the first POLLED beat's TIME is one of them.
    await bench.wait_for(
        lambda: any(flag(f, pkg_structs.FLAG_POLLED) for f in bench.received_fields(POLLED)),
        "a POLLED beat of sensor 0", 2 * ODR_CYCLES + 4_000,
    )
    first = next(f for f in bench.received_fields(POLLED) if flag(f, pkg_structs.FLAG_POLLED))["timestamp"]
    timebase = bench.timebase
    expiry = first
    while expiry - timebase.cycle_at(now_ns()) < 6_000 + REINIT_LEAD_CYCLES:
        expiry += BELOW_SATURATION_PERIOD
    await bench.until_ns(timebase.edge_ns(expiry - 6_000) + OFF_EDGE_NS)
    # Sensors 1, 2, 3 quiet (INT low, off the bus), then their next samples far past the init.
    quiet = (1, 2, 3)
    await bench.wait_for(
        lambda: all(not bench.plants[s].int_level and not bench.plants[s].selected for s in quiet),
        "sensors 1, 2 and 3 quiet", 4_000, step=2,
    )
    for sensor in quiet:
        bench.restart_stream_at(sensor, timebase.edge_ns(expiry + 8_000) + OFF_EDGE_NS)
    reinit_at = timebase.edge_ns(expiry - REINIT_LEAD_CYCLES) + OFF_EDGE_NS
    await bench.until_ns(reinit_at)
    await bench.write_reinit()
    last_end = await bench.follow_reinit(DATA_WAIT_BOUND, aims={2: (2, 3), 6: (2,)})
    dut._log.info("REINIT %d cycles before the poll expiry at time base %d; init ended %.0f cycles after the"
                  " REINIT answer", REINIT_LEAD_CYCLES, expiry, cycles_of(last_end - bench.reinit[1]))
    await bench.wait_for(
        lambda: len(bench.data_reads(REINIT_SENSOR, since=last_end)) >= 2, "two reads of sensor 1 after init",
        2 * ODR_CYCLES,
    )
    await bench.disable_polled()
    expectation, data_reads = await bench.finish()
    # No MAINT grant while a DATA request of another sensor is pending.
    accesses = bench.maint_accesses()
    for access in accesses:
        waiting = pending_at(data_reads, access.grant_ns, access.sensor)
        if waiting:
            bench.errors.append(
                f"sensor {access.sensor}: MAINT access at {access.start_ns:.0f} ns granted while DATA of"
                f" {[(r.sensor, round(r.request_ns)) for r in waiting]} was pending (section 9: DATA first)"
            )
    # Contests: DATA grants while sensor 1's next table access was pending.
    reinit_accesses = [a for a in accesses if a.sensor == REINIT_SENSOR and a.start_ns > bench.reinit[0]]
    previous_ends = [bench.reinit[1]] + [a.end_ns for a in reinit_accesses[:-1]]
    contests = []
    for read in data_reads:
        for access, previous_end in zip(reinit_accesses, previous_ends):
            if previous_end + MAINT_REQUEST_CYCLES * CLK_NS < read.grant_ns < access.grant_ns:
                contests.append((read, cycles_of(read.grant_ns - previous_end)))
                break
    sensors = sorted({read.sensor for read, _ in contests})
    longest = max((waited for _, waited in contests), default=0)
    dut._log.info(
        "contests: %d DATA grants while sensor 1's next access was pending, sensors %s, the access waiting up"
        " to %.0f cycles", len(contests), sensors, longest,
    )
    if not {POLLED, 2, 3} <= set(sensors) or longest < SAMPLE_READ_SLOT:
        bench.errors.append(
            f"contests with sensor 1's pending access from sensors {sensors}, longest {longest:.0f} cycles:"
            f" expected sensors 0, 2 and 3 and one behind a whole read (stimulus)"
        )
    for number, (access, previous_end) in enumerate(zip(reinit_accesses, previous_ends), start=1):
        wait = cycles_of(access.start_ns - previous_end)
        if wait > DATA_WAIT_BOUND:
            bench.errors.append(f"sensor 1: init access {number} waited {wait:.0f} cycles below saturation")
    bench.report()


# -------------------------------------------------------------------------------------------------
# pytest entry points: one simulation per cocotb test, each with its own seed name
# -------------------------------------------------------------------------------------------------


def _run(testcase):
    import simrun

    simrun.run("ivory_accel_seq", "test_top_maint_aging", "maint_aging", testcase, testcase=testcase)


def test_saturated_polling():
    _run("saturated_polling")


def test_below_saturation():
    _run("below_saturation")
