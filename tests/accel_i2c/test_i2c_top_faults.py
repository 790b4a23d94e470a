"""Top-level error tests of ivory_accel_i2c_seq (specification, sections 4.5, 4.8, 5, 6 and 8).

Each error of section 5 is injected at one sensor (the faulty one, drawn from the seed) through
its ADXL345 target model: a NACK on an init access (retries, FAILED after the fourth attempt),
a NACK on a data read (no beat, NACK counter, sticky status, IRQ, re-init, FIRST), SDA held low
when a transfer is due (bus clear, counter, IRQ), SCL stretched past STRETCH_LIMIT (BUS_STUCK)
and a short stretch (a normal beat), all six bytes 0xFF (SUSPECT), no data-ready (stale) and a
corrupted readback (retry); then a reset during a read that leaves the target driving SDA low
(the bus clear frees it before the first transfer), and a DEVICE_ADDR change with apply (init at
the new address; a wrong address NACKs). The other sensor streams at 800 Hz meanwhile; every
sensor's beats, status and counters are compared with i2c_fault_expect.py (the SPI block's
fault timeline with section 8's response errors), built from the pins only.
"""

from __future__ import annotations

import cocotb
import pytest
from cocotb.triggers import ReadOnly, Timer

import fault_expect as fe
import i2c_fault_expect as ife
import model
import pkg_structs
from i2c_fault_expect import ERR_ADDR_NACK, ERR_BUS_STUCK, ERR_DATA_NACK, ERR_NONE, STATUS_NACK
from i2c_top_bench import (
    CLK_NS,
    FILE_LIST,
    HERE,
    ODR_CYCLES,
    ODR_PERIOD_NS,
    OFF_EDGE_NS,
    WRAPPER,
    I2cTopBench,
    build_config,
    now_ns,
    top_plusargs,
    wrapper_parameters,
)
from i2c_target import HOLD_NS

# Register map: the SPI sequencer's specification, section 10, and the I2C sequencer's
# specification, section 6.
REG_APPLY = 0x010
REG_REINIT = 0x014
REG_IRQ_STATUS = 0x020
REG_IRQ_ENABLE = 0x024
REG_BUS_STATUS = 0x030
REG_BUS_CLEAR_COUNT = 0x034
REG_BUS_STUCK_COUNT = 0x038
SENS_STATUS = 0x24
SENS_FORMAT = 0x28
SENS_SAMPLES = 0x2C
SENS_DROPS = 0x30
SENS_WATCHDOG_EVENTS = 0x34
SENS_DEVICE_ADDR = 0x38
SENS_NACK_COUNT = 0x3C

IRQ_FAILED = 0
IRQ_STALE = 1
IRQ_STUCK = 2
IRQ_DROP = 3
IRQ_SUSPECT = 4
IRQ_APPLY_DONE = 5
IRQ_NACK = 6
IRQ_BUS_CLEAR = 7
IRQ_BUS_STUCK = 8
IRQ_ALL = 0x1FF
STATUS_STALE = 4
STATUS_FAILED = 6
STATUS_SUSPECT = 7
BUS_STATUS_STUCK = 0

SEQ_MASK = 0xFF
BUS_CLEAR_CLOCKS = 9  # section 4.5: up to nine clocks
SUSPECT_AXIS = 0xFFFF  # section 9 (the SPI beat): all six bytes 0xFF give -1 on every axis
# An address no target answers to, and a free one a target is moved to.
ABSENT_ADDR = 0x3B
MOVED_ADDR = 0x2A

CONFIG = build_config()


class Epoch:
    """From one release of rst_ni to the next reset (or the end of the test)."""

    def __init__(self, release_ns, first_edge_ns, label):
        self.release_ns = release_ns
        self.timebase = model.TimeBase(release_ns, CLK_NS, first_edge_ns)
        self.cut_ns = None
        self.label = label


class I2cFaultBench(I2cTopBench):
    """The top bench with the record the fault expectation needs: reset epochs, restarts,
    status and IRQ clears, BUS_STUCK decisions, and the registers checked against it."""

    def __init__(self, dut, name, **kwargs):
        super().__init__(dut, name=name, **kwargs)
        self.icfg = ife.config_from(self.config)
        self.allow_nack = True  # the tests inject NACKs and bus clears; they check them themselves
        self.epochs: list[Epoch] = []
        self.restarts = {sensor: [] for sensor in range(self.num_sensors)}
        self.status_cleared = {sensor: {} for sensor in range(self.num_sensors)}
        self.irq_cleared: dict[int, float] = {}
        self.bus_stuck_cleared = -1.0
        self.apply_done: list[float] = []
        self.irq_enable = 0
        self.stuck_ends: list[float] = []  # BUS_STUCK decisions, as the bench computes them
        # Per slot: the device addresses its target has answered to (DEVICE_ADDR moves).
        self.target_addresses = {sensor: {self.addresses[sensor]} for sensor in range(self.num_sensors)}
        # Per slot: device addresses it was given that no target answers.
        self.absent_addresses = {sensor: set() for sensor in range(self.num_sensors)}
        self.stream_phase = {}
        # Per slot: accesses that ended without reaching the wire (BUS_STUCK at the line check).
        self.synthetic = {sensor: [] for sensor in range(self.num_sensors)}

    async def start(self):
        await super().start()
        self.epochs.append(Epoch(self.reset_release_ns, self.first_edge_ns, "power-on"))

    @property
    def epoch(self) -> Epoch:
        return self.epochs[-1]

    # ---------------------------------------------------------------------------------------------
    # Record

    def transactions_err(self, sensor, epoch=None):
        epoch = epoch or self.epoch
        end = epoch.cut_ns if epoch.cut_ns is not None else float("inf")
        target = self.targets[sensor]
        found = []
        for address in sorted(self.target_addresses[sensor]):
            saved = target.address
            target.address = address
            try:
                found += ife.target_transactions_err(target, self.stuck_ends)
            finally:
                target.address = saved
        for address in sorted(self.absent_addresses[sensor]):
            found += ife.monitor_transactions(self.monitor, address)
        found += self.synthetic[sensor]
        found.sort(key=lambda t: t["start_ns"])
        return [t for t in found if epoch.release_ns <= t["start_ns"] < end]

    def data_reads_err(self, sensor, since=None):
        """This epoch's complete six-byte reads of the sensor."""
        return [t for t in self.transactions_err(sensor)
                if fe.is_data_read(t) and (since is None or t["start_ns"] > since)]

    def failed_since(self, sensor, since, err=None):
        return [t for t in self.transactions_err(sensor)
                if t["start_ns"] > since and t["err"] not in (ERR_NONE, None) and (err is None or t["err"] == err)]

    def accesses_since(self, sensor, since):
        return [t for t in self.transactions_err(sensor) if t["start_ns"] > since]

    def int_changes(self):
        return self.int_lines.changes

    def timeline(self, sensor, epoch=None, end_ns=None):
        epoch = epoch or self.epoch
        end = epoch.cut_ns if epoch.cut_ns is not None else (end_ns if end_ns is not None else now_ns())
        record = fe.slice_record(
            epoch.timebase, epoch.release_ns, end, epoch.cut_ns is not None, self.int_changes(),
            {s: self.transactions_err(s, epoch) for s in range(self.num_sensors)})
        restarts = [r for r in self.restarts[sensor] if epoch.release_ns <= r.earliest_ns <= end]
        timeline = ife.I2cSensorTimeline(sensor, self.icfg, epoch.timebase, restarts=restarts)
        return timeline.run(record.int_changes[sensor], record.transactions[sensor], end, epoch.cut_ns)

    def timelines(self, epoch=None):
        return {sensor: self.timeline(sensor, epoch) for sensor in range(self.num_sensors)}

    def received_in(self, epoch):
        end = epoch.cut_ns if epoch.cut_ns is not None else float("inf")
        return [beat for beat in self.scoreboard.received if epoch.release_ns < beat.time_ns <= end]

    def compare_epoch(self, epoch=None, label=""):
        """Every sensor's beats of one epoch against its timeline; returns (mismatches, timelines)."""
        epoch = epoch or self.epoch
        received = {}
        for beat in self.received_in(epoch):
            received.setdefault(beat.fields["sensor"], []).append(beat.fields)
        timelines = self.timelines(epoch)
        beats = {}
        errors = []
        for sensor, timeline in timelines.items():
            errors += timeline.errors
            errors += fe.resolve_poll_stamps(timeline, received.get(sensor, []))
            beats[sensor] = fe.trim_optional(timeline.beats, len(received.get(sensor, [])))
            errors += self.cross_check(sensor, timeline, epoch)
        in_push_order = sorted((b for sensor_beats in beats.values() for b in sensor_beats),
                               key=lambda b: b.read_end_ns)
        model.apply_fifo(in_push_order, model.ReadyWave([], 1, epoch.timebase), self.cfg)
        expectation = model.Expectation(beats=beats, errors=errors, runs={}, reads={})
        scoreboard = model.Scoreboard(self.num_sensors)
        scoreboard.received = self.received_in(epoch)
        mismatches = [label + text for text in scoreboard.compare(expectation)]
        kept = sum(len(expectation.kept(sensor)) for sensor in beats)
        self.dut._log.info("%s: %d beats compared with the expectation, %d mismatches", label or epoch.label,
                           kept, len(mismatches))
        if kept == 0:
            mismatches.append(f"{label}no beat compared in epoch {epoch.label}")
        return mismatches, timelines

    def cross_check(self, sensor, timeline, epoch):
        """A sensor that met no error in this epoch: the timeline's beats must equal the
        streaming model's (model.py, as the top bench uses it); a difference is a defect of
        the test bench, not of the design."""
        if epoch.cut_ns is not None or any(name in ("nack", "bus_stuck", "mismatch", "failed", "stale", "stuck")
                                           for name, _ in timeline.events):
            return []
        if timeline.restarts or any(t["err"] != ERR_NONE for t in self.transactions_err(sensor, epoch)):
            return []
        end = now_ns()
        runs = model.int_high_runs(sensor, fe.slice_record(
            epoch.timebase, epoch.release_ns, end, False, self.int_changes(), {}).int_changes[sensor],
            epoch.timebase, self.cfg, end)
        transactions = [t for t in self.transactions_err(sensor, epoch)]
        init_part, reads, split_errors = model.split_transactions(sensor, transactions, self.table)
        model_beats, model_errors = model.sensor_expected_beats(sensor, runs, init_part, reads, self.cfg, self.table)
        errors = split_errors + model_errors
        if not fe.same_fields(model_beats, timeline.beats):
            errors.append(f"sensor {sensor}: i2c_fault_expect.py gives {len(timeline.beats)} beats, model.py"
                          f" {len(model_beats)}, not the same fields (a defect of the test bench)")
        return errors

    def monitor_problems(self):
        try:
            self.monitor.check()
        except AssertionError as error:
            return [str(error)]
        return []

    def finish_faults(self, label="end"):
        """Bus monitor and every epoch's stream; returns (problems, timelines of the last epoch)."""
        problems = self.monitor_problems()
        timelines = None
        for epoch in self.epochs:
            mismatches, timelines = self.compare_epoch(epoch, f"{label}, {epoch.label}: ")
            problems += mismatches
        return problems, timelines

    # ---------------------------------------------------------------------------------------------
    # Registers

    async def enable_irqs(self):
        await self.write_reg(REG_IRQ_ENABLE, IRQ_ALL)
        self.irq_enable = IRQ_ALL

    async def clear_status(self, sensor, bit):
        self.status_cleared[sensor][bit] = await self.write_reg(self.sensor_reg(sensor, SENS_STATUS), 1 << bit)

    async def clear_irq(self, bits):
        when = await self.write_reg(REG_IRQ_STATUS, bits)
        for bit in range(9):
            if bits >> bit & 1:
                self.irq_cleared[bit] = when

    async def reinit(self, sensor):
        earliest = now_ns()
        latest = await self.write_reg(REG_REINIT, 1 << sensor)
        self.restarts[sensor].append(fe.Restart(earliest, latest + 2 * CLK_NS, kind="reinit"))
        return latest

    async def apply_restart(self, sensors, limit_cycles=4 * ODR_CYCLES):
        """APPLY after a shadow write that restarts `sensors` (a DEVICE_ADDR write)."""
        earliest = now_ns()
        await self.write_reg(REG_APPLY, 1)
        while await self.read_reg(REG_APPLY) & 1:
            if now_ns() - earliest > limit_cycles * CLK_NS:
                raise AssertionError(f"APPLY still pending after {limit_cycles} cycles")
            await self.cycles(20)
        latest = now_ns()
        self.apply_done.append(latest)
        for sensor in sensors:
            self.restarts[sensor].append(fe.Restart(earliest, latest, table=None, kind="apply"))
        return latest

    def expected_irq(self, timelines, time_ns, bus_clears, bus_stucks):
        word = 0
        kinds = ((IRQ_FAILED, "failed"), (IRQ_STALE, "stale"), (IRQ_STUCK, "stuck"), (IRQ_NACK, "nack"))
        for bit, kind in kinds:
            cleared = self.irq_cleared.get(bit, -1.0)
            if any(name == kind and cleared < when <= time_ns for tl in timelines.values() for name, when in tl.events):
                word |= 1 << bit
        cleared = self.irq_cleared.get(IRQ_SUSPECT, -1.0)
        suspect = 1 << pkg_structs.FLAG_SUSPECT
        if any(beat.fields["flags"] & suspect and cleared < beat.read_end_ns <= time_ns
               for tl in timelines.values() for beat in tl.beats):
            word |= 1 << IRQ_SUSPECT
        cleared = self.irq_cleared.get(IRQ_APPLY_DONE, -1.0)
        if any(max(cleared, self.epoch.release_ns) < when <= time_ns + 2 * CLK_NS for when in self.apply_done):
            word |= 1 << IRQ_APPLY_DONE
        if any(self.irq_cleared.get(IRQ_BUS_CLEAR, -1.0) < when <= time_ns for when in bus_clears):
            word |= 1 << IRQ_BUS_CLEAR
        if any(self.irq_cleared.get(IRQ_BUS_STUCK, -1.0) < when <= time_ns for when in bus_stucks):
            word |= 1 << IRQ_BUS_STUCK
        return word

    def bus_clear_times(self, epoch=None):
        """Bus clears of this epoch as the monitor saw them (their first SCL fall)."""
        epoch = epoch or self.epoch
        end = epoch.cut_ns if epoch.cut_ns is not None else float("inf")
        return [clear["start_ps"] / 1000 for clear in self.monitor.bus_clears
                if epoch.release_ns <= clear["start_ps"] / 1000 < end]

    def bus_stuck_times(self, timelines):
        return sorted(when for tl in timelines.values() for name, when in tl.events if name == "bus_stuck")

    async def check_registers(self, label, bus_stucks_extra=0):
        """Every sensor's STATUS, FORMAT, SAMPLES, DROPS, WATCHDOG_EVENTS and NACK_COUNT, the bus
        registers, IRQ_STATUS and irq_o against the expectation at the time of each read."""
        reads = []
        for sensor in range(self.num_sensors):
            for name, offset in (("STATUS", SENS_STATUS), ("FORMAT", SENS_FORMAT), ("SAMPLES", SENS_SAMPLES),
                                 ("DROPS", SENS_DROPS), ("WATCHDOG_EVENTS", SENS_WATCHDOG_EVENTS),
                                 ("NACK_COUNT", SENS_NACK_COUNT)):
                start = now_ns()
                value = await self.read_reg(self.sensor_reg(sensor, offset))
                reads.append((sensor, name, start, now_ns(), value))
        global_reads = {}
        for name, addr in (("BUS_CLEAR_COUNT", REG_BUS_CLEAR_COUNT), ("BUS_STUCK_COUNT", REG_BUS_STUCK_COUNT),
                           ("BUS_STATUS", REG_BUS_STATUS), ("IRQ_STATUS", REG_IRQ_STATUS)):
            start = now_ns()
            global_reads[name] = (start, await self.read_reg(addr), now_ns())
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
                wanted = set()
                for t in times:
                    try:
                        wanted.add(timeline.status_word(t, self.status_cleared[sensor], margin_cycles=0))
                    except model.ModelAmbiguity:
                        continue
                if value not in wanted:
                    texts = ", ".join(ife.status_text(word) for word in sorted(wanted))
                    errors.append(f"{label}: sensor {sensor} STATUS {ife.status_text(value)}, expected {texts}")
            elif name == "FORMAT":
                wanted = {timeline.format_at(t) for t in times}
                if value not in wanted:
                    errors.append(f"{label}: sensor {sensor} FORMAT 0x{value:02X}, expected {sorted(wanted)}")
            elif name == "SAMPLES":
                low = sum(1 for grant in timeline.grants if grant <= start_ns - margin)
                high = sum(1 for grant in timeline.grants if grant <= end_ns + margin)
                # A read granted but not yet ended (waiting for t_BUF or a bus clear, or on the
                # bus) is counted by the design and not yet by the record: the sensor's INT is
                # high from its data-ready until the read ends.
                if self.targets[sensor].int_level or self.targets[sensor].current is not None:
                    high += 1
                if not low <= value <= high:
                    errors.append(f"{label}: sensor {sensor} SAMPLES {value}, DATA reads granted {low}..{high}")
            elif name == "DROPS":
                if value != 0:
                    errors.append(f"{label}: sensor {sensor} DROPS {value} with tready high")
            elif name == "WATCHDOG_EVENTS":
                wanted = {timeline.count("stale", t) for t in times}
                if value not in wanted:
                    errors.append(f"{label}: sensor {sensor} WATCHDOG_EVENTS {value}, expected {sorted(wanted)}")
            elif name == "NACK_COUNT":
                wanted = {timeline.count("nack", t) for t in times}
                if value not in wanted:
                    errors.append(f"{label}: sensor {sensor} NACK_COUNT {value}, expected {sorted(wanted)}")
        clears = self.bus_clear_times()
        stucks = self.bus_stuck_times(timelines)
        start, value, end = global_reads["BUS_CLEAR_COUNT"]
        wanted = {sum(1 for t in clears if t <= when) for when in (start - margin, end + margin)}
        if value not in wanted:
            errors.append(f"{label}: BUS_CLEAR_COUNT {value}, the bus monitor saw {sorted(wanted)} bus clears")
        start, value, end = global_reads["BUS_STUCK_COUNT"]
        wanted = {sum(1 for t in stucks if t <= when) + bus_stucks_extra for when in (start - margin, end + margin)}
        if value not in wanted:
            errors.append(f"{label}: BUS_STUCK_COUNT {value}, expected {sorted(wanted)}")
        start, value, end = global_reads["BUS_STATUS"]
        wanted_stuck = {int(any(self.bus_stuck_cleared < t <= when for t in stucks) or bus_stucks_extra > 0)
                        for when in (start - margin, end + margin)}
        if value & 1 not in wanted_stuck:
            errors.append(f"{label}: BUS_STATUS.BUS_STUCK {value & 1}, expected {sorted(wanted_stuck)}")
        if value & ~0x301:
            errors.append(f"{label}: BUS_STATUS 0x{value:08X} has bits outside [0], [8], [9]")
        start, irq_status, end = global_reads["IRQ_STATUS"]
        wanted_irq = {self.expected_irq(timelines, t, clears, stucks) for t in (start - margin, start, end, end + margin)}
        if bus_stucks_extra:
            wanted_irq = {word | 1 << IRQ_BUS_STUCK for word in wanted_irq}
        if irq_status not in wanted_irq:
            errors.append(f"{label}: IRQ_STATUS 0x{irq_status:03X}, expected {[hex(w) for w in sorted(wanted_irq)]}")
        want_pin = int(bool(irq_status & self.irq_enable))
        if irq_pin != want_pin:
            errors.append(f"{label}: irq_o {irq_pin} with IRQ_STATUS 0x{irq_status:03X} and IRQ_ENABLE"
                          f" 0x{self.irq_enable:03X}")
        for text in errors:
            self.dut._log.error(text)
        self.dut._log.info("%s: registers read, %d difference(s)", label, len(errors))
        return errors

    async def read_status(self, sensor):
        return await self.read_reg(self.sensor_reg(sensor, SENS_STATUS))

    # ---------------------------------------------------------------------------------------------
    # Waiting

    async def wait_data_read(self, sensor, since, count=1, limit_cycles=4 * ODR_CYCLES):
        await self.wait_for(lambda: len(self.data_reads_err(sensor, since)) >= count,
                            f"{count} DATA read(s) of sensor {sensor}", limit_cycles, step=50)
        return self.data_reads_err(sensor, since)[count - 1]

    async def wait_init_again(self, sensor, since, limit_cycles=6 * ODR_CYCLES):
        """Wait for a whole init table of this sensor that starts after `since`."""
        def done():
            accesses = [t for t in self.accesses_since(sensor, since) if t["err"] == ERR_NONE]
            return len(accesses) >= ife_init_accesses() and all(t["mb"] == 0 for t in accesses[:ife_init_accesses()])
        try:
            await self.wait_for(done, f"sensor {sensor}: a whole init table", limit_cycles, step=50)
        except AssertionError as error:
            raise AssertionError(f"{error}\n{self.bus_story(since)}") from None

    def bus_story(self, since):
        """What happened on the bus since `since` (for a failure message)."""
        lines = []
        for sensor in range(self.num_sensors):
            for t in self.transactions_err(sensor):
                if t["start_ns"] > since:
                    lines.append(f"  sensor {sensor}: {ife.describe(t)}")
        for transfer in self.monitor.transfers:
            if transfer["start_ps"] / 1000 > since:
                segs = [(seg["address"], seg["read"], seg["address_ack"], len(seg["bytes"])) for seg in
                        transfer["segments"]]
                lines.append(f"  monitor {transfer['start_ps'] / 1000:.0f} ns: {segs} stopped {transfer['stopped']}"
                             f" aborted {transfer['aborted']}")
        for clear in self.monitor.bus_clears:
            if clear["start_ps"] / 1000 > since:
                lines.append(f"  bus clear at {clear['start_ps'] / 1000:.0f} ns: {clear['clocks']} clocks,"
                             f" STOP {clear['stopped']}")
        lines.append(f"  lines now {self.bus.levels()}, targets pulling SDA"
                     f" {[t.driving_sda_low() for t in self.targets]}")
        return "\n".join(lines[:80])

    async def wait_init_epoch(self, limit_cycles=6 * ODR_CYCLES):
        """Every sensor through one whole init table in this epoch."""
        since = self.epoch.release_ns
        for sensor in range(self.num_sensors):
            await self.wait_init_again(sensor, since, limit_cycles)

    async def quiet_moment(self, margin_cycles, sensors=None, limit_cycles=4 * ODR_CYCLES):
        """Wait until the bus is idle and no listed sensor's data-ready (default: every one's)
        is pending or due within margin_cycles."""
        sensors = range(self.num_sensors) if sensors is None else sensors

        def calm():
            if not self.bus_idle() or now_ns() - self.last_transfer_end_ns() < 200 * CLK_NS:
                return False
            if any(self.targets[s].int_level for s in sensors):
                return False
            return all(self.next_rise_ns(s) - now_ns() > margin_cycles * CLK_NS for s in sensors)
        await self.wait_for(calm, "a quiet bus with no data-ready due", limit_cycles, step=10)

    def next_rise_ns(self, sensor):
        phase = self.stream_phase.get(sensor)
        if phase is None:
            return float("inf")
        start, period = phase
        if now_ns() <= start:
            return start
        periods = int((now_ns() - start) // period) + 1
        return start + periods * period

    def start_stream_recorded(self, sensors, period_ns=ODR_PERIOD_NS):
        """start_stream with each sensor's phase kept (quiet_moment needs the next rise)."""
        phases = [self.rng.randrange(period_ns // CLK_NS) * CLK_NS + OFF_EDGE_NS for _ in sensors]
        self.start_stream(sensors, period_ns=period_ns, phases_ns=phases)
        for sensor, phase in zip(sensors, phases):
            self.stream_phase[sensor] = (now_ns() + phase, period_ns)

    def stop_stream_recorded(self, sensors=None):
        sensors = range(self.num_sensors) if sensors is None else sensors
        self.stop_stream(sensors)
        for sensor in sensors:
            self.stream_phase.pop(sensor, None)

    # ---------------------------------------------------------------------------------------------
    # Reset in operation

    async def reset_now(self, errors, label):
        """rst_ni low at once; in that time step both open-drain enables must be low (section
        4.8). Every target's open record is marked cut by the reset."""
        dut = self.dut
        dut.rst_ni.value = 0
        asserted = now_ns()
        self.monitor.reset_asserted()
        for target in self.targets:
            if target.current is not None:
                target.current["cut"] = True
                target.current["cut_ns"] = asserted
            target.close_record()
        await ReadOnly()
        scl_oe = dut.i2c_scl_oe_o.value
        sda_oe = dut.i2c_sda_oe_o.value
        if not (scl_oe.is_resolvable and sda_oe.is_resolvable and int(scl_oe) == 0 and int(sda_oe) == 0):
            errors.append(f"{label}: in the reset's time step i2c_scl_oe_o={scl_oe} i2c_sda_oe_o={sda_oe},"
                          " section 4.8 releases both at once")
        self.epoch.cut_ns = asserted
        return asserted

    async def release(self, label, hold_cycles):
        await self.cycles(hold_cycles)
        await self.off_edge()
        self.dut.rst_ni.value = 1
        self.epochs.append(Epoch(now_ns(), self.first_edge_ns, label))
        self.irq_enable = 0
        self.status_cleared = {sensor: {} for sensor in range(self.num_sensors)}
        self.irq_cleared = {}
        self.bus_stuck_cleared = -1.0


def ife_init_accesses():
    return 2 * len(ife.I2C_INIT_TABLE)


# -------------------------------------------------------------------------------------------------
# Shared checks
# -------------------------------------------------------------------------------------------------


def received_fields(bench, sensor, since_ns=0.0):
    return [beat.fields for beat in bench.scoreboard.received
            if beat.fields["sensor"] == sensor and beat.time_ns > since_ns]


def flag(fields, bit):
    return fields["flags"] >> bit & 1


def streaming_state(status):
    """STATUS.STATE RUN or POLL. A read that ends just as the target's next sample comes (the
    part holds it until the STOP, then raises INT) leaves INT high through the stuck window:
    the sample is read again in RUN, and a second such window in a row gives POLL
    (the SPI sequencer's specification, section 6). check_registers compares the exact state
    with the expectation; these checks only ask that the sensor streams."""
    return status & 0x7 in (pkg_structs.STATE_RUN, pkg_structs.STATE_POLL)


def check_first(bench, sensor, first_indices, since_ns=None):
    """FIRST exactly on the listed beats of this epoch."""
    since = bench.epoch.release_ns if since_ns is None else since_ns
    beats = received_fields(bench, sensor, since)
    firsts = [index for index, fields in enumerate(beats) if flag(fields, pkg_structs.FLAG_FIRST)]
    if firsts != list(first_indices):
        return [f"sensor {sensor}: FIRST on beats {firsts}, expected on {list(first_indices)}"]
    return []


def check_seq_gapless(bench, sensor, skipped_after=()):
    """Sequence numbers count every granted read: consecutive, except one step of two after each
    listed beat index (a read granted that gave no beat)."""
    beats = received_fields(bench, sensor, bench.epoch.release_ns)
    want = []
    seq = 0
    for index in range(len(beats)):
        want.append(seq & SEQ_MASK)
        seq += 2 if index in skipped_after else 1
    seqs = [fields["seq"] for fields in beats]
    if seqs != want:
        return [f"sensor {sensor}: sequence numbers {seqs}, expected {want}"]
    return []


def report(dut, errors):
    for text in errors:
        dut._log.error(text)
    assert not errors, f"{len(errors)} problem(s):\n  " + "\n  ".join(errors[:60])


async def started(dut, name, before_release=None, **kwargs):
    bench = I2cFaultBench(dut, name, **kwargs)
    if before_release is not None:
        bench.before_release = lambda: before_release(bench)
    await bench.start()
    await bench.enable_irqs()
    return bench


def faulty_of(bench):
    """The faulty slot: the build's +faulty_sensor (each test runs once per slot)."""
    if "faulty_sensor" not in cocotb.plusargs:
        raise RuntimeError("plusarg +faulty_sensor missing")
    faulty = int(cocotb.plusargs["faulty_sensor"])
    bench.dut._log.info("faulty sensor %d (target 0x%02X)", faulty, bench.addresses[faulty])
    return faulty


async def streaming(bench, reads_each=2):
    """Both sensors through init and streaming, `reads_each` reads of each done."""
    await bench.wait_init()
    bench.start_stream_recorded(range(bench.num_sensors))
    for sensor in range(bench.num_sensors):
        await bench.wait_data_read(sensor, bench.epoch.release_ns, reads_each)


def watchdog(cycles):
    """A cocotb test that fails once `cycles` clock cycles have passed (the cycle watchdog)."""
    return cocotb.test(timeout_time=cycles * CLK_NS, timeout_unit="ns")


# -------------------------------------------------------------------------------------------------
# 1. NACK on init accesses
# -------------------------------------------------------------------------------------------------


@watchdog(2_500_000)
async def nack_init_failed(dut):
    """The faulty target does not acknowledge its address from power-on: every init attempt
    ends at its first write, four attempts give FAILED with NACK_COUNT 4, sticky NACK and
    FAILED, IRQ NACK and FAILED. The other sensor inits and streams. The fault removed and
    REINIT written: init at once, streaming with FIRST on the first beat."""
    holder = {}

    def before(bench):
        holder["faulty"] = faulty_of(bench)
        bench.targets[holder["faulty"]].nack_address = True

    bench = await started(dut, "nack_init_failed", before_release=before)
    faulty = holder["faulty"]
    healthy = [s for s in range(bench.num_sensors) if s != faulty]
    target = bench.targets[faulty]
    await bench.wait_init(healthy)
    bench.start_stream_recorded(healthy)
    await bench.wait_for(lambda: len(bench.failed_since(faulty, 0.0)) >= fe.INIT_ATTEMPTS,
                         "four NACKed init attempts", 4 * ODR_CYCLES, step=100)
    await bench.cycles(3 * ODR_CYCLES // 2)
    errors = []
    nacked = bench.failed_since(faulty, 0.0)
    if len(nacked) != fe.INIT_ATTEMPTS or any(t["err"] != ERR_ADDR_NACK for t in nacked):
        errors.append(f"sensor {faulty}: NACKed accesses {[ife.describe(t) for t in nacked]}, expected"
                      f" {fe.INIT_ATTEMPTS} address NACKs and nothing after FAILED")
    status = await bench.read_status(faulty)
    want = pkg_structs.STATE_FAILED | 1 << STATUS_FAILED | fe.INIT_ATTEMPTS << 8 | 1 << STATUS_NACK
    if status != want:
        errors.append(f"sensor {faulty}: STATUS {ife.status_text(status)}, expected {ife.status_text(want)}")
    nacks = await bench.read_reg(bench.sensor_reg(faulty, SENS_NACK_COUNT))
    if nacks != fe.INIT_ATTEMPTS:
        errors.append(f"sensor {faulty}: NACK_COUNT {nacks}, expected {fe.INIT_ATTEMPTS}")
    errors += await bench.check_registers("FAILED by NACKs")
    # Fault gone, REINIT: init and streaming.
    target.nack_address = False
    restart = await bench.reinit(faulty)
    await bench.wait_init_again(faulty, restart)
    bench.start_stream_recorded([faulty])
    await bench.wait_data_read(faulty, restart, 3)
    bench.stop_stream_recorded()
    await bench.wait_bus_quiet()
    problems, timelines = bench.finish_faults()
    errors += problems
    if timelines[faulty].count("failed") != 1 or timelines[faulty].count("nack") != fe.INIT_ATTEMPTS:
        errors.append(f"sensor {faulty}: expectation events {timelines[faulty].events}")
    errors += check_first(bench, faulty, [0])
    for sensor in range(bench.num_sensors):
        errors += check_seq_gapless(bench, sensor)
    errors += await bench.check_registers("after REINIT")
    report(dut, errors)


@watchdog(2_500_000)
async def nack_init_retries(dut):
    """Three init attempts fail by NACKs of each kind, the fourth passes: attempt 1 at entry 0's
    register byte (data NACK), attempt 2 at entry 1's data byte (data NACK), attempt 3 at the
    read address of entry 2's readback (address NACK, mid-table). ATTEMPTS 3, NACK_COUNT 3, no
    FAILED (that takes a fourth failure); the sensor streams with FIRST on its first beat and
    FORMAT 0x0F."""
    holder = {}

    def before(bench):
        faulty = holder["faulty"] = faulty_of(bench)
        bench.targets[faulty].nack_byte = 0

    bench = await started(dut, "nack_init_retries", before_release=before)
    faulty = holder["faulty"]
    target = bench.targets[faulty]

    def successes_since(time_ns):
        return len([t for t in bench.accesses_since(faulty, time_ns) if t["err"] == ERR_NONE])

    async def fail_once(since, what):
        await bench.wait_for(lambda: len(bench.failed_since(faulty, since)) >= 1, what, 2 * ODR_CYCLES, step=5)
        target.nack_byte = None
        target.nack_read_address = False
        return bench.failed_since(faulty, since)[0]["end_ns"]

    async def steer():
        first = await fail_once(0.0, "the register byte NACK")
        # Attempt 2: entry 0 passes (write and readback), entry 1's data byte is not acknowledged.
        await bench.wait_for(lambda: successes_since(first) >= 2, "entry 0 of attempt 2", 2 * ODR_CYCLES, step=5)
        target.nack_byte = 1
        second = await fail_once(first, "the data byte NACK")
        # Attempt 3: entries 0 and 1 and the write of entry 2 pass, its readback is not.
        await bench.wait_for(lambda: successes_since(second) >= 5, "entries 0, 1 and the write of entry 2",
                             2 * ODR_CYCLES, step=5)
        target.nack_read_address = True
        await fail_once(second, "the readback address NACK")

    await steer()
    await bench.wait_init()
    errors = []
    await bench.wait_for(lambda: all(bench.timeline(s).state == pkg_structs.STATE_RUN
                                     for s in range(bench.num_sensors)), "both sensors in RUN", 2 * ODR_CYCLES,
                         step=200)
    bench.start_stream_recorded(range(bench.num_sensors))
    for sensor in range(bench.num_sensors):
        await bench.wait_data_read(sensor, 0.0, 3)
    errors += await bench.check_registers("after the retries")
    status = await bench.read_status(faulty)
    if not streaming_state(status) or status >> 8 & 0x7 != 3 or not status >> STATUS_NACK & 1:
        errors.append(f"sensor {faulty}: STATUS {ife.status_text(status)}, expected streaming, ATTEMPTS 3, NACK")
    if await bench.read_reg(bench.sensor_reg(faulty, SENS_FORMAT)) != ife.I2C_INIT_TABLE[0].data:
        errors.append(f"sensor {faulty}: FORMAT is not 0x0F after the retries")
    kinds = [t["err"] for t in bench.failed_since(faulty, 0.0)]
    if kinds != [ERR_DATA_NACK, ERR_DATA_NACK, ERR_ADDR_NACK]:
        errors.append(f"sensor {faulty}: failed accesses {kinds}, the bench injected two data NACKs and an"
                      " address NACK")
    bench.stop_stream_recorded()
    await bench.wait_bus_quiet()
    problems, timelines = bench.finish_faults()
    errors += problems
    if timelines[faulty].count("nack") != 3 or timelines[faulty].count("failed"):
        errors.append(f"sensor {faulty}: expectation events {timelines[faulty].events}")
    for sensor in range(bench.num_sensors):
        errors += check_first(bench, sensor, [0])
        errors += check_seq_gapless(bench, sensor)
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 2. NACK on a data read
# -------------------------------------------------------------------------------------------------


@watchdog(4_000_000)
async def nack_data_read(dut):
    """Two data reads of the faulty sensor not acknowledged: the first at its read address
    (address NACK), the second at its register byte (data NACK). Each gives no beat, counts in
    NACK_COUNT, sets the sticky NACK and IRQ NACK; the sensor re-runs init at once and its next
    beat carries FIRST with the sequence number one further (the granted read counted). The
    other sensor's beats stay equal to the expectation."""
    bench = await started(dut, "nack_data_read")
    faulty = faulty_of(bench)
    target = bench.targets[faulty]
    await streaming(bench)
    errors = []
    firsts = [0]
    skipped = set()
    for kind, label in ((ERR_ADDR_NACK, "read address"), (ERR_DATA_NACK, "register byte")):
        await bench.wait_for(lambda: bench.bus_idle() and not target.int_level, "the sensor's data read done",
                             2 * ODR_CYCLES, step=5)
        mark = now_ns()
        if kind == ERR_ADDR_NACK:
            target.nack_read_address = True
        else:
            target.nack_byte = 0
        await bench.wait_for(lambda: bench.failed_since(faulty, mark), f"the data read NACKed at its {label}",
                             2 * ODR_CYCLES, step=5)
        target.nack_read_address = False
        target.nack_byte = None
        failed = bench.failed_since(faulty, mark)[0]
        if failed["err"] != kind or failed["rw"] not in (None, 1):
            errors.append(f"sensor {faulty}: the NACK at the {label} gave {ife.describe(failed)}")
        beats_before = len(received_fields(bench, faulty))
        firsts.append(beats_before)
        skipped.add(beats_before - 1)
        await bench.wait_init_again(faulty, failed["end_ns"])
        errors += await bench.check_registers(f"re-init after the NACK at the {label}")
        await bench.wait_data_read(faulty, failed["end_ns"], 3)
    bench.stop_stream_recorded()
    await bench.wait_bus_quiet()
    problems, timelines = bench.finish_faults()
    errors += problems
    timeline = timelines[faulty]
    if len(timeline.failed_reads) != 2 or timeline.count("nack") != 2:
        errors.append(f"sensor {faulty}: expectation events {timeline.events}")
    errors += check_first(bench, faulty, firsts)
    errors += check_seq_gapless(bench, faulty, skipped_after=skipped)
    for sensor in range(bench.num_sensors):
        if sensor != faulty:
            errors += check_first(bench, sensor, [0])
            errors += check_seq_gapless(bench, sensor)
    if await bench.read_reg(bench.sensor_reg(faulty, SENS_NACK_COUNT)) != 2:
        errors.append(f"sensor {faulty}: NACK_COUNT is not 2 after two NACKed reads")
    status = await bench.read_status(faulty)
    if not status >> STATUS_NACK & 1 or not streaming_state(status):
        errors.append(f"sensor {faulty}: STATUS {ife.status_text(status)}, expected streaming with NACK")
    await bench.clear_status(faulty, STATUS_NACK)
    await bench.clear_irq(1 << IRQ_NACK)
    errors += await bench.check_registers("NACK cleared")
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 3. SDA held low: bus clear
# -------------------------------------------------------------------------------------------------


@watchdog(4_000_000)
async def sda_held_low_bus_clear(dut):
    """Between transfers the faulty target pulls SDA low and lets go after k of the nine
    clearing clocks (k = 1..9 over the rounds, in a seeded order): the next transfer starts with a bus clear of
    k clocks and a STOP, BUS_CLEAR_COUNT counts each, IRQ BUS_CLEAR; no access fails and both
    streams stay equal to the expectation."""
    bench = await started(dut, "sda_held_low_bus_clear")
    faulty = faulty_of(bench)
    target = bench.targets[faulty]
    await streaming(bench, reads_each=1)
    errors = []
    rounds = list(range(1, BUS_CLEAR_CLOCKS + 1))
    bench.rng.shuffle(rounds)
    timing = bench.timing
    for falls in rounds:
        clears = len(bench.monitor.bus_clears)
        await bench.quiet_moment(margin_cycles=12 * timing.period + 2 * timing.low)
        target.hold_sda_for_falls(falls)
        await bench.wait_for(lambda: len(bench.monitor.bus_clears) > clears and
                             bench.monitor.bus_clears[clears]["end_ps"] is not None,
                             f"a bus clear for SDA held {falls} falls", 3 * ODR_CYCLES, step=20)
        clear = bench.monitor.bus_clears[clears]
        if (clear["clocks"], clear["stopped"]) != (falls, True):
            errors.append(f"SDA held for {falls} falls: bus clear of {clear['clocks']} clocks, STOP"
                          f" {clear['stopped']}; section 4.5 gives {falls} clocks and a STOP")
        await bench.cycles(100)
    await bench.cycles(ODR_CYCLES)
    errors += await bench.check_registers("after the bus clears")
    count = await bench.read_reg(REG_BUS_CLEAR_COUNT)
    if count != len(rounds):
        errors.append(f"BUS_CLEAR_COUNT {count}, {len(rounds)} bus clears injected")
    bench.stop_stream_recorded()
    await bench.wait_bus_quiet()
    problems, timelines = bench.finish_faults()
    errors += problems
    for sensor, timeline in timelines.items():
        if timeline.count("nack") or timeline.count("bus_stuck"):
            errors.append(f"sensor {sensor}: failed accesses around the bus clears: {timeline.events}")
        errors += check_first(bench, sensor, [0])
        errors += check_seq_gapless(bench, sensor)
    await bench.clear_irq(1 << IRQ_BUS_CLEAR)
    errors += await bench.check_registers("IRQ BUS_CLEAR cleared")
    report(dut, errors)


@watchdog(3_000_000)
async def sda_stuck_bus_stuck(dut):
    """The faulty target holds SDA low and does not let go: the next access (of the sensor whose
    data-ready comes first) runs a bus clear of nine clocks, SDA still low after it, no STOP:
    BUS_STUCK with no transfer. BUS_CLEAR_COUNT and BUS_STUCK_COUNT 1, sticky BUS_STUCK, IRQ
    BUS_CLEAR and BUS_STUCK; that sensor gets no beat for its data-ready and inits again, FIRST
    on its next beat. SDA let go after the decision: every later access completes."""
    bench = await started(dut, "sda_stuck_bus_stuck")
    faulty = faulty_of(bench)
    target = bench.targets[faulty]
    bench.monitor.allow_abandon = True
    await streaming(bench)
    timing = bench.timing
    await bench.quiet_moment(margin_cycles=20 * timing.period)
    victim = min(range(bench.num_sensors), key=bench.next_rise_ns)
    dut._log.info("sensor %d's data-ready comes first", victim)
    beats_before = len(received_fields(bench, victim))
    clears = len(bench.monitor.bus_clears)
    target.set_sda_stuck(True)
    await bench.wait_for(lambda: len(bench.monitor.bus_clears) > clears
                         and bench.monitor.bus_clears[clears]["rises"] >= 9, "nine clearing clocks",
                         2 * ODR_CYCLES, step=10)
    # The ninth clock's high phase, then the engine releases both lines and answers BUS_STUCK.
    await bench.cycles(2 * timing.period)
    clear = bench.monitor.bus_clears[clears]
    end_ns = now_ns()
    target.set_sda_stuck(False)
    # The access that got BUS_STUCK never reached the wire: recorded for the victim from the
    # bus clear (it was granted before the line check that found SDA low).
    start_ns = clear["start_ps"] / 1000 - 10 * CLK_NS
    bench.synthetic[victim].append(dict(rw=None, mb=0, addr=None, data=[], start_ns=start_ns, end_ns=end_ns,
                                        complete=False, err=ERR_BUS_STUCK, cut=False, bits=None))
    bench.stuck_ends.append(end_ns)
    for each in bench.targets:
        each.close_record()
    errors = []
    await bench.wait_init_again(victim, end_ns)
    await bench.wait_data_read(victim, end_ns, 2)
    finished = bench.monitor.bus_clears[clears]
    if finished["stopped"] or finished["clocks"] != 9:
        errors.append(f"bus clear with SDA stuck: {finished['clocks']} clocks, STOP {finished['stopped']};"
                      " section 4.5 gives nine clocks and no STOP")
    if len(bench.monitor.bus_clears) != clears + 1:
        errors.append(f"{len(bench.monitor.bus_clears) - clears} bus clears, one expected")
    errors += await bench.check_registers("after the stuck SDA")
    bench.stop_stream_recorded()
    await bench.wait_bus_quiet()
    problems, timelines = bench.finish_faults()
    errors += problems
    if timelines[victim].count("bus_stuck") != 1:
        errors.append(f"sensor {victim}: expectation events {timelines[victim].events}")
    errors += check_first(bench, victim, [0, beats_before])
    errors += check_seq_gapless(bench, victim, skipped_after={beats_before - 1})
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 4. SCL stretching
# -------------------------------------------------------------------------------------------------


@watchdog(3_000_000)
async def scl_stretch_past_limit(dut):
    """The faulty target holds SCL low in the register byte of one of its data reads and does
    not let go: STRETCH_LIMIT cycles after the master's release the engine answers BUS_STUCK;
    BUS_STUCK_COUNT 1, sticky BUS_STATUS.BUS_STUCK, IRQ BUS_STUCK, no beat for that read, the
    sensor inits again and its next beat carries FIRST. SCL let go after the decision: the
    other sensor's waiting read and every later one equal the expectation."""
    bench = await started(dut, "scl_stretch_past_limit")
    faulty = faulty_of(bench)
    target = bench.targets[faulty]
    bench.monitor.allow_abandon = True
    await streaming(bench)
    timing = bench.timing
    mark = now_ns()
    # Armed once the target has acknowledged its own address in a read's first part (the
    # target stretches in any transfer it sees): the 14th SCL fall, inside the register byte.
    await bench.wait_for(lambda: target.addressed and target.falls < 11 and target.current is not None
                         and len(target.current["segments"]) == 1, "a transfer to the faulty target",
                         2 * ODR_CYCLES, step=1)
    target.stretch_ns = float("inf")
    target.stretch_clocks = {14}
    await bench.wait_for(lambda: target.stretching, "the stretch", 2 * ODR_CYCLES, step=5)
    stretch_ns = now_ns()
    target.stretch_ns = None
    target.stretch_clocks = None
    # The engine counts from its own release (L after its fall) plus the synchronizer.
    decision_ns = stretch_ns + (timing.low + SYNC_SLACK + bench.config["stretch_limit"]) * CLK_NS
    bench.stuck_ends.append(decision_ns)
    await Timer(decision_ns - now_ns() + 400 * CLK_NS, unit="ns")
    target.release_scl()
    for each in bench.targets:
        each.close_record()
    errors = []
    failed = bench.failed_since(faulty, mark)
    if len(failed) != 1 or failed[0]["err"] != ERR_BUS_STUCK:
        errors.append(f"sensor {faulty}: accesses since the stretch {[ife.describe(t) for t in failed]}")
    beats_before = len(received_fields(bench, faulty))
    await bench.wait_init_again(faulty, decision_ns)
    await bench.wait_data_read(faulty, decision_ns, 3)
    errors += await bench.check_registers("after BUS_STUCK")
    bus_status = await bench.read_reg(REG_BUS_STATUS)
    if not bus_status & 1 << BUS_STATUS_STUCK:
        errors.append(f"BUS_STATUS 0x{bus_status:03X}: BUS_STUCK not set after the stuck bus")
    bench.bus_stuck_cleared = await bench.write_reg(REG_BUS_STATUS, 1 << BUS_STATUS_STUCK)
    bench.stop_stream_recorded()
    await bench.wait_bus_quiet()
    problems, timelines = bench.finish_faults()
    errors += problems
    if timelines[faulty].count("bus_stuck") != 1:
        errors.append(f"sensor {faulty}: expectation events {timelines[faulty].events}")
    errors += check_first(bench, faulty, [0, beats_before])
    errors += check_seq_gapless(bench, faulty, skipped_after={beats_before - 1})
    errors += await bench.check_registers("BUS_STUCK cleared")
    report(dut, errors)


@watchdog(3_000_000)
async def scl_stretch_in_init(dut):
    """SCL held low past STRETCH_LIMIT in an init write of the faulty sensor (its third table
    entry): BUS_STUCK counts as a failed attempt (section 5), the table starts again from entry
    0 and passes: ATTEMPTS 1, no NACK, BUS_STUCK_COUNT 1, IRQ BUS_STUCK; both sensors stream."""
    bench = await started(dut, "scl_stretch_in_init")
    faulty = faulty_of(bench)
    target = bench.targets[faulty]
    bench.monitor.allow_abandon = True
    timing = bench.timing

    def accesses_done():
        return len([t for t in bench.transactions_err(faulty) if t["err"] == ERR_NONE])

    # Entries 0 and 1 written and read back: the transfer now addressed is entry 2's write.
    await bench.wait_for(lambda: accesses_done() == 4 and target.addressed and target.falls < 11
                         and target.current is not None and len(target.current["segments"]) == 1,
                         "the faulty sensor's third init write", 2 * ODR_CYCLES, step=1)
    target.stretch_ns = float("inf")
    target.stretch_clocks = {23}  # inside the data byte of the write
    await bench.wait_for(lambda: target.stretching, "the stretch", ODR_CYCLES, step=5)
    stretch_ns = now_ns()
    target.stretch_ns = None
    target.stretch_clocks = None
    decision_ns = stretch_ns + (timing.low + SYNC_SLACK + bench.config["stretch_limit"]) * CLK_NS
    bench.stuck_ends.append(decision_ns)
    await Timer(decision_ns - now_ns() + 400 * CLK_NS, unit="ns")
    target.release_scl()
    for each in bench.targets:
        each.close_record()
    errors = []
    failed = bench.failed_since(faulty, 0.0)
    if len(failed) != 1 or failed[0]["err"] != ERR_BUS_STUCK or failed[0]["addr"] != model.REG_BW_RATE:
        errors.append(f"sensor {faulty}: failed accesses {[ife.describe(t) for t in failed]}, one stuck write of"
                      " BW_RATE expected")
    await bench.wait_init_again(faulty, decision_ns)
    await bench.wait_for(lambda: all(bench.timeline(s).state == pkg_structs.STATE_RUN
                                     for s in range(bench.num_sensors)), "both sensors in RUN", 2 * ODR_CYCLES,
                         step=200)
    bench.start_stream_recorded(range(bench.num_sensors))
    for sensor in range(bench.num_sensors):
        await bench.wait_data_read(sensor, decision_ns, 2)
    errors += await bench.check_registers("after the stuck init write")
    status = await bench.read_status(faulty)
    if not streaming_state(status) or status >> 8 & 0x7 != 1 or status >> STATUS_NACK & 1:
        errors.append(f"sensor {faulty}: STATUS {ife.status_text(status)}, expected streaming, ATTEMPTS 1, no NACK")
    bench.stop_stream_recorded()
    await bench.wait_bus_quiet()
    problems, timelines = bench.finish_faults()
    errors += problems
    if timelines[faulty].count("bus_stuck") != 1 or timelines[faulty].count("failed"):
        errors.append(f"sensor {faulty}: expectation events {timelines[faulty].events}")
    for sensor in range(bench.num_sensors):
        errors += check_first(bench, sensor, [0])
        errors += check_seq_gapless(bench, sensor)
    report(dut, errors)


# Cycles the synchronizer and the engine's own count add to the stuck decision, at most.
SYNC_SLACK = 8


@watchdog(3_000_000)
async def scl_stretch_short(dut):
    """The faulty target stretches SCL for 4 us (200 cycles, far under STRETCH_LIMIT) after a
    random clock of each of its transfers for a while: every access completes, no BUS_STUCK,
    and every beat equals the expectation."""
    bench = await started(dut, "scl_stretch_short")
    faulty = faulty_of(bench)
    target = bench.targets[faulty]
    await streaming(bench, reads_each=1)
    stretches = target.stretches
    target.stretch_ns = 4_000
    errors = []
    for _ in range(6):
        target.stretch_clocks = {bench.rng.randint(1, 80)}
        mark = now_ns()
        await bench.wait_data_read(faulty, mark)
    target.stretch_ns = None
    if target.stretches - stretches < 3:
        errors.append(f"only {target.stretches - stretches} stretches happened")
    bench.stop_stream_recorded()
    await bench.wait_bus_quiet()
    errors += await bench.check_registers("after short stretches")
    problems, timelines = bench.finish_faults()
    errors += problems
    for sensor, timeline in timelines.items():
        if any(name in ("nack", "bus_stuck") for name, _ in timeline.events):
            errors.append(f"sensor {sensor}: failed accesses with short stretches: {timeline.events}")
        errors += check_seq_gapless(bench, sensor)
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 5. All ones, no data-ready, corrupted readback
# -------------------------------------------------------------------------------------------------


@watchdog(2_500_000)
async def all_ones_suspect(dut):
    """One data read of the faulty sensor returns six 0xFF bytes, acknowledged: the beat carries
    SUSPECT with -1 on every axis, STATUS.SUSPECT and IRQ SUSPECT are set, nothing else."""
    bench = await started(dut, "all_ones_suspect")
    faulty = faulty_of(bench)
    target = bench.targets[faulty]
    await streaming(bench)
    # Set between the sensor's reads, so that one whole read returns all ones.
    await bench.wait_for(lambda: bench.bus_idle() and not target.int_level, "the sensor's data read done",
                         2 * ODR_CYCLES, step=5)
    mark = now_ns()
    target.all_ones = True
    read = await bench.wait_data_read(faulty, mark)
    target.all_ones = False
    errors = []
    if read["data"] != [0xFF] * 6:
        errors.append(f"sensor {faulty}: the all-ones read gave {read['data']}")
    await bench.wait_data_read(faulty, read["end_ns"], 2)
    bench.stop_stream_recorded()
    await bench.wait_bus_quiet()
    problems, timelines = bench.finish_faults()
    errors += problems
    beats = received_fields(bench, faulty)
    suspect = [index for index, fields in enumerate(beats) if flag(fields, pkg_structs.FLAG_SUSPECT)]
    if len(suspect) != 1:
        errors.append(f"sensor {faulty}: SUSPECT on beats {suspect}, expected one")
    else:
        fields = beats[suspect[0]]
        if (fields["x"], fields["y"], fields["z"]) != (SUSPECT_AXIS,) * 3:
            errors.append(f"sensor {faulty}: SUSPECT beat axes {fields['x']:04X} {fields['y']:04X} {fields['z']:04X}")
    status = await bench.read_status(faulty)
    if not status >> STATUS_SUSPECT & 1 or status >> STATUS_NACK & 1:
        errors.append(f"sensor {faulty}: STATUS {ife.status_text(status)}, expected SUSPECT only")
    errors += await bench.check_registers("after the all-ones read")
    for sensor in range(bench.num_sensors):
        errors += check_seq_gapless(bench, sensor)
    report(dut, errors)


@watchdog(4_000_000)
async def no_data_ready_stale(dut):
    """The faulty target's data-ready stops for longer than WATCHDOG_CYCLES: STALE, IRQ STALE,
    WATCHDOG_EVENTS 1, init again; data-ready back: FIRST on the next beat."""
    bench = await started(dut, "no_data_ready_stale")
    faulty = faulty_of(bench)
    await streaming(bench)
    bench.stop_stream_recorded([faulty])
    stop_ns = now_ns()
    watchdog_cycles = bench.config["watchdog_cycles"]
    await bench.wait_init_again(faulty, stop_ns, limit_cycles=watchdog_cycles + 4 * ODR_CYCLES)
    errors = await bench.check_registers("after the stale re-init")
    status = await bench.read_status(faulty)
    if not status >> STATUS_STALE & 1:
        errors.append(f"sensor {faulty}: STATUS {ife.status_text(status)}, expected STALE")
    beats_before = len(received_fields(bench, faulty))
    restart_ns = now_ns()
    bench.start_stream_recorded([faulty])
    await bench.wait_data_read(faulty, restart_ns, 3)
    bench.stop_stream_recorded()
    await bench.wait_bus_quiet()
    problems, timelines = bench.finish_faults()
    errors += problems
    if timelines[faulty].count("stale") < 1:
        errors.append(f"sensor {faulty}: expectation events {timelines[faulty].events}")
    errors += check_first(bench, faulty, [0, beats_before])
    errors += check_seq_gapless(bench, faulty)
    errors += await bench.check_registers("at the end")
    report(dut, errors)


@watchdog(2_500_000)
async def corrupted_readback_retry(dut):
    """The faulty target's readback of POWER_CTL is corrupted in the first two attempts: each
    is a mismatch and a retry from entry 0 (ATTEMPTS 2, no NACK), the third passes."""
    holder = {}

    def before(bench):
        faulty = holder["faulty"] = faulty_of(bench)
        bench.targets[faulty].corrupt = {model.REG_POWER_CTL: 0x01}

    bench = await started(dut, "corrupted_readback_retry", before_release=before)
    faulty = holder["faulty"]
    target = bench.targets[faulty]

    def readbacks_of_power_ctl():
        return [t for t in bench.transactions_err(faulty)
                if t["rw"] == 1 and t["addr"] == model.REG_POWER_CTL and t["err"] == ERR_NONE]

    await bench.wait_for(lambda: len(readbacks_of_power_ctl()) >= 2, "two corrupted readbacks", 2 * ODR_CYCLES,
                         step=10)
    target.corrupt = {}
    await bench.wait_init()
    await bench.wait_for(lambda: all(bench.timeline(s).state == pkg_structs.STATE_RUN
                                     for s in range(bench.num_sensors)), "both sensors in RUN", 2 * ODR_CYCLES,
                         step=200)
    bench.start_stream_recorded(range(bench.num_sensors))
    for sensor in range(bench.num_sensors):
        await bench.wait_data_read(sensor, 0.0, 2)
    errors = await bench.check_registers("after the retries")
    status = await bench.read_status(faulty)
    if status >> 8 & 0x7 != 2 or not streaming_state(status) or status >> STATUS_NACK & 1:
        errors.append(f"sensor {faulty}: STATUS {ife.status_text(status)}, expected streaming, ATTEMPTS 2, no NACK")
    bench.stop_stream_recorded()
    await bench.wait_bus_quiet()
    problems, timelines = bench.finish_faults()
    errors += problems
    if timelines[faulty].count("mismatch") != 2:
        errors.append(f"sensor {faulty}: expectation events {timelines[faulty].events}")
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 6. Reset during a read
# -------------------------------------------------------------------------------------------------


# Longer than a target's output hold after an SCL fall (i2c_target.py, HOLD_NS).
SETTLED_NS = HOLD_NS[1] + 100


@watchdog(8_000_000)
async def reset_during_read_bus_clear(dut):
    """Reset at a random point of a read while the target sends a 0: both enables fall in the
    reset's time step, the target keeps SDA low, and after the release the first request runs
    a bus clear that frees it (section 4.5: SDA reads high within nine clocks, then START and
    STOP) before the first START of a transfer; in the new epoch BUS_CLEAR_COUNT is 1,
    IRQ_STATUS.BUS_CLEAR is set, no access fails (BUS_STUCK_COUNT 0, no NACK), both sensors
    init and stream as the expectation gives. Six rounds, two of each kind: a data read of six
    zero bytes (every data bit a 0), a data read of random bytes, and an init readback (after
    REINIT)."""
    bench = await started(dut, "reset_during_read_bus_clear")
    first_sensor = faulty_of(bench)
    errors = []
    await streaming(bench, reads_each=1)
    zeros = [0] * 6
    kinds = ["zero data", "random data", "init readback"] * 2
    period = bench.timing.period
    for round_index, kind in enumerate(kinds):
        sensor = (first_sensor + round_index) % bench.num_sensors
        target = bench.targets[sensor]
        label = f"round {round_index} ({kind}, sensor {sensor})"
        if kind == "zero data":
            bench.stop_stream_recorded([sensor])
            await bench.wait_bus_quiet()
            target.load_sample(zeros)
        elif kind == "init readback":
            await bench.wait_bus_quiet()
            await bench.reinit(sensor)
        want_bytes = 6 if kind != "init readback" else 1

        def in_read():
            current = target.current
            return (target.transmitting() and current is not None and current["segments"]
                    and current["segments"][-1]["read"] and current["segments"][-1]["address"] == target.address)

        await bench.wait_for(in_read, f"{label}: the read's data phase", 3 * ODR_CYCLES, step=1)
        # A random point of the data phase (9 SCL periods per byte), then the next bit the
        # target sends as a 0. Every value of the I2C init table has a 0 among its first three
        # bits (0x0F, 0x08, 0x0D, 0x80): a readback is cut in its first three bit slots.
        span = 9 * want_bytes * period - 2 * period if kind != "init readback" else 2 * period
        await bench.cycles(bench.rng.randrange(1, span))
        # The target changes its SDA drive a hold time (at most 500 ns) after each SCL fall: a
        # cut inside that window could leave it about to let go. Cut once it has settled low.
        def settled_low():
            last_fall = bench.monitor.last_scl_fall
            return target.driving_sda_low() and last_fall is not None and now_ns() - last_fall / 1000 > SETTLED_NS

        for _ in range(20 * period):
            if settled_low() or not in_read():
                break
            await bench.cycles(1)
        await Timer(bench.rng.randrange(1, CLK_NS), unit="ns")
        driving = settled_low() and in_read()
        await bench.reset_now(errors, label)
        bench.stop_stream_recorded()
        for each in bench.targets:
            each.stop_data_ready()
            if each.int_level:
                # The part's INT stays high until its data is read; the bench lowers it during
                # reset so that the new epoch starts with INT low (as the SPI fault tests).
                each.regs[0x30] &= ~0x80
                each._set_int(0)
        await bench.cycles(SETTLED_NS // CLK_NS)
        if not driving or not target.driving_sda_low():
            errors.append(f"{label}: the target was not left driving SDA low (bench: cut point)")
        clears = len(bench.monitor.bus_clears)
        starts = len(bench.monitor.transfers)
        await bench.release(f"after reset {round_index}", hold_cycles=bench.rng.randrange(2, 12))
        await bench.enable_irqs()
        await bench.wait_init_epoch()
        new_clears = bench.monitor.bus_clears[clears:]
        first_start = bench.monitor.transfers[starts]["start_ps"] if len(bench.monitor.transfers) > starts else None
        if len(new_clears) != 1 or not new_clears[0]["stopped"] or (
                first_start is not None and new_clears[0]["end_ps"] > first_start):
            errors.append(f"{label}: bus clears after reset {[(c['clocks'], c['stopped']) for c in new_clears]},"
                          " expected one ended by a STOP before the first START")
        await bench.wait_for(lambda: all(bench.timeline(s).state == pkg_structs.STATE_RUN
                                         for s in range(bench.num_sensors)), f"{label}: both sensors in RUN",
                             2 * ODR_CYCLES, step=200)
        failed = [t for s in range(bench.num_sensors) for t in bench.transactions_err(s) if t["err"] != ERR_NONE]
        if failed:
            errors.append(f"{label}: failed accesses after the reset {[ife.describe(t) for t in failed]}")
        bench.start_stream_recorded(range(bench.num_sensors))
        for each in range(bench.num_sensors):
            await bench.wait_data_read(each, bench.epoch.release_ns, 2)
        errors += await bench.check_registers(f"{label}: streaming after reset")
        count = await bench.read_reg(REG_BUS_CLEAR_COUNT)
        if count != 1:
            errors.append(f"{label}: BUS_CLEAR_COUNT {count} after the reset, expected 1")
        if await bench.read_reg(REG_BUS_STUCK_COUNT) != 0:
            errors.append(f"{label}: BUS_STUCK_COUNT not 0 after the reset")
    bench.stop_stream_recorded()
    await bench.wait_bus_quiet()
    problems, _ = bench.finish_faults()
    errors += problems
    for sensor in range(bench.num_sensors):
        errors += check_first(bench, sensor, [0])
        errors += check_seq_gapless(bench, sensor)
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 7. DEVICE_ADDR change and apply
# -------------------------------------------------------------------------------------------------


@watchdog(4_000_000)
async def device_addr_change(dut):
    """The faulty slot's target moves to 0x2A and DEVICE_ADDR follows, applied: that sensor
    inits again at 0x2A (every access at the new address) with FIRST on its next beat; the other
    sensor does not restart. Then DEVICE_ADDR names an address no target answers (0x3B): every
    attempt is NACKed, FAILED after four, NACK_COUNT 4. Then 0x2A again: out of FAILED into init
    with a fresh attempt count, streaming with FIRST."""
    bench = await started(dut, "device_addr_change")
    faulty = faulty_of(bench)
    target = bench.targets[faulty]
    await streaming(bench)
    errors = []
    addr_reg = bench.sensor_reg(faulty, SENS_DEVICE_ADDR)
    await bench.write_reg(addr_reg, MOVED_ADDR)
    if await bench.read_reg(addr_reg) != MOVED_ADDR:
        errors.append("DEVICE_ADDR does not read back the written address")
    # The part is moved now; until the apply the block still uses the old address, which no
    # part answers: a read of the faulty slot in between may be NACKed, which the timeline
    # takes as any other NACK.
    beats_before = len(received_fields(bench, faulty))
    await bench.quiet_moment(margin_cycles=ODR_CYCLES // 2, sensors=[faulty])
    target.address = MOVED_ADDR
    bench.target_addresses[faulty].add(MOVED_ADDR)
    applied = await bench.apply_restart([faulty])
    await bench.wait_init_again(faulty, applied - 20 * CLK_NS)
    await bench.wait_data_read(faulty, applied, 2)
    moved = [t for t in bench.monitor.transfers if t["start_ps"] / 1000 > applied
             and t["segments"] and t["segments"][0]["address"] == bench.addresses[faulty]]
    if moved:
        errors.append(f"sensor {faulty}: {len(moved)} transfer(s) at the old address after the apply")
    errors += await bench.check_registers("after the move")
    # A wrong address: NACKs until FAILED.
    await bench.write_reg(addr_reg, ABSENT_ADDR)
    bench.absent_addresses[faulty].add(ABSENT_ADDR)
    wrong_since = now_ns()
    await bench.apply_restart([faulty])
    await bench.wait_for(
        lambda: len([t for t in bench.monitor.transfers if t["start_ps"] / 1000 > wrong_since
                     and t["segments"] and t["segments"][0]["address"] == ABSENT_ADDR]) >= fe.INIT_ATTEMPTS,
        "four attempts at the absent address", 3 * ODR_CYCLES, step=100)
    await bench.cycles(ODR_CYCLES)
    wrong = [t for t in bench.monitor.transfers if t["start_ps"] / 1000 > wrong_since
             and t["segments"] and t["segments"][0]["address"] == ABSENT_ADDR]
    if len(wrong) != fe.INIT_ATTEMPTS or any(t["segments"][0]["address_ack"] for t in wrong):
        errors.append(f"sensor {faulty}: {len(wrong)} transfers to 0x{ABSENT_ADDR:02X}, expected"
                      f" {fe.INIT_ATTEMPTS} unacknowledged ones and then none (FAILED)")
    status = await bench.read_status(faulty)
    want = pkg_structs.STATE_FAILED | 1 << STATUS_FAILED | fe.INIT_ATTEMPTS << 8 | 1 << STATUS_NACK
    if status != want:
        errors.append(f"sensor {faulty}: STATUS {ife.status_text(status)} at a wrong address, expected"
                      f" {ife.status_text(want)}")
    errors += await bench.check_registers("FAILED at a wrong address")
    # The right address again: the apply takes the sensor out of FAILED into init with a fresh
    # attempt count (section 6), and it streams.
    beats_failed = len(received_fields(bench, faulty))
    await bench.write_reg(addr_reg, MOVED_ADDR)
    back = await bench.apply_restart([faulty])
    await bench.wait_init_again(faulty, back - 20 * CLK_NS)
    await bench.wait_data_read(faulty, back, 2)
    status = await bench.read_status(faulty)
    if not streaming_state(status) or status >> 8 & 0x7:
        errors.append(f"sensor {faulty}: STATUS {ife.status_text(status)} after the right address was applied,"
                      " expected streaming with ATTEMPTS 0")
    errors += await bench.check_registers("the right address again")
    bench.stop_stream_recorded()
    await bench.wait_bus_quiet()
    problems, timelines = bench.finish_faults()
    errors += problems
    if timelines[faulty].count("nack") != fe.INIT_ATTEMPTS or timelines[faulty].count("failed") != 1:
        errors.append(f"sensor {faulty}: expectation events {timelines[faulty].events}")
    errors += check_first(bench, faulty, [0, beats_before, beats_failed])
    for sensor in range(bench.num_sensors):
        if sensor != faulty:
            errors += check_first(bench, sensor, [0])
            errors += check_seq_gapless(bench, sensor)
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# Builds
# -------------------------------------------------------------------------------------------------


# The second build: the longest low phase and the shortest high phase of section 3, and a
# STRETCH_LIMIT of 40 us, through the wrapper top.
TIMING_CONFIG = build_config(scl_low_cycles=115, scl_high_cycles=45, stretch_limit=2000)


def _run(testcase, faulty, config=CONFIG):
    import simrun

    default = config is CONFIG
    simrun.run(
        toplevel="ivory_accel_i2c_seq" if default else "tb_accel_i2c_cfg",
        test_module="test_i2c_top_faults",
        build_name="i2c_top_faults" if default else "i2c_top_faults_timing",
        seed_name=f"i2c_top_faults_{testcase}_sensor{faulty}" + ("" if default else "_timing"),
        file_list=FILE_LIST,
        tests_dir=HERE,
        extra_sources=() if default else [WRAPPER],
        parameters=None if default else wrapper_parameters(config),
        plusargs=top_plusargs(config) + [f"+faulty_sensor={faulty}"],
        testcase=testcase,
        address_space_limit=simrun.TOP_LEVEL_ADDRESS_SPACE_LIMIT,
    )


# Every error injected at each of the two slots (target 0x53 and target 0x1D) in turn.
FAULTY_SLOTS = pytest.mark.parametrize("faulty", range(CONFIG["num_sensors"]))


@FAULTY_SLOTS
def test_nack_init_failed(faulty):
    _run("nack_init_failed", faulty)


@FAULTY_SLOTS
def test_nack_init_retries(faulty):
    _run("nack_init_retries", faulty)


@FAULTY_SLOTS
def test_nack_data_read(faulty):
    _run("nack_data_read", faulty)


@FAULTY_SLOTS
def test_sda_held_low_bus_clear(faulty):
    _run("sda_held_low_bus_clear", faulty)


@FAULTY_SLOTS
def test_sda_stuck_bus_stuck(faulty):
    _run("sda_stuck_bus_stuck", faulty)


@FAULTY_SLOTS
def test_scl_stretch_past_limit(faulty):
    _run("scl_stretch_past_limit", faulty)


@FAULTY_SLOTS
def test_scl_stretch_in_init(faulty):
    _run("scl_stretch_in_init", faulty)


@FAULTY_SLOTS
def test_scl_stretch_short(faulty):
    _run("scl_stretch_short", faulty)


@FAULTY_SLOTS
def test_all_ones_suspect(faulty):
    _run("all_ones_suspect", faulty)


@FAULTY_SLOTS
def test_no_data_ready_stale(faulty):
    _run("no_data_ready_stale", faulty)


@FAULTY_SLOTS
def test_corrupted_readback_retry(faulty):
    _run("corrupted_readback_retry", faulty)


@FAULTY_SLOTS
def test_reset_during_read_bus_clear(faulty):
    _run("reset_during_read_bus_clear", faulty)


@FAULTY_SLOTS
def test_device_addr_change(faulty):
    _run("device_addr_change", faulty)
