"""Top-level test of the bus budget of ivory_accel_i2c_seq (I2C specification section 10, with the
SPI specification's sections 3.1 and 6): every sensor's read pending at once, the first sensor's
next sample landing in its read and its re-read waiting behind the other reads. Within the
budget no sample is lost or read twice and no sensor is taken for stuck (default SCL, lines
that follow the pad: three sensors at 800 Hz and seven at 400 Hz, the largest counts it allows).
"""

from __future__ import annotations

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Timer

import model
import pkg_structs
from i2c_bus import now_ps
from i2c_top_bench import (
    CLK_NS,
    CLK_PS,
    FILE_LIST,
    HERE,
    I2C_INIT_TABLE,
    REG_CONFIG,
    REG_ENABLE,
    REG_WATCHDOG,
    SENS_DEVICE_ADDR,
    SENS_INIT_ENTRY0,
    SENS_SAMPLES,
    SENS_STATUS,
    STATUS_STATE_MASK,
    TOP_ADDRESS_SPACE_LIMIT,
    WRAPPER,
    I2cTopBench,
    Timing,
    build_config,
    default_addresses,
    healthy_source,
    now_ns,
    top_plusargs,
    wrapper_parameters,
)
from test_i2c_top_streaming import EIGHT_EXTRA_ADDRESSES, RESET_ENABLED_SLOTS, STATE_DISABLED
from test_i2c_top_stuck_window import report, sensor_registers

# Section 10: P = 50,000,000 / ODR cycles; the watchdog is two sample periods.
CLOCK_HZ = 50_000_000
WATCHDOG_PERIODS = 2
# Section 10: t_BUF (the bench's bus_free) and the scheduler's one hand-off cycle between two
# transfers.
HAND_OFF_CYCLES = 1
SAMPLE_BYTES = 6
READBACK_BYTES = 1
# ADXL345 data sheet, BW_RATE rate codes (section 10 names 0x0C for 400 Hz).
BW_RATE_CODES = {800: 0x0D, 400: 0x0C}
INIT_ENABLE_BIT = 31
INIT_ADDR_LSB = 16
INIT_MASK_LSB = 8
CONFIG_NUM_SENSORS_MASK = 0xF

# The part's view of a read: it holds its data registers to the STOP from the SCL fall at which it
# acknowledges address + R (section 10, the ADXL345 target model). A part that holds from its
# acknowledge of address + W, through Sr (the target's hold_through_restart), is the earliest a
# part can know that the read is its own: B counts the whole read, so it must keep that one too.
# Sections 4.3 and 4.4 place the falls after the START hold and eight bits, and after the START
# hold, the 18 clocks of address + W and register byte, Sr (one clock and its hold) and eight
# bits; Sr itself falls one clock and a hold after the 18 clocks.
WRITE_PHASE_CLOCKS = 18
ADDRESS_BITS = 8
HOLD_FROM_WRITE = True
HOLD_FROM_READ = False
# Hold-off: the targets measure while every sensor is disabled for a period and an eighth more,
# so that each holds an unread sample (INT high) when the sensors enter RUN together.
HOLD_OFF_EXTRA_DIVISOR = 8
# Each other sensor's next sample comes this long after the slot of its own read (the read ends
# there), so only the first sensor's sample lands in a read.
OTHER_SAMPLE_MARGIN_CYCLES = 1_000
# First round only: the APPLY write's handshake, the apply and the grant before the START, an
# estimate; the round measures the real figure and the later rounds use it.
APPLY_TO_START_ESTIMATE_CYCLES = 12
# The latest sweep point: this many cycles before the STOP of the read.
LAST_POINT_MARGIN_CYCLES = 3
# The calibration round's sample: the middle of the held span (safe for any estimate error).
CALIBRATION_FRACTION = 0.5
# The part's hold starts where sections 4.3 and 4.4 put it, and a later round's sample lands on the
# part's sample clock, within this; otherwise the stimulus is not what the round claims.
TIMING_TOLERANCE_CYCLES = 1
QUIET_CYCLES = 200
# Cycles after the reset release before the first register read (the internal reset's release).
RESET_SETTLE_CYCLES = 3
FLAG_POLLED = pkg_structs.FLAG_POLLED


def data_read_bus_cycles(timing: Timing) -> int:
    """T_DATA: a six-byte read from one grant to the next (section 10: 10,631 + 83 + 1)."""
    return timing.read_cycles(SAMPLE_BYTES) + timing.bus_free + HAND_OFF_CYCLES


def maint_bus_cycles(timing: Timing) -> int:
    """T_MAINT: an init readback, the longer init access, from one grant to the next (5,000)."""
    return timing.read_cycles(READBACK_BYTES) + timing.bus_free + HAND_OFF_CYCLES


def bus_budget_cycles(timing: Timing, num_sensors: int) -> int:
    """B of section 10 (the SPI specification's section 3.1 with this bus's T_DATA and T_MAINT)."""
    return model.bus_budget(num_sensors, data_read_bus_cycles(timing), maint_bus_cycles(timing))


def restart_cycles(timing: Timing) -> int:
    """From the START's accepting edge to the SDA fall of Sr."""
    return timing.high + WRITE_PHASE_CLOCKS * timing.period + timing.period


def hold_start_cycles(timing: Timing, from_write: bool) -> int:
    """From the START's accepting edge to the SCL fall at which the part begins to hold."""
    if from_write:
        return timing.high + ADDRESS_BITS * timing.period
    return restart_cycles(timing) + timing.high + ADDRESS_BITS * timing.period


def held_span_cycles(timing: Timing, from_write: bool) -> int:
    """From the part's hold start to the STOP: the last instant a new sample is held."""
    return timing.read_cycles(SAMPLE_BYTES) - hold_start_cycles(timing, from_write)


def init_table(odr_hz):
    """Section 7's table with the data rate of section 10 (BW_RATE)."""
    return tuple(model.InitEntry(entry.addr, BW_RATE_CODES[odr_hz], entry.mask)
                 if entry.addr == model.REG_BW_RATE else entry for entry in I2C_INIT_TABLE)


def entry_register(entry) -> int:
    return 1 << INIT_ENABLE_BIT | entry.addr << INIT_ADDR_LSB | entry.mask << INIT_MASK_LSB | entry.data


@dataclass(frozen=True)
class Plan:
    """One configuration's stimulus: the parts' data rate and, round by round, where the first
    sensor's part begins to hold and where its next sample lands, in cycles after that. With the
    hold from address + R (section 10's part): the calibration round (the middle of the held
    span), the early points, fractions of the span and the last cycles before the STOP; then a
    part that holds from address + W: its early points and Sr."""

    odr_hz: int
    early_offsets: tuple
    fractions: tuple
    write_hold_offsets: tuple
    write_hold_at_restart: bool

    @property
    def period_cycles(self) -> int:
        return CLOCK_HZ // self.odr_hz

    def rounds(self, timing: Timing):
        span = held_span_cycles(timing, HOLD_FROM_READ)
        offsets = [int(span * CALIBRATION_FRACTION), *self.early_offsets]
        offsets += [int(span * fraction) for fraction in self.fractions]
        offsets.append(span - LAST_POINT_MARGIN_CYCLES)
        write_offsets = list(self.write_hold_offsets)
        if self.write_hold_at_restart:
            write_offsets.append(restart_cycles(timing) - hold_start_cycles(timing, HOLD_FROM_WRITE))
        return ([(HOLD_FROM_READ, offset) for offset in offsets]
                + [(HOLD_FROM_WRITE, offset) for offset in write_offsets])


PLAN_800 = Plan(odr_hz=800, early_offsets=(0, 1, 2, 3), fractions=(2 / 3,), write_hold_offsets=(0, 1),
                write_hold_at_restart=True)
PLAN_400 = Plan(odr_hz=400, early_offsets=(0, 1), fractions=(), write_hold_offsets=(0,),
                write_hold_at_restart=False)


@dataclass
class BudgetRound:
    number: int
    from_write: bool
    offset: int
    first: int
    order: list
    hold_off_ps: int = 0
    call_ps: int = 0  # the APPLY write that enables every sensor
    end_ns: float = 0.0
    predicted_ps: int = 0  # the first sensor's next sample as its part's sample clock placed it
    samples_at_hold_off: list = field(default_factory=list)
    samples_at_call: list = field(default_factory=list)
    samples_at_end: list = field(default_factory=list)
    hold_start_ps: int | None = None
    taken_ps: int | None = None
    held: bool | None = None

    @property
    def call_ns(self) -> float:
        return self.call_ps / 1000


class HeldSample:
    """Takes the first sensor's next sample `offset` cycles after its part began to hold its data
    registers for a read (the bus listener runs after the targets' own), then lets the part measure
    on at its rate from that sample."""

    def __init__(self, bench):
        self.bench = bench
        self.sensor = None
        bench.bus.listen(self._wire_changed)

    def arm(self, sensor, offset_cycles, period_ns, source, round_):
        self.sensor, self.offset, self.period_ns, self.source, self.round = (
            sensor, offset_cycles, period_ns, source, round_)

    @staticmethod
    def holding(target) -> bool:
        record = target.current
        segments = 1 if target.hold_through_restart else 2
        return bool(target.addressed and record and len(record["segments"]) == segments)

    def _wire_changed(self, line, level, time_ps):
        if self.sensor is None or line != "scl" or level:
            return
        target = self.bench.targets[self.sensor]
        if not self.holding(target):
            return
        self.sensor = None
        self.round.hold_start_ps = time_ps
        if self.offset == 0:
            self._take(target)
        else:
            cocotb.start_soon(self._take_later(target))

    async def _take_later(self, target):
        await Timer(self.offset * CLK_NS, unit="ns")
        self._take(target)

    def _take(self, target):
        # The generator first (starting it drops a held sample), then the sample itself.
        target.start_data_ready(self.period_ns, phase_ns=self.period_ns, sample_source=self.source)
        self.round.taken_ps = now_ps()
        self.round.held = target.produce_sample(self.source())


def is_sample_read(transaction) -> bool:
    return (bool(transaction["complete"]) and transaction["rw"] == 1
            and transaction["addr"] == model.REG_DATAX0 and len(transaction["data"]) == SAMPLE_BYTES)


class BudgetBench(I2cTopBench):
    """The top bench with distinct addresses for every slot and the record of the rounds."""

    def __init__(self, dut, plan: Plan):
        num_sensors = int(cocotb.plusargs["num_sensors"])
        addresses = default_addresses(min(num_sensors, RESET_ENABLED_SLOTS))
        addresses += list(EIGHT_EXTRA_ADDRESSES[: num_sensors - len(addresses)])
        super().__init__(dut, name=f"budget_{plan.odr_hz}", addresses=addresses)
        self.plan = plan
        self.period_ns = plan.period_cycles * CLK_NS
        self.table = init_table(plan.odr_hz)
        self.init_tables = {}  # slot -> the init tables it ran, in order
        self.rounds: list[BudgetRound] = []
        self.sources = [healthy_source(random.Random(self.rng.random())) for _ in range(num_sensors)]

    def all_sensors(self):
        return (1 << self.num_sensors) - 1

    def last_data_sensor(self):
        """The sensor of the last DATA read granted (after reset none: the last index, so that
        round-robin starts at sensor 0: SPI specification section 9)."""
        starts = [(read["start_ns"], sensor) for sensor in range(self.num_sensors)
                  for read in self.transactions(sensor) if is_sample_read(read)]
        return max(starts)[1] if starts else self.num_sensors - 1

    def round_reads(self, sensor, round_):
        return [t for t in self.transactions(sensor) if round_.call_ns <= t["start_ns"] <= round_.end_ns]

    async def write_tables(self, table_of):
        for sensor, table in table_of.items():
            for index in range(len(I2C_INIT_TABLE)):
                value = entry_register(table[index]) if index < len(table) else 0
                await self.write_reg(self.sensor_reg(sensor, SENS_INIT_ENTRY0 + 4 * index), value)

    async def bring_up(self, errors):
        """Init of every slot with the plan's table: slots 0 and 1 run the reset table; then, if
        there are more slots or the plan's BW_RATE differs, those get their DEVICE_ADDR and every
        slot the plan's table, with one apply (all init together, so that none waits in RUN
        without data-ready for longer than the watchdog while the others init)."""
        reset_slots = list(range(min(self.num_sensors, RESET_ENABLED_SLOTS)))
        for slot in range(self.num_sensors):
            self.init_tables[slot] = [I2C_INIT_TABLE] if slot in reset_slots else []
        await self.wait_init(reset_slots)
        await self.wait_bus_quiet(QUIET_CYCLES)
        other_rate = self.table != I2C_INIT_TABLE
        extra = [slot for slot in range(self.num_sensors) if slot not in reset_slots]
        if other_rate or extra:
            restarted = range(self.num_sensors)
            await self.write_tables({slot: self.table for slot in restarted})
            for slot in extra:
                await self.write_reg(self.sensor_reg(slot, SENS_DEVICE_ADDR), self.addresses[slot])
            await self.write_reg(REG_ENABLE, self.all_sensors())
            await self.apply()
            for slot in restarted:
                self.init_tables[slot].append(self.table)
        accesses = {slot: sum(2 * len(table) for table in tables) for slot, tables in self.init_tables.items()}
        await self.wait_for(lambda: all(len(self.transactions(s)) >= accesses[s] for s in accesses),
                            "init of every slot", (self.num_sensors + 2) * self.timing.init_cycles(len(self.table)),
                            step=50)
        await self.wait_bus_quiet(QUIET_CYCLES)
        for slot, tables in self.init_tables.items():
            entries = tuple(entry for table in tables for entry in table)
            done, _, problems = model.split_transactions(slot, self.transactions(slot), entries)
            errors += problems
            for entry, readback in zip(entries, done[1::2]):
                if list(readback["data"]) != [entry.data]:
                    errors.append(f"slot {slot}: readback of 0x{entry.addr:02X} gave {readback['data']},"
                                  f" written 0x{entry.data:02X}")

    async def disable_all(self, first=False):
        """ENABLE 0 and apply (before the first round the tables are written without an enabled
        entry too): every sensor DISABLED, no transfer."""
        if first:
            await self.write_tables({sensor: () for sensor in range(self.num_sensors)})
        await self.write_reg(REG_ENABLE, 0)
        await self.apply()
        states = [await self.read_reg(self.sensor_reg(s, SENS_STATUS)) & STATUS_STATE_MASK
                  for s in range(self.num_sensors)]
        if any(state != STATE_DISABLED for state in states):
            return [f"after ENABLE 0 and apply: states {states}, not DISABLED ({STATE_DISABLED})"]
        return []

    async def hold_off_samples(self, sensor, due_ps):
        """The first sensor's part while the sensors are disabled: its samples one period apart
        up to the one before due_ps."""
        period_ps = self.period_ns * 1000
        times = []
        time_ps = due_ps - period_ps
        while time_ps >= now_ps():
            times.insert(0, time_ps)
            time_ps -= period_ps
        for time_ps in times:
            await Timer(time_ps - now_ps(), unit="ps")
            self.targets[sensor].produce_sample(self.sources[sensor]())

    async def run_round(self, trigger, number, from_write, offset, apply_to_start_ps):
        """Hold-off, then every sensor enabled together (empty tables: RUN at once with INT high,
        a read pending each); the first sensor's next sample lands `offset` cycles into its part's
        hold; the round ends once that part's sample after it has been read.

        Why an apply of tables without an enabled entry: it brings every sensor into RUN in one
        cycle with its data-ready already high, and entering RUN so makes a read pending at once
        (SPI specification section 6), so every read is pending together with no INT edge of its
        own, and each part's pending sample can be as old as a period, as after an init. Raising
        every INT together instead gives new samples, whose next one is a whole period away and so
        cannot land in the first read."""
        errors = []
        count = self.num_sensors
        timing = self.timing
        t_data = data_read_bus_cycles(timing)
        period_ps = self.period_ns * 1000
        order = model.data_round_robin_order(self.last_data_sensor(), set(range(count)), count)
        round_ = BudgetRound(number, from_write, offset, order[0], order)
        first = round_.first
        for target in self.targets:
            target.hold_through_restart = from_write
        await self.off_edge()
        round_.hold_off_ps = now_ps()
        hold_off_cycles = self.plan.period_cycles + self.plan.period_cycles // HOLD_OFF_EXTRA_DIVISOR
        round_.call_ps = round_.hold_off_ps + hold_off_cycles * CLK_PS
        round_.samples_at_hold_off = [len(target.samples) for target in self.targets]
        round_.predicted_ps = (round_.call_ps + apply_to_start_ps
                               + (hold_start_cycles(timing, from_write) + offset) * CLK_PS)
        start_cycles = round(apply_to_start_ps / CLK_PS)
        for position, sensor in enumerate(order[1:], start=1):
            due_ps = round_.call_ps + (start_cycles + (position + 1) * t_data + OTHER_SAMPLE_MARGIN_CYCLES) * CLK_PS
            phase_ns = ((due_ps - now_ps()) % period_ps) / 1000
            self.targets[sensor].start_data_ready(self.period_ns, phase_ns=phase_ns,
                                                  sample_source=self.sources[sensor])
        cocotb.start_soon(self.hold_off_samples(first, round_.predicted_ps))
        trigger.arm(first, offset, self.period_ns, self.sources[first], round_)
        await self.write_reg(REG_ENABLE, self.all_sensors())
        await Timer(round_.call_ps - now_ps(), unit="ps")
        round_.samples_at_call = [len(target.samples) for target in self.targets]
        low = [sensor for sensor, target in enumerate(self.targets) if not target.int_level]
        if low:
            errors.append(f"round {number}: INT low on sensors {low} as they are enabled (stimulus)")
        await self.apply()
        self.rounds.append(round_)
        round_cycles = self.plan.period_cycles + (2 * count + 2) * t_data
        await self.wait_for(lambda: round_.taken_ps is not None,
                            f"round {number}: the hold of sensor {first}'s read", (count + 1) * t_data, step=10)
        # The sample taken during the read, the re-read's, and the part's next one a period later.
        target = self.targets[first]
        await self.wait_for(lambda: len(target.samples) >= round_.samples_at_call[first] + 2,
                            f"round {number}: sensor {first}'s sample a period after the held one", round_cycles)
        await self.wait_for(lambda: not target.int_level and self.bus_idle()
                            and not any(t.addressed for t in self.targets),
                            f"round {number}: the read of that sample", round_cycles, step=1)
        self.stop_stream()
        await self.wait_for(lambda: self.bus_idle() and not any(t.int_level for t in self.targets),
                            f"round {number}: the last reads", round_cycles, step=5)
        await self.wait_bus_quiet(QUIET_CYCLES)
        round_.end_ns = now_ns()
        round_.samples_at_end = [len(target.samples) for target in self.targets]
        await sensor_registers(self, f"round {number}", errors, clear=True)
        errors += await self.disable_all()
        self.dut._log.info("round %d: sensor %d first, order %s; part holding from address + %s; sample %d"
                           " cycles into its hold (hold at %s ps, %d ps after the predicted instant)", number,
                           first, order, "W" if from_write else "R", offset, round_.hold_start_ps,
                           (round_.hold_start_ps or 0) - (round_.predicted_ps - offset * CLK_PS))
        return errors


# -------------------------------------------------------------------------------------------------
# Checks of the record
# -------------------------------------------------------------------------------------------------


def check_round(bench, round_, expected_first_beats):
    """The round reached the case and kept the budget's promise."""
    errors = []
    timing = bench.timing
    timebase = bench.timebase
    count = bench.num_sensors
    t_data = data_read_bus_cycles(timing)
    where = f"round {round_.number}"
    first = round_.first
    reads = {sensor: bench.round_reads(sensor, round_) for sensor in range(count)}
    for sensor, transactions in reads.items():
        others = [t for t in transactions if not is_sample_read(t)]
        if others:
            errors.append(f"{where}: sensor {sensor}: {len(others)} transfers that are not six-byte reads of 0x32")
    merged = sorted(((t["start_ns"], sensor, t) for sensor in reads for t in reads[sensor]), key=lambda item: item[0])
    granted = [sensor for _, sensor, _ in merged]
    # All pending at once, granted round-robin back to back, then the re-read behind them.
    want = round_.order + [first]
    if granted[: count + 1] != want:
        return errors + [f"{where}: reads granted in the order {granted[: count + 1]}, expected {want}"
                         " (all pending, round-robin, then the first sensor's re-read)"]
    # A request pending at every grant: one grant to the next is T_DATA (section 10).
    steps = [timebase.cycle_at(later[2]["start_ns"]) - timebase.cycle_at(earlier[2]["start_ns"])
             for earlier, later in zip(merged[: count], merged[1: count + 1])]
    if any(step != t_data for step in steps):
        errors.append(f"{where}: START to START {steps} cycles, T_DATA is {t_data}")
    read, reread = reads[first][0], reads[first][1]
    if round_.hold_start_ps is None or round_.taken_ps is None:
        return errors + [f"{where}: sensor {first}'s part never held a sample"]
    taken_ns = round_.taken_ps / 1000
    hold_after = timebase.cycle_at(round_.hold_start_ps / 1000) - timebase.cycle_at(read["start_ns"])
    hold_cycles = hold_start_cycles(timing, round_.from_write)
    if abs(hold_after - hold_cycles) > TIMING_TOLERANCE_CYCLES:
        errors.append(f"{where}: the part's hold began {hold_after} cycles after the START, sections 4.3"
                      f" and 4.4 give {hold_cycles} (stimulus)")
    offset_ps = round_.taken_ps - round_.hold_start_ps
    if not round_.held or offset_ps != round_.offset * CLK_PS or taken_ns >= read["end_ns"]:
        errors.append(f"{where}: sensor {first}'s sample taken {offset_ps / 1000:.3f} ns after its part's hold"
                      f" began (held: {round_.held}), {round_.offset} cycles inside the read asked for")
    if round_.number and abs(round_.taken_ps - round_.predicted_ps) > TIMING_TOLERANCE_CYCLES * CLK_PS:
        errors.append(f"{where}: the held sample came {(round_.taken_ps - round_.predicted_ps) / CLK_PS:.2f}"
                      " cycles off the part's sample clock (stimulus)")
    # Every sample from the one in the registers at the enable on: read exactly once, in order.
    for sensor in range(count):
        target = bench.targets[sensor]
        pending = round_.samples_at_call[sensor] - 1
        overwritten = target.samples[round_.samples_at_hold_off[sensor]: pending]
        served = target.samples[pending: round_.samples_at_end[sensor]]
        if pending < round_.samples_at_hold_off[sensor]:
            errors.append(f"{where}: sensor {sensor}'s part made no sample while disabled (stimulus)")
            continue
        if any(sample.read_ns is not None for sample in overwritten):
            errors.append(f"{where}: sensor {sensor}: a sample replaced while disabled was read")
        got = [list(t["data"]) for t in reads[sensor]]
        wanted = [list(sample.bytes6) for sample in served]
        if got != wanted:
            errors.append(f"{where}: sensor {sensor}: {len(got)} reads returned {got[:4]}..., the part's"
                          f" {len(wanted)} samples from the one pending at the enable are {wanted[:4]}...")
    span = timebase.cycles_between(read["start_ns"], reread["end_ns"])
    budget = bus_budget_cycles(timing, count)
    next_ns = taken_ns + bench.period_ns
    if span > budget:
        errors.append(f"{where}: {span} cycles from sensor {first}'s START to its re-read's STOP, B is {budget}")
    if not reread["end_ns"] < next_ns:
        errors.append(f"{where}: sensor {first}'s next sample at {next_ns:.0f} ns, before its re-read's STOP"
                      f" at {reread['end_ns']:.0f} ns")
    beats = expected_first_beats
    if len(beats) < 2 or beats[1].rise_ns is not None:
        errors.append(f"{where}: the model expects no re-read of sensor {first} (stimulus)")
    bench.dut._log.info("%s: sensor %d held a sample %d cycles after the START (%d into its hold); re-read"
                        " after %d other reads, %d cycles from START to the re-read's STOP (B %d, P %d);"
                        " next sample %d cycles after that STOP; START steps %s", where, first,
                        hold_after + round_.offset, round_.offset, count - 1, span, budget,
                        bench.plan.period_cycles, timebase.cycles_between(reread["end_ns"], next_ns), steps)
    return errors


def round_expectation(bench, round_, sensor, seq_before, fmt):
    """The sequencer model's beats of one sensor in one round. An apply that enables a sensor with
    a table of no enabled entry ends its init at once (SPI specification section 6): the model
    takes the RUN entry from the end of the last init transfer, so it gets an entry at the enable.
    The sequence number goes on from the reads before (init does not restart it); FORMAT stays
    the last one verified (none of these tables has a DATA_FORMAT entry)."""
    changes = [change for change in bench.int_lines.changes[sensor] if change[0] <= round_.end_ns]
    runs = model.int_high_runs(sensor, changes, bench.timebase, bench.cfg, round_.end_ns)
    entry_marker = [dict(end_ns=round_.call_ns - model.RUN_ENTRY_CYCLES * CLK_NS)]
    beats, errors = model.sensor_expected_beats(sensor, runs, entry_marker, bench.round_reads(sensor, round_),
                                                bench.cfg, table=())
    for index, beat in enumerate(beats):
        beat.fields["seq"] = (seq_before + index) & 0xFF
        beat.fields["format"] = fmt
    return beats, [f"round {round_.number}: {error}" for error in errors]


def check_stream(bench, errors):
    """Every beat against the model, round by round; no POLLED beat; no transfer outside the rounds."""
    count = bench.num_sensors
    fmt = model.format_after_init(bench.table)
    beats = {sensor: [] for sensor in range(count)}
    model_errors = []
    first_beats = {}
    for sensor in range(count):
        seq_before = 0
        for round_ in bench.rounds:
            try:
                round_beats, problems = round_expectation(bench, round_, sensor, seq_before, fmt)
            except model.ModelAmbiguity as error:
                round_beats, problems = [], [f"round {round_.number}: model ambiguity: {error}"]
            if sensor == round_.first:
                first_beats[round_.number] = round_beats
            beats[sensor] += round_beats
            model_errors += problems
            seq_before += len(bench.round_reads(sensor, round_))
    in_push_order = sorted((beat for sensor_beats in beats.values() for beat in sensor_beats),
                           key=lambda beat: beat.read_end_ns)
    model.apply_fifo(in_push_order, model.ReadyWave(bench.tready_changes, bench.tready_initial, bench.timebase),
                     bench.cfg)
    expectation = model.Expectation(beats=beats, errors=model_errors, runs={}, reads={})
    try:
        bench.scoreboard.check(expectation)
    except AssertionError as error:
        errors.append(str(error))
    polled = [beat for beat in bench.scoreboard.received if beat.fields["flags"] >> FLAG_POLLED & 1]
    if polled:
        errors.append(f"{len(polled)} POLLED beats, the first at {polled[0].time_ns:.0f} ns")
    for sensor in range(count):
        init_accesses = sum(2 * len(table) for table in bench.init_tables[sensor])
        for transaction in bench.transactions(sensor)[init_accesses:]:
            if not any(r.call_ns <= transaction["start_ns"] <= r.end_ns for r in bench.rounds):
                errors.append(f"sensor {sensor}: a transfer at {transaction['start_ns']:.0f} ns outside the rounds")
    return first_beats


async def run_budget(dut, plan: Plan):
    bench = BudgetBench(dut, plan)
    timing = bench.timing
    period = plan.period_cycles
    budget = bus_budget_cycles(timing, bench.num_sensors)
    errors = []
    if not budget < period:
        errors.append(f"precondition: B = {budget} cycles for {bench.num_sensors} sensors is not below"
                      f" P = {period} ({plan.odr_hz} Hz)")
    if bench.config["watchdog_cycles"] != WATCHDOG_PERIODS * period:
        errors.append(f"precondition: WATCHDOG_CYCLES {bench.config['watchdog_cycles']}, section 10 asks for"
                      f" {WATCHDOG_PERIODS} x {period}")
    if errors:
        report(dut, errors)
    await bench.start()
    await bench.cycles(RESET_SETTLE_CYCLES)
    config = await bench.read_reg(REG_CONFIG)
    watchdog = await bench.read_reg(REG_WATCHDOG)
    if (config & CONFIG_NUM_SENSORS_MASK, watchdog) != (bench.num_sensors, bench.config["watchdog_cycles"]):
        report(dut, [f"CONFIG 0x{config:08X} and WATCHDOG {watchdog}: not the build's configuration"])
    await bench.bring_up(errors)
    errors += await bench.disable_all(first=True)
    trigger = HeldSample(bench)
    rounds = plan.rounds(timing)
    dut._log.info("%d sensors at %d Hz: P %d cycles, B %d cycles (T_DATA %d, T_MAINT %d); rounds (hold"
                  " from address + W, sample offset) %s", bench.num_sensors, plan.odr_hz, period, budget,
                  data_read_bus_cycles(timing), maint_bus_cycles(timing), rounds)
    apply_to_start_ps = APPLY_TO_START_ESTIMATE_CYCLES * CLK_PS
    for number, (from_write, offset) in enumerate(rounds):
        try:
            errors += await bench.run_round(trigger, number, from_write, offset, apply_to_start_ps)
        except AssertionError as error:
            errors.append(str(error))
            break
        round_ = bench.rounds[-1]
        if number == 0 and round_.hold_start_ps is not None:
            # The APPLY write to the START as this round measured it (the estimate's correction).
            apply_to_start_ps = (round_.hold_start_ps - round_.call_ps
                                 - hold_start_cycles(timing, from_write) * CLK_PS)
    first_beats = check_stream(bench, errors)
    for round_ in bench.rounds:
        errors += check_round(bench, round_, first_beats.get(round_.number, []))
    for sensor in range(bench.num_sensors):
        samples = await bench.read_reg(bench.sensor_reg(sensor, SENS_SAMPLES))
        reads = sum(1 for t in bench.transactions(sensor) if is_sample_read(t))
        if samples != reads:
            errors.append(f"sensor {sensor}: SAMPLES reads {samples}, {reads} DATA reads were granted")
    errors += bench.bus_problems()
    report(dut, errors)


def timeout_ns(plan: Plan, max_sensors=8) -> int:
    """Init of every slot twice, then each round: the hold-off, a period and every read twice."""
    timing = Timing(build_config())
    init = 2 * (max_sensors + 1) * timing.init_cycles(len(I2C_INIT_TABLE))
    rounds = len(plan.rounds(timing))
    per_round = 3 * plan.period_cycles + 2 * (max_sensors + 1) * data_read_bus_cycles(timing)
    return (init + rounds * per_round) * CLK_NS


@cocotb.test(timeout_time=timeout_ns(PLAN_800), timeout_unit="ns")
async def budget_edge_800hz(dut):
    """The build's sensors at 800 Hz: rounds of every read pending at once, the first sensor's
    next sample landing at the start of its part's hold (and later in the read), its re-read
    behind the others' reads; no STUCK, no POLLED beat, every sample read once, beats as the model."""
    await run_budget(dut, PLAN_800)


@cocotb.test(timeout_time=timeout_ns(PLAN_400), timeout_unit="ns")
async def budget_edge_400hz(dut):
    """The same at 400 Hz (BW_RATE 0x0C in every slot's table)."""
    await run_budget(dut, PLAN_400)


# -------------------------------------------------------------------------------------------------
# Pure Python check of the budget figures (no simulator)
# -------------------------------------------------------------------------------------------------

# Section 10's figures with lines that follow the pad and with the 300 ns rise (a line seen high
# 22 cycles later: 84 r more for a six-byte read, its 83 SCL periods and t_BUF, and 39 r for a
# readback), and its table: (ODR, the largest N, B at that N) for each.
SECTION_10_AT_PAD = (10_715, 5_000, ((800, 3, 57_860), (400, 7, 120_720), (200, 8, 136_435)))
SECTION_10_RISE = (12_563, 5_858, ((800, 2, 49_405), (400, 5, 110_526), (200, 8, 171_647)))
RISE_CYCLES = 22
# Section 10: the longest legal low phase at Hc 45, two sensors at 800 Hz at the pad and with the rise.
SECTION_10_LONG_LOW = (115, 13_655, 6_365, 2, 53_695, 60_955)
T_BUF_CLOCKS = 1  # t_BUF counts from a line seen high, as one more SCL high phase
MAX_SENSORS = 8


def test_bus_budget_figures():
    """The formula as transcribed against section 10's figures: T_DATA and T_MAINT, B at each
    row's largest N, and one sensor more over the period (below the block's eight)."""
    timing = Timing(build_config())
    t_data, t_maint = data_read_bus_cycles(timing), maint_bus_cycles(timing)
    read_clocks = (timing.read_cycles(SAMPLE_BYTES) - 2 * timing.high) // timing.period
    readback_clocks = (timing.read_cycles(READBACK_BYTES) - 2 * timing.high) // timing.period
    rise = (t_data + (read_clocks + T_BUF_CLOCKS) * RISE_CYCLES,
            t_maint + (readback_clocks + T_BUF_CLOCKS) * RISE_CYCLES)
    for (want_data, want_maint, rows), (data, maint) in ((SECTION_10_AT_PAD, (t_data, t_maint)),
                                                         (SECTION_10_RISE, rise)):
        assert (data, maint) == (want_data, want_maint)
        for odr_hz, largest, figure in rows:
            period = CLOCK_HZ // odr_hz
            assert model.bus_budget(largest, data, maint) == figure
            assert figure < period
            if largest < MAX_SENSORS:
                assert model.bus_budget(largest + 1, data, maint) >= period
    low, want_data, want_maint, sensors, at_pad, with_rise = SECTION_10_LONG_LOW
    long_low = Timing(build_config(scl_low_cycles=low))
    data, maint = data_read_bus_cycles(long_low), maint_bus_cycles(long_low)
    assert (data, maint) == (want_data, want_maint)
    assert model.bus_budget(sensors, data, maint) == at_pad
    rise_data = data + (read_clocks + T_BUF_CLOCKS) * RISE_CYCLES
    rise_maint = maint + (readback_clocks + T_BUF_CLOCKS) * RISE_CYCLES
    assert model.bus_budget(sensors, rise_data, rise_maint) == with_rise


# -------------------------------------------------------------------------------------------------
# pytest entry points
# -------------------------------------------------------------------------------------------------

# Section 10's largest sensor counts at the default SCL with lines at the pad, each watchdog two
# sample periods.
THREE_SENSORS_800 = build_config(num_sensors=3, watchdog_cycles=WATCHDOG_PERIODS * PLAN_800.period_cycles)
SEVEN_SENSORS_400 = build_config(num_sensors=7, watchdog_cycles=WATCHDOG_PERIODS * PLAN_400.period_cycles)


def _run(testcase, config, build):
    import simrun

    simrun.run(
        "tb_accel_i2c_cfg",
        "test_i2c_top_bus_budget",
        build,
        f"i2c_top_bus_budget_{testcase}_n{config['num_sensors']}",
        extra_sources=[WRAPPER],
        parameters=wrapper_parameters(config),
        plusargs=top_plusargs(config),
        testcase=testcase,
        file_list=FILE_LIST,
        tests_dir=HERE,
        address_space_limit=TOP_ADDRESS_SPACE_LIMIT,
    )


def test_i2c_bus_budget_three_sensors_800hz():
    _run("budget_edge_800hz", THREE_SENSORS_800, "i2c_top_bus_budget_n3")


def test_i2c_bus_budget_seven_sensors_400hz():
    _run("budget_edge_400hz", SEVEN_SENSORS_400, "i2c_top_bus_budget_n7")
