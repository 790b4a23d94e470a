"""Top-level tests of the bus budget (specification sections 3.1, 6 and 9): eight sensors at the
largest SCLK_DIV the budget allows, a sample that lands in a read just after its nCS fall, and the
re-read behind the seven other sensors' reads (and the aged MAINT accesses): no sample lost, no
sensor taken for stuck, every beat equal to the fault timeline (fault_expect.py).
"""

from __future__ import annotations

from dataclasses import dataclass, field
from pathlib import Path

import cocotb

import csr_model
import fault_expect as fe
import model
from test_top_faults import IRQ_STUCK, SENS_INIT_ENTRY, STATUS_STUCK, check_seq_and_first, report
from test_top_reread import RereadBench
from top_bench import CLK_NS, OFF_EDGE_NS, now_ns

NUM_SENSORS = 8
CLOCK_HZ = 50_000_000
# Specification section 9: a MAINT request that has waited this long gets the next grant.
MAINT_AGE_CYCLES = model.MAINT_AGE_CYCLES
# Specification section 3.1: the bus time from one grant to the next, in half SCLK periods H.
DATA_READ_H = 116
ONE_BYTE_H = 36
# Bus budget change per step of sclk_div: the next legal (even) value.
SCLK_DIV_STEP = 2
# Cycles of hand-off around a grant beyond the gap (2H) in the MAINT wait calculation.
HAND_OFF_SLACK_CYCLES = 20
# Wait limits in sample periods: the bus drained after data-ready stops (eight reads fit in one),
# and a round's streaming after the enable (the re-read, then a period and a bus round more).
QUIET_LIMIT_PERIODS = 2
STREAMING_LIMIT_PERIODS = 4
# A round streams on until sensor a has made its read, the re-read and the read of its next
# sample, and every sensor the first read and the next sample's.
FIRST_SENSOR_READS = 3
READS_PER_SENSOR = 2
# Init after reset: eight tables of eight one-byte accesses, with room to spare.
INIT_LIMIT_FACTOR = 2


@dataclass(frozen=True)
class Scenario:
    """One configuration at the edge of the bus budget, with its plants' output data rate."""

    odr_hz: int
    sclk_div: int
    watchdog_cycles: int

    @property
    def period_cycles(self) -> int:
        return CLOCK_HZ // self.odr_hz

    @property
    def cfg(self) -> model.Config:
        return model.Config(num_sensors=NUM_SENSORS, sclk_div=self.sclk_div, watchdog_cycles=self.watchdog_cycles)


# Section 3.1 table: the largest legal sclk_div for eight sensors at 800 Hz and 3200 Hz; the
# watchdog two sample periods, as the configuration default is for 3200 Hz. B is a bound: the
# rounds reach N x T_DATA and the re-read's nCS-low time (and two aged accesses at 800 Hz), which
# at 800 Hz stays well under P, so there only the precondition places the build at the edge; at
# 3200 Hz the same stimulus fails one step beyond it.
SCENARIO_800 = Scenario(odr_hz=800, sclk_div=104, watchdog_cycles=125_000)
SCENARIO_3200 = Scenario(odr_hz=3200, sclk_div=28, watchdog_cycles=31_250)


def data_read_bus_cycles(sclk_div: int) -> int:
    """T_DATA = 116H + 1 (specification section 3.1)."""
    return DATA_READ_H * (sclk_div // 2) + 1


def one_byte_bus_cycles(sclk_div: int) -> int:
    """T_MAINT = 36H + 1 (specification section 3.1)."""
    return ONE_BYTE_H * (sclk_div // 2) + 1


def bus_budget_cycles(num_sensors: int, sclk_div: int) -> int:
    """B of specification section 3.1 at this sclk_div."""
    return model.bus_budget(num_sensors, data_read_bus_cycles(sclk_div), one_byte_bus_cycles(sclk_div))


def budget_precondition(scenario: Scenario) -> list[str]:
    """The scenario is inside the budget and at its edge: B < P, and the next legal sclk_div is not."""
    errors = []
    period = scenario.period_cycles
    inside = bus_budget_cycles(NUM_SENSORS, scenario.sclk_div)
    beyond = bus_budget_cycles(NUM_SENSORS, scenario.sclk_div + SCLK_DIV_STEP)
    if not inside < period:
        errors.append(f"precondition: B = {inside:.0f} cycles at sclk_div {scenario.sclk_div} is not below"
                      f" P = {period} ({scenario.odr_hz} Hz)")
    if beyond < period:
        errors.append(f"precondition: sclk_div {scenario.sclk_div} is not the budget's edge (B = {beyond:.0f} <"
                      f" {period} at {scenario.sclk_div + SCLK_DIV_STEP})")
    cfg = scenario.cfg
    # The bench's bus figures (section 4.2) and the budget's must be the same cycles.
    if cfg.sample_read_cycles() + cfg.gap_cycles() + 1 != data_read_bus_cycles(scenario.sclk_div):
        errors.append("precondition: T_DATA differs from the six-byte read's nCS-low time, gap and hand-off")
    if cfg.one_byte_cycles() + cfg.gap_cycles() + 1 != one_byte_bus_cycles(scenario.sclk_div):
        errors.append("precondition: T_MAINT differs from the one-byte access's nCS-low time, gap and hand-off")
    return errors


def aged_maint_before_reread(sclk_div: int, other_reads: int) -> int:
    """MAINT accesses the aging lets in between sensor a's read and its re-read (section 9), when a's
    read, other_reads more and a MAINT request all start waiting together: grants follow each other
    every T_DATA or T_MAINT, MAINT goes first once it has waited MaintAge cycles, and its wait starts
    again when its next access is requested (as the one before ends)."""
    t_data, t_maint = data_read_bus_cycles(sclk_div), one_byte_bus_cycles(sclk_div)
    # The MAINT wait is placed within a gap (2H) and a few cycles of hand-off.
    slack = sclk_div + HAND_OFF_SLACK_CYCLES
    grant = t_data  # a's read granted at 0
    maint_since = 0
    reads_left = other_reads + 1  # the others, then a's re-read
    aged = 0
    while reads_left:
        waited = grant - maint_since
        if abs(waited - MAINT_AGE_CYCLES) <= slack:
            raise AssertionError(f"bench: a MAINT request ages within {slack} cycles of a grant at sclk_div {sclk_div}")
        if waited >= MAINT_AGE_CYCLES:
            aged += 1
            grant += t_maint
            maint_since = grant
        else:
            reads_left -= 1
            grant += t_data
    return aged


# Register fields (specification section 10).
CONFIG_NUM_SENSORS_MASK = 0xF
CONFIG_SCLK_DIV_LSB = 16
CONFIG_FIELD_MASK = 0xFF
ALL_SENSORS = (1 << NUM_SENSORS) - 1
# An init table of several enabled entries (MAINT accesses): the reset table's four.
MAINT_TABLE = tuple(fe.TableEntry(entry.addr, entry.data, entry.mask) for entry in model.DEFAULT_INIT_TABLE)
EMPTY_TABLE = ()
TABLE_ENTRIES_WRITTEN = len(MAINT_TABLE)
# Cycles of sample period beyond P that the disabled plants measure, so that every INT is high.
PENDING_MARGIN_CYCLES = 500
QUIET_CYCLES = 200
# Where a's next sample falls due, in cycles after its nCS fall: the first cycles one by one,
# then points spread over the rest of the nCS-low time (fractions of it) and its last cycle.
SWEEP_OFFSETS = tuple(range(6))
SPREAD_FRACTIONS = (0.25, 0.5, 0.75)
# Rounds in which one sensor runs its init table while the other seven have their reads pending.
MAINT_ROUND_OFFSETS = (0, 1)


def maint_init_limit_cycles(cfg: model.Config) -> int:
    """Longest init of MAINT_TABLE with a DATA read pending at every grant: each access waits until it
    has aged, then for the transfer on the bus, then takes its own (section 9)."""
    accesses = len(model.expected_init_transactions(MAINT_TABLE))
    return accesses * (MAINT_AGE_CYCLES + data_read_bus_cycles(cfg.sclk_div) + one_byte_bus_cycles(cfg.sclk_div))


def round_limit_cycles(cfg: model.Config, period_cycles: int, with_maint: bool, periods: int) -> int:
    """A round's wait: some sample periods, and the MAINT sensor's init at the aging pace."""
    return periods * period_cycles + (maint_init_limit_cycles(cfg) if with_maint else 0)


def round_offsets(cfg: model.Config):
    """The rounds as (offset, with a MAINT sensor): the sweep, the spread points, the MAINT rounds."""
    low = cfg.sample_read_cycles()
    spread = [int(low * fraction) for fraction in SPREAD_FRACTIONS] + [low - 1]
    plain = [(offset, False) for offset in SWEEP_OFFSETS + tuple(spread)]
    return plain + [(offset, True) for offset in MAINT_ROUND_OFFSETS]


@dataclass
class Round:
    """One round: its offset and MAINT sensor, when it ran, the sensors with a read pending at the
    enable, and the first one granted (sensor a) with its read's nCS fall."""

    number: int
    offset: int
    maint_sensor: int | None
    disable_ns: float = 0.0
    enable_ns: float = 0.0
    end_ns: float = float("inf")
    first_sensor: int = -1
    fall_ns: float = 0.0
    pending: set = field(default_factory=set)


class BudgetBench(RereadBench):
    """The re-read bench for eight sensors at a scenario's configuration and output data rate."""

    WAIT_BY_TIME = True

    def __init__(self, dut, scenario: Scenario):
        super().__init__(dut, NUM_SENSORS)
        self.scenario = scenario
        self.cfg = scenario.cfg
        self.period_ns = scenario.period_cycles * CLK_NS
        self.rounds: list[Round] = []
        # Tables to write before the next disable: every one empty before the first.
        self.table_changes = {sensor: EMPTY_TABLE for sensor in range(NUM_SENSORS)}

    def timeline(self, sensor, record, epoch=None):
        """The fault bench's timeline; the first init access after a restart may wait until its MAINT
        request has aged and the transfer then on the bus has ended (section 9): with eight sensors
        at the edge of the budget a DATA read is pending at nearly every grant."""
        epoch = epoch or self.epoch
        restarts = [r for r in self.restarts[sensor] if epoch.release_ns <= r.earliest_ns <= record.end_ns]
        aged = MAINT_AGE_CYCLES + data_read_bus_cycles(self.cfg.sclk_div) + fe.BUS_SLACK_CYCLES
        timeline = fe.SensorTimeline(sensor, self.cfg, epoch.timebase, restarts=restarts,
                                     init_wait_cycles=max(aged, fe.bus_wait_cycles(self.cfg)))
        return timeline.run(record.int_changes[sensor], record.transactions[sensor], record.end_ns, epoch.cut_ns)

    def place_next_sample(self, sensor, read_start_ns, offset_cycles):
        """As the re-read bench's, at the scenario's sample period: the plant's next sample falls due
        offset_cycles after the read's nCS fall (between clock edges), then one every period."""
        plant = self.plants[sensor]
        if plant.holding_sample:
            raise AssertionError(f"sensor {sensor}: a sample is held as its sample clock is moved (bench)")
        due_ns = read_start_ns + offset_cycles * CLK_NS + OFF_EDGE_NS
        plant.start_data_ready(self.period_ns, phase_ns=due_ns - now_ns(), sample_source=self.sources[sensor])
        self.stream_start[sensor] = due_ns
        self.placed[sensor].append(dict(read_start_ns=read_start_ns, due_ns=due_ns, offset=offset_cycles))
        return due_ns

    async def start_plants(self):
        """Every plant measures again at the scenario's rate, each from its own phase in one period."""
        await self.off_edge()
        for sensor in range(self.num_sensors):
            phase_ns = self.rng.randrange(1, self.scenario.period_cycles) * CLK_NS
            self.stream_start[sensor] = now_ns() + phase_ns
            self.plants[sensor].start_data_ready(self.period_ns, phase_ns=phase_ns, sample_source=self.sources[sensor])

    async def check_configuration(self):
        """CONFIG and WATCHDOG through AXI4-Lite: the build is the scenario's."""
        config = await self.read_reg(csr_model.REG_CONFIG)
        watchdog = await self.read_reg(csr_model.REG_WATCHDOG)
        seen = (config & CONFIG_NUM_SENSORS_MASK, config >> CONFIG_SCLK_DIV_LSB & CONFIG_FIELD_MASK, watchdog)
        wanted = (self.cfg.num_sensors, self.cfg.sclk_div, self.cfg.watchdog_cycles)
        if seen != wanted:
            return [f"CONFIG/WATCHDOG give (sensors, sclk_div, watchdog) {seen}, the scenario {wanted} (build)"]
        return []

    async def write_table(self, sensor, table):
        """INIT_ENTRY0..3 of one sensor: the table's entries, the others with ENABLE clear."""
        for index in range(TABLE_ENTRIES_WRITTEN):
            value = table[index].register_value() if index < len(table) else 0
            await self.write_reg(self.sensor_reg(sensor, SENS_INIT_ENTRY + 4 * index), value)

    async def apply_enable(self, mask, tables):
        """ENABLE = mask, then APPLY; the fault timeline gets each sensor's restart (disable or
        enable) with its new table (None: unchanged)."""
        earliest = now_ns()
        await self.write_reg(csr_model.REG_ENABLE, mask)
        latest = await self.apply({})
        for sensor in range(self.num_sensors):
            kind = "enable" if mask >> sensor & 1 else "disable"
            self.restarts[sensor].append(fe.Restart(earliest, latest, table=tables.get(sensor), kind=kind))
        return earliest

    def last_data_sensor(self, before_ns):
        """The sensor of the last DATA read granted before a time (none after reset: the last index,
        so that round-robin starts at sensor 0)."""
        starts = [(read["start_ns"], sensor) for sensor in range(self.num_sensors)
                  for read in self.data_reads(sensor) if read["start_ns"] < before_ns]
        return max(starts)[1] if starts else self.num_sensors - 1

    async def catch_first_read(self, excluded, offset, limit_cycles):
        """At the first DATA read's nCS fall, place that sensor's next sample offset cycles into it."""
        sensor, _ = await self.wait_transfer(lambda index, is_read: is_read and index not in excluded,
                                             "the first DATA read after the enable", limit_cycles)
        fall_ns = now_ns()
        self.place_next_sample(sensor, fall_ns, offset)
        return sensor, fall_ns

    async def run_round(self, number, offset, maint_sensor):
        """From a quiet bus: all sensors disabled while the plants measure for over a sample period,
        then enabled together (tables without enabled entries: RUN at once, INT high, a read pending;
        maint_sensor, if any, runs MAINT_TABLE). The first sensor granted gets its next sample
        offset cycles into its read; the round ends once every sensor has streamed on a period."""
        period = self.scenario.period_cycles
        round_ = Round(number, offset, maint_sensor)
        await self.stop_and_quiet_for(period)
        round_.disable_ns = now_ns()
        if self.rounds:
            self.rounds[-1].end_ns = round_.disable_ns
        for sensor, table in self.table_changes.items():
            await self.write_table(sensor, table)
        await self.apply_enable(0, self.table_changes)
        self.table_changes = {}
        await self.start_plants()
        await self.delay(period + PENDING_MARGIN_CYCLES)
        errors = []
        low = [sensor for sensor in range(self.num_sensors) if not self.int_lines.pin(sensor)]
        if low:
            errors.append(f"round {number}: INT low on sensors {low} before the enable (stimulus)")
        tables = {}
        if maint_sensor is not None:
            await self.write_table(maint_sensor, MAINT_TABLE)
            tables[maint_sensor] = MAINT_TABLE
            self.table_changes[maint_sensor] = EMPTY_TABLE
        excluded = set() if maint_sensor is None else {maint_sensor}
        round_.pending = set(range(self.num_sensors)) - excluded
        catcher = cocotb.start_soon(self.catch_first_read(excluded, offset, limit_cycles=period))
        round_.enable_ns = await self.apply_enable(ALL_SENSORS, tables)
        round_.first_sensor, round_.fall_ns = await catcher
        self.dut._log.info("round %d: sensor %d read first, its next sample due %d cycles into the read%s", number,
                           round_.first_sensor, offset,
                           "" if maint_sensor is None else f"; sensor {maint_sensor} runs its init table")
        since = round_.enable_ns

        def streamed_on():
            first = self.data_reads(round_.first_sensor, since=round_.fall_ns - CLK_NS)
            return len(first) >= FIRST_SENSOR_READS and all(
                len(self.data_reads(sensor, since=since)) >= READS_PER_SENSOR for sensor in range(self.num_sensors))

        limit = round_limit_cycles(self.cfg, period, maint_sensor is not None, STREAMING_LIMIT_PERIODS)
        await self.wait_for(streamed_on, f"round {number}: every sensor streaming on", limit)
        stuck = await self.check_not_stuck(f"round {number}")
        for text in stuck:
            self.dut._log.error(text)
        if stuck:
            # Sticky bits cleared, so that each round's STATUS speaks for that round alone.
            for sensor in range(self.num_sensors):
                await self.clear_status(sensor, STATUS_STUCK)
            await self.clear_irq(IRQ_STUCK)
        self.rounds.append(round_)
        return errors + stuck

    async def stop_and_quiet_for(self, period):
        """Data-ready off on every plant and the bus quiet (the reads still pending finish)."""
        self.stop_stream()
        await self.wait_bus_quiet(QUIET_CYCLES, limit_cycles=QUIET_LIMIT_PERIODS * period)


# -------------------------------------------------------------------------------------------------
# Checks of one round, from the record
# -------------------------------------------------------------------------------------------------


def transfers_between(bench, start_ns, end_ns):
    """Every transfer of every sensor whose nCS fell in [start_ns, end_ns], in order, as (sensor, t)."""
    found = [(t["start_ns"], sensor, t) for sensor in range(bench.num_sensors)
             for t in bench.epoch_transactions(sensor) if start_ns <= t["start_ns"] <= end_ns]
    return [(sensor, transaction) for _, sensor, transaction in sorted(found, key=lambda item: item[0])]


def check_round_samples(bench, sensor, round_):
    """Every sample the plant made from the one the round's first read took to the round's end was
    read exactly once, in order, with its own bytes (the samples made while disabled are not)."""
    reads = [r for r in bench.data_reads(sensor) if round_.enable_ns < r["start_ns"] < round_.end_ns]
    samples = [s for s in bench.plants[sensor].samples if s.due_ns < round_.end_ns]
    where = f"round {round_.number} sensor {sensor}"
    if not reads:
        return [f"{where}: no DATA read"]
    before = [index for index, sample in enumerate(samples) if sample.due_ns < reads[0]["start_ns"]]
    served = samples[before[-1]:] if before else samples
    if len(served) != len(reads):
        return [f"{where}: {len(reads)} DATA reads for {len(served)} samples from the first one read"]
    for index, (sample, read) in enumerate(zip(served, reads)):
        if sample.read_ns != read["end_ns"] or list(read["data"]) != list(sample.bytes6):
            return [f"{where}: sample {index} (due {sample.due_ns:.0f} ns, {sample.bytes6}) read at {sample.read_ns},"
                    f" DATA read {index} ends {read['end_ns']:.0f} ns with {list(read['data'])}"]
    return []


def check_round(bench, round_, timelines):
    """The round reached the case: all reads pending at once and granted round-robin, the first
    one (sensor a) holding its next sample and re-reading it behind every other pending read and the
    aged MAINT accesses, back to back, within B and before the part's next sample."""
    errors = []
    cfg = bench.cfg
    timebase = bench.epoch.timebase
    where = f"round {round_.number}"
    t_data, t_maint = data_read_bus_cycles(cfg.sclk_div), one_byte_bus_cycles(cfg.sclk_div)
    first_reads = {}
    for sensor in round_.pending:
        reads = [r for r in bench.data_reads(sensor) if round_.enable_ns < r["start_ns"] < round_.end_ns]
        if reads:
            first_reads[sensor] = reads[0]
    order = [sensor for sensor, _ in sorted(first_reads.items(), key=lambda item: item[1]["start_ns"])]
    want_order = model.data_round_robin_order(bench.last_data_sensor(round_.enable_ns), round_.pending,
                                              bench.num_sensors)
    if order != want_order:
        return [f"{where}: first reads granted in the order {order}, round-robin gives {want_order}"]
    first = order[0]
    if first != round_.first_sensor:
        return [f"{where}: the sample was placed in sensor {round_.first_sensor}'s read, sensor {first} read first"
                " (bench)"]
    reads = bench.data_reads(first)
    index = next((i for i, r in enumerate(reads) if r["start_ns"] == round_.fall_ns), None)
    if index is None or index + 1 >= len(reads):
        return [f"{where}: sensor {first} has no read at {round_.fall_ns:.0f} ns and a re-read after it"]
    read, reread = reads[index], reads[index + 1]
    errors += bench.check_reread_after(first, index)
    stuck = [t for name, t in timelines[first].events if name == "stuck" and round_.enable_ns < t < round_.end_ns]
    if stuck:
        errors.append(f"{where}: sensor {first} taken for stuck at {stuck[0]:.0f} ns (fault timeline)")
    held = [s for s in bench.plants[first].samples if s.held and round_.enable_ns < s.due_ns < round_.end_ns]
    rereads = [t for name, t in timelines[first].events if name == "reread" and round_.enable_ns < t < round_.end_ns]
    if len(held) != 1 or len(rereads) != 1:
        errors.append(f"{where}: sensor {first}: {len(held)} samples held by its plant and {len(rereads)} re-reads in"
                      " the expectation, expected one of each")
    between = transfers_between(bench, read["start_ns"], reread["start_ns"])
    others = sorted(sensor for sensor, t in between if fe.is_data_read(t) and sensor != first)
    if others != sorted(round_.pending - {first}):
        errors.append(f"{where}: DATA reads of sensors {others} between sensor {first}'s read and its re-read,"
                      f" expected every other pending sensor once: {sorted(round_.pending - {first})}")
    # Every one-byte access in the span counts, not only the MAINT sensor's.
    maint = [transfer for _, transfer in between if not fe.is_data_read(transfer)]
    want_maint = 0 if round_.maint_sensor is None else aged_maint_before_reread(cfg.sclk_div, len(round_.pending) - 1)
    if len(maint) != want_maint:
        errors.append(f"{where}: {len(maint)} MAINT accesses between sensor {first}'s read and its re-read, the"
                      f" aging gives {want_maint}")
    # Back to back (a request pending at every grant): one grant to the next is T_DATA or T_MAINT.
    for (_, earlier), (sensor, later) in zip(between, between[1:]):
        step = timebase.cycles_between(earlier["start_ns"], later["start_ns"])
        want = t_data if fe.is_data_read(earlier) else t_maint
        if step != want:
            errors.append(f"{where}: sensor {sensor}'s nCS fell {step} cycles after the one before, not {want}")
    span = timebase.cycles_between(read["start_ns"], reread["end_ns"])
    budget = bus_budget_cycles(bench.num_sensors, cfg.sclk_div)
    placed = next((p for p in bench.placed[first] if p["read_start_ns"] == round_.fall_ns), None)
    if placed is None:
        return errors + [f"{where}: no sample placed in sensor {first}'s read (bench)"]
    next_due_ns = placed["due_ns"] + bench.period_ns
    if span > budget:
        errors.append(f"{where}: {span} cycles from sensor {first}'s nCS fall to its re-read's nCS rise, B is"
                      f" {budget:.0f}")
    if not reread["end_ns"] < next_due_ns:
        errors.append(f"{where}: sensor {first}'s next sample fell due at {next_due_ns:.0f} ns, before its re-read"
                      f" ended ({reread['end_ns']:.0f} ns)")
    bench.dut._log.info("%s: sensor %d, sample %d cycles into its read; re-read after %d reads and %d MAINT accesses,"
                        " %d cycles from nCS fall to the re-read's nCS rise (B %.0f); next sample %d cycles after it",
                        where, first, round_.offset, len(others), len(maint), span, budget,
                        timebase.cycles_between(reread["end_ns"], next_due_ns))
    for sensor in range(bench.num_sensors):
        errors += check_round_samples(bench, sensor, round_)
    return errors


def first_beat_indices(bench, sensor):
    """FIRST on the first beat after reset and on the first after every enable (section 6)."""
    reads = bench.data_reads(sensor)
    indices = {0}
    for round_ in bench.rounds:
        later = [i for i, r in enumerate(reads) if r["start_ns"] > round_.enable_ns]
        if later:
            indices.add(later[0])
    return sorted(indices)


async def run_scenario(dut, scenario: Scenario):
    precondition = budget_precondition(scenario)
    if precondition:
        report(dut, precondition)
    bench = BudgetBench(dut, scenario)
    await bench.start()
    errors = await bench.check_configuration()
    if errors:
        report(dut, errors)
    await bench.enable_irqs()
    bench.choose_int_variants()
    init_accesses = len(model.expected_init_transactions())
    await bench.wait_for(lambda: all(len(p.transactions) >= init_accesses for p in bench.plants), "init after reset",
                         INIT_LIMIT_FACTOR * NUM_SENSORS * init_accesses * one_byte_bus_cycles(scenario.sclk_div))
    plan = round_offsets(bench.cfg)
    dut._log.info("%d Hz, sclk_div %d: P %d cycles, B %.0f cycles; %d rounds", scenario.odr_hz, scenario.sclk_div,
                  scenario.period_cycles, bus_budget_cycles(NUM_SENSORS, scenario.sclk_div), len(plan))
    for number, (offset, with_maint) in enumerate(plan):
        maint_sensor = bench.rng.randrange(NUM_SENSORS) if with_maint else None
        errors += await bench.run_round(number, offset, maint_sensor)
    await bench.stop_and_quiet_for(scenario.period_cycles)
    bench.rounds[-1].end_ns = now_ns()
    try:
        problems, timelines, _ = bench.finish(set(range(NUM_SENSORS)))
    except model.ModelAmbiguity as error:
        # The rounds' own findings first: outside the budget the timeline may meet such a case.
        report(dut, errors + [f"the fault timeline cannot decide: {error}"])
    errors += problems
    for sensor in range(NUM_SENSORS):
        errors += bench.check_placements(sensor)
        errors += bench.check_no_poll(sensor, timelines)
        errors += check_seq_and_first(bench, sensor, first_beat_indices(bench, sensor))
    for round_ in bench.rounds:
        errors += check_round(bench, round_, timelines)
    errors += await bench.check_registers("at the end")
    errors += await bench.check_not_stuck("at the end")
    report(dut, errors)


# A round takes about three sample periods (quiet bus, a disabled period, the reads and one period
# more); the limit allows twice that.
ROUND_LIMIT_PERIODS = 6
INIT_LIMIT_US = 4_000


def timeout_us(scenario: Scenario) -> int:
    cfg, period = scenario.cfg, scenario.period_cycles
    cycles = sum(round_limit_cycles(cfg, period, with_maint, ROUND_LIMIT_PERIODS) for _, with_maint in round_offsets(cfg))
    return INIT_LIMIT_US + cycles * CLK_NS // 1000


@cocotb.test(timeout_time=timeout_us(SCENARIO_800), timeout_unit="us")
async def bus_budget_800(dut):
    """Eight sensors, sclk_div 104, 800 Hz: a sample just after the first read's nCS fall (and at
    points over the rest of it) is re-read behind the seven other reads, also with a sensor's init
    accesses aged into the span: no STUCK, no POLLED beat, every sample read once."""
    await run_scenario(dut, SCENARIO_800)


@cocotb.test(timeout_time=timeout_us(SCENARIO_3200), timeout_unit="us")
async def bus_budget_3200(dut):
    """Eight sensors, sclk_div 28, 3200 Hz: the same rounds at the 3200 Hz edge of the budget."""
    await run_scenario(dut, SCENARIO_3200)


# -------------------------------------------------------------------------------------------------
# pytest entry points: each scenario builds the block with its own configuration
# -------------------------------------------------------------------------------------------------

WRAPPERS = Path(__file__).resolve().parent / "wrappers"


def _run(testcase, scenario: Scenario, build):
    import simrun

    simrun.run("tb_accel_seq_cfg", "test_top_bus_budget", build, testcase,
               extra_sources=(WRAPPERS / "tb_accel_seq_cfg.sv",),
               parameters={"NUM_SENSORS": NUM_SENSORS, "SCLK_DIV": scenario.sclk_div,
                           "WATCHDOG_CYCLES": scenario.watchdog_cycles},
               testcase=testcase, address_space_limit=simrun.TOP_LEVEL_ADDRESS_SPACE_LIMIT)


def test_bus_budget_800():
    _run("bus_budget_800", SCENARIO_800, "budget_n8_800")


def test_bus_budget_3200():
    _run("bus_budget_3200", SCENARIO_3200, "budget_n8_3200")
