"""Transaction model of the ivory_accel_seq sequencer and the scoreboard of its sample stream.

Written from the block specification (sections 5 to 8): the time base, the data-ready
qualifier, the sensor controller's init sequence and read bookkeeping (sequence number,
FIRST, OVERRUN), the frame builder's axis assembly and SUSPECT flag, and the stream FIFO's
drop-newest rule with the DROP flag. Inputs are what the test bench drove or observed on the
pins: the INT waveforms, the plant's transactions and samples, and the tready waveform.
"""

from __future__ import annotations

import bisect
from dataclasses import dataclass, field

import pkg_structs

CLK_PERIOD_NS = 20
PS_PER_NS = 1000
TIME_MASK = (1 << pkg_structs.TIME_W) - 1
SYNC_STAGES = 2

# ADXL345 register addresses (ADXL345 data sheet, register map).
REG_BW_RATE = 0x2C
REG_POWER_CTL = 0x2D
REG_INT_ENABLE = 0x2E
REG_DATA_FORMAT = 0x31
REG_DATAX0 = 0x32
SAMPLE_BYTES = 6

FLAG_NAMES = {
    pkg_structs.FLAG_DROP: "DROP",
    pkg_structs.FLAG_SUSPECT: "SUSPECT",
    pkg_structs.FLAG_POLLED: "POLLED",
    pkg_structs.FLAG_OVERRUN: "OVERRUN",
    pkg_structs.FLAG_FIRST: "FIRST",
}

BEAT_FIELDS = (
    "timestamp",
    "sensor",
    "flags",
    "seq",
    "format",
    "x",
    "y",
    "z",
    "reserved_lo",
    "reserved_hi",
)


@dataclass(frozen=True)
class Config:
    """The configuration struct's fields (specification section 3), defaults as the package."""

    num_sensors: int = 4
    sclk_div: int = 12
    glitch_cycles: int = 8
    watchdog_cycles: int = 31250
    fifo_depth: int = 16

    @property
    def half_period(self) -> int:
        return self.sclk_div // 2

    def sample_read_cycles(self) -> int:
        """nCS low time of the six-byte sample read (specification section 4.2)."""
        return self.half_period + 8 * (1 + SAMPLE_BYTES) * self.sclk_div + self.half_period

    def one_byte_cycles(self) -> int:
        """nCS low time of a one-byte init write or readback (specification section 4.2)."""
        return self.half_period + 8 * 2 * self.sclk_div + self.half_period

    def gap_cycles(self) -> int:
        return self.sclk_div


@dataclass(frozen=True)
class InitEntry:
    addr: int
    data: int
    mask: int = 0xFF


# The reset init table (specification section 10, INIT_ENTRY0..3): each mask is the bits the
# register implements, so a part that reads the others as zero passes the readback.
DEFAULT_INIT_TABLE = (
    InitEntry(REG_DATA_FORMAT, 0x4F, 0xEF),
    InitEntry(REG_POWER_CTL, 0x08, 0x3F),
    InitEntry(REG_BW_RATE, 0xFF, 0x1F),
    InitEntry(REG_INT_ENABLE, 0x80, 0xFF),
)


class ModelAmbiguity(AssertionError):
    """The stimulus puts two events so close that the specification allows either order.

    Raised by the model instead of guessing; the test's stimulus has to keep its margins.
    """


def to_ps(time_ns: float) -> int:
    return int(round(time_ns * PS_PER_NS))


# -------------------------------------------------------------------------------------------------
# Time base (specification section 5)
# -------------------------------------------------------------------------------------------------


class TimeBase:
    """timebase_o as a function of simulation time.

    The internal reset releases at the second rising clk_i edge after rst_ni rises; timebase_o
    is 0 in the cycle that starts at that edge and counts one per cycle, wrapping at 2^32.
    A level change exactly at an edge is taken as seen after that edge.

    A bench that writes the count register (deposit()) moves the value, not the cycles:
    cycle_at() and cycles_between() count clock cycles since the zero edge, value_at() gives
    what timebase_o reads.
    """

    def __init__(
        self,
        reset_release_ns: float,
        clk_period_ns: float = CLK_PERIOD_NS,
        first_edge_ns: float = 0,
    ):
        self.period_ps = to_ps(clk_period_ns)
        self.first_edge_ps = to_ps(first_edge_ns)
        release_ps = to_ps(reset_release_ns)
        if (release_ps - self.first_edge_ps) % self.period_ps == 0:
            raise ModelAmbiguity(f"rst_ni released exactly at a clock edge ({reset_release_ns} ns)")
        self.release_ps = release_ps
        self.zero_edge_ps = self.edge_after_ps(release_ps, 2)
        self.deposits = []  # (cycle, time_ps, value): from that cycle on, value + (c - cycle)

    def edge_index_ps(self, time_ps: int) -> int:
        """Index of the last rising edge at or before time_ps."""
        return (time_ps - self.first_edge_ps) // self.period_ps

    def edge_after_ps(self, time_ps: int, count: int = 1) -> int:
        """Time of the count-th rising edge strictly after time_ps."""
        return self.first_edge_ps + (self.edge_index_ps(time_ps) + count) * self.period_ps

    @property
    def zero_edge_ns(self) -> float:
        return self.zero_edge_ps / PS_PER_NS

    def cycle_at(self, time_ns: float) -> int:
        """Unwrapped time-base value of the cycle that contains time_ns (negative before zero)."""
        return (to_ps(time_ns) - self.zero_edge_ps) // self.period_ps

    def deposit(self, time_ns: float, value: int):
        """The count register was written at time_ns, between two edges: timebase_o reads value
        from then to the end of that cycle and counts on from there."""
        time_ps = to_ps(time_ns)
        if (time_ps - self.first_edge_ps) % self.period_ps == 0:
            raise ModelAmbiguity(f"time base deposit exactly at a clock edge ({time_ns} ns)")
        self.deposits.append((self.cycle_at(time_ns), time_ps, value & TIME_MASK))
        self.deposits.sort()

    def value_of_cycle(self, cycle: int) -> int:
        """timebase_o in the cycle `cycle` clock cycles after the zero edge."""
        if cycle < 0:
            raise ModelAmbiguity(f"cycle {cycle} lies before the time base starts")
        for deposit_cycle, _, value in reversed(self.deposits):
            if cycle >= deposit_cycle:
                return (value + cycle - deposit_cycle) & TIME_MASK
        return cycle & TIME_MASK

    def value_at(self, time_ns: float) -> int:
        """timebase_o during the cycle that contains time_ns."""
        cycle = self.cycle_at(time_ns)
        if cycle < 0:
            raise ModelAmbiguity(f"time {time_ns} ns lies before the time base starts")
        for deposit_cycle, deposit_ps, _ in self.deposits:
            if cycle == deposit_cycle and to_ps(time_ns) < deposit_ps:
                raise ModelAmbiguity(f"time {time_ns} ns lies in the deposit's cycle before the deposit")
        return self.value_of_cycle(cycle)

    def edge_ns(self, cycle: int) -> float:
        """Start of the cycle in which the time base reads cycle."""
        return (self.zero_edge_ps + cycle * self.period_ps) / PS_PER_NS

    def cycles_between(self, start_ns: float, end_ns: float) -> int:
        """Clock cycles from the cycle containing start_ns to the one containing end_ns."""
        return self.cycle_at(end_ns) - self.cycle_at(start_ns)


# -------------------------------------------------------------------------------------------------
# Data-ready qualification (specification section 5)
# -------------------------------------------------------------------------------------------------


@dataclass
class HighRun:
    """One high interval of an INT pin, as the qualifier sees it."""

    sensor: int
    rise_ns: float
    fall_ns: float | None  # None: still high at the end of the record
    samples: int  # rising edges at which the pin was high
    qualifies: bool
    stamp: int | None  # timebase_o in the cycle in which the pin rose
    qualify_ns: float | None  # start of the cycle in which qualify_o is high
    level_low_ns: float | None  # first cycle with level_o low again
    timebase: TimeBase | None = field(default=None, repr=False, compare=False)

    def high_at_edge(self, cycle: int) -> bool:
        """True when the pin is high in this run as the edge that starts `cycle` takes it."""
        time_ns = self.timebase.edge_ns(cycle) - 1e-3
        return self.rise_ns <= time_ns and (self.fall_ns is None or self.fall_ns > time_ns)


def sampled_changes(changes, timebase: TimeBase):
    """The pin's level changes without the low intervals that no rising clock edge takes.

    A low that starts and ends between the same two edges never reaches the synchronizer:
    for the qualifier the pin stayed high (the ADXL345 clears data-ready at the end of a burst
    and sets it again at once when a sample arrived during the burst).
    """
    kept = []
    level = 0
    for time_ns, new_level in changes:
        new_level = 1 if new_level else 0
        if new_level == level:
            continue
        level = new_level
        if new_level and kept:
            fall_edge = timebase.edge_index_ps(to_ps(kept[-1][0]))
            if fall_edge == timebase.edge_index_ps(to_ps(time_ns)):
                kept.pop()
                continue
        kept.append((time_ns, new_level))
    return kept


def int_high_runs(
    sensor: int, changes, timebase: TimeBase, cfg: Config, end_ns: float, initial_level: int = 0
):
    """Split a pin waveform [(time_ns, level), ...] into high runs and judge each one.

    A run qualifies when the pin is high at glitch_cycles consecutive rising edges. The
    first high sample enters the two-stage synchronizer at the first edge after the rise,
    so qualify_o is high SyncStages + glitch_cycles - 1 cycles after that edge: ten cycles
    after the cycle of the rise at the default configuration. A low that no edge samples
    does not end a run.
    """
    runs = []
    level = initial_level
    rise = None
    if level:
        raise ModelAmbiguity(f"sensor {sensor}: INT high at the start of the record")
    for time_ns, new_level in sampled_changes(changes, timebase) + [(end_ns, None)]:
        if new_level is None:
            if level:
                runs.append(_judge_run(sensor, rise, None, end_ns, timebase, cfg))
            break
        new_level = 1 if new_level else 0
        if new_level == level:
            continue
        if new_level:
            rise = time_ns
        else:
            runs.append(_judge_run(sensor, rise, time_ns, end_ns, timebase, cfg))
        level = new_level
    return runs


def _judge_run(sensor, rise_ns, fall_ns, end_ns, timebase: TimeBase, cfg: Config) -> HighRun:
    rise_ps = to_ps(rise_ns)
    stop_ps = to_ps(fall_ns if fall_ns is not None else end_ns)
    # A pin already high as the qualifier leaves reset counts from the zero edge, stamped 0
    # (specification section 5); before that edge the qualifier sees nothing.
    if rise_ps < timebase.zero_edge_ps:
        raise ModelAmbiguity(
            f"sensor {sensor}: INT rose at {rise_ns} ns, before the qualifier left reset"
        )
    samples = timebase.edge_index_ps(stop_ps) - timebase.edge_index_ps(rise_ps)
    first_edge_ps = timebase.edge_after_ps(rise_ps)
    # A run still high at the end of the record counts only if it has already qualified.
    qualifies = samples >= cfg.glitch_cycles
    qualify_ns = None
    level_low_ns = None
    if qualifies:
        qualify_ps = first_edge_ps + (SYNC_STAGES + cfg.glitch_cycles - 1) * timebase.period_ps
        qualify_ns = qualify_ps / PS_PER_NS
        if fall_ns is not None:
            # The first low sample leaves the synchronizer SyncStages edges after the fall.
            low_ps = timebase.edge_after_ps(to_ps(fall_ns), SYNC_STAGES + 1)
            level_low_ns = low_ps / PS_PER_NS
    return HighRun(
        sensor=sensor,
        rise_ns=rise_ns,
        fall_ns=fall_ns,
        samples=samples,
        qualifies=qualifies,
        stamp=timebase.value_at(rise_ns),
        qualify_ns=qualify_ns,
        level_low_ns=level_low_ns,
        timebase=timebase,
    )


# -------------------------------------------------------------------------------------------------
# Init sequence (specification sections 6 and 10)
# -------------------------------------------------------------------------------------------------


def init_writes(table=DEFAULT_INIT_TABLE):
    """The init writes in order, as (addr, value)."""
    return [(entry.addr, entry.data) for entry in table]


def expected_init_transactions(table=DEFAULT_INIT_TABLE):
    """The init sequence on the wire: each entry's one-byte write, then a one-byte read of it."""
    sequence = []
    for entry in table:
        sequence.append(dict(rw=0, mb=0, addr=entry.addr, data=[entry.data]))
        sequence.append(dict(rw=1, mb=0, addr=entry.addr, nbytes=1))
    return sequence


def format_after_init(table=DEFAULT_INIT_TABLE) -> int:
    """FORMAT: the data of the last DATA_FORMAT entry written and verified (0 if none)."""
    value = 0
    for entry in table:
        if entry.addr == REG_DATA_FORMAT:
            value = entry.data
    return value


def _is_read(transaction) -> bool:
    return transaction.get("rw") in (1, True)


def check_init_transactions(sensor, transactions, table=DEFAULT_INIT_TABLE):
    """Compare the first transactions a plant saw with the init sequence; list the differences."""
    errors = []
    expected = expected_init_transactions(table)
    if len(transactions) < len(expected):
        errors.append(
            f"sensor {sensor}: {len(transactions)} transactions, init needs {len(expected)}"
        )
    for index, (want, got) in enumerate(zip(expected, transactions)):
        where = f"sensor {sensor} init transaction {index}"
        if not got.get("complete"):
            errors.append(f"{where}: incomplete ({got.get('bits')} bits)")
            continue
        if got.get("rw") != want["rw"]:
            errors.append(f"{where}: rw={got.get('rw')} expected {want['rw']}")
        if got.get("mb") != want["mb"]:
            errors.append(f"{where}: MB={got.get('mb')} expected {want['mb']}")
        if got.get("addr") != want["addr"]:
            errors.append(
                f"{where}: addr=0x{got.get('addr', -1):02X} expected 0x{want['addr']:02X}"
            )
        data = list(got.get("data", []))
        if want["rw"] == 0 and data != want["data"]:
            errors.append(f"{where}: wrote {_hex(data)} expected {_hex(want['data'])}")
        if want["rw"] == 1 and len(data) != want["nbytes"]:
            errors.append(f"{where}: read {len(data)} bytes expected {want['nbytes']}")
    return errors


def split_transactions(sensor, transactions, table=DEFAULT_INIT_TABLE):
    """Split a plant's transactions into (init part, DATA reads, errors).

    After the init sequence every transaction must be a complete six-byte MB read from
    DATAX0: any other one is an error in these streaming tests.
    """
    count = len(expected_init_transactions(table))
    errors = check_init_transactions(sensor, transactions, table)
    reads = []
    for index, transaction in enumerate(transactions[count:], start=count):
        where = f"sensor {sensor} transaction {index} at {transaction.get('start_ns')} ns"
        ok = (
            transaction.get("complete")
            and _is_read(transaction)
            and transaction.get("mb") == 1
            and transaction.get("addr") == REG_DATAX0
            and len(transaction.get("data", [])) == SAMPLE_BYTES
        )
        if not ok:
            errors.append(
                f"{where}: not a six-byte MB read of 0x32 (rw={transaction.get('rw')}"
                f" mb={transaction.get('mb')} addr={transaction.get('addr')}"
                f" bytes={_hex(transaction.get('data', []))}"
                f" complete={transaction.get('complete')})"
            )
            continue
        reads.append(transaction)
    return transactions[:count], reads, errors


# -------------------------------------------------------------------------------------------------
# Frame contents (specification section 7)
# -------------------------------------------------------------------------------------------------


def assemble_axis(low: int, high: int) -> int:
    """{DATAx1, DATAx0[7:4]} as 12-bit two's complement, sign-extended to 16 bits (unsigned)."""
    raw = ((high & 0xFF) << 4) | ((low & 0xFF) >> 4)
    if raw & 0x800:
        raw -= 0x1000
    return raw & 0xFFFF


def signed16(value: int) -> int:
    return value - 0x10000 if value & 0x8000 else value


def flag_text(flags: int) -> str:
    names = [name for bit, name in FLAG_NAMES.items() if flags >> bit & 1]
    other = flags & ~sum(1 << bit for bit in FLAG_NAMES) & 0xFF
    if other:
        names.append(f"0x{other:02X}")
    return "|".join(names) if names else "-"


@dataclass
class ExpectedBeat:
    """One beat the model expects, with where it came from."""

    fields: dict
    read_start_ns: float
    read_end_ns: float
    rise_ns: float | None
    dropped: bool = False
    push_order: int = -1

    @property
    def value(self) -> int:
        return pkg_structs.pack("sample_beat_t", **self.fields)

    def describe(self) -> str:
        f = self.fields
        return (
            f"sensor {f['sensor']} seq {f['seq']} time 0x{f['timestamp']:08X}"
            f" flags {flag_text(f['flags'])}"
            f" x {signed16(f['x'])} y {signed16(f['y'])} z {signed16(f['z'])}"
            f" (read {self.read_start_ns:.0f}..{self.read_end_ns:.0f} ns)"
        )


def make_beat_fields(
    sensor, timestamp, seq, fmt, data, first=False, overrun=False, drop=False, polled=False
):
    """Fields of sample_beat_t for one read (data: the six bytes DATAX0..DATAZ1)."""
    flags = 0
    if drop:
        flags |= 1 << pkg_structs.FLAG_DROP
    if all(byte == 0xFF for byte in data):
        flags |= 1 << pkg_structs.FLAG_SUSPECT
    if polled:
        flags |= 1 << pkg_structs.FLAG_POLLED
    if overrun:
        flags |= 1 << pkg_structs.FLAG_OVERRUN
    if first:
        flags |= 1 << pkg_structs.FLAG_FIRST
    return dict(
        timestamp=timestamp & TIME_MASK,
        sensor=sensor,
        flags=flags,
        seq=seq & 0xFF,
        format=fmt,
        x=assemble_axis(data[0], data[1]),
        y=assemble_axis(data[2], data[3]),
        z=assemble_axis(data[4], data[5]),
        reserved_lo=0,
        reserved_hi=0,
    )


# -------------------------------------------------------------------------------------------------
# Sensor controller bookkeeping (specification section 6)
# -------------------------------------------------------------------------------------------------

# The grant precedes nCS falling by one cycle (the scheduler hands the request over in the
# cycle after the grant). An event this close to a grant could fall on either side of it.
GRANT_MARGIN_CYCLES = 4
# The controller enters RUN a few cycles after the last init readback ends (response, done).
RUN_ENTRY_CYCLES = 3
RUN_ENTRY_MARGIN_CYCLES = 6
# The engine's response is issued at the clock edge at which nCS rises (section 4.4), so it is
# valid in the cycle that edge starts; the owner's done_i follows in the next cycle (sections 9
# and 14.2). The stuck window is the 2H cycles after that one (section 6).
DONE_AFTER_NCS_RISE_CYCLES = 1


@dataclass
class Request:
    """A DATA read made pending by something other than a qualify pulse: the re-read."""

    qualify_ns: float  # start of the cycle in which it becomes pending
    stamp: int
    rise_ns: float | None = None


def stuck_window_held_high(pin_at_edge, start_cycle: int, response_cycle: int, cfg: Config, where: str):
    """Whether the stuck window after a DATA read counts for the re-read and STUCK: the
    synchronized INT high in every cycle from the read's grant to the window's end (section 6,
    "held high"). A window that sees INT low, or ends high after INT was seen low since the
    grant (a new rise, which the qualifier serves), does not count.

    start_cycle, response_cycle: the time-base cycles in which nCS fell and rose; pin_at_edge
    (cycle): the INT pin as the edge that starts that cycle takes it. The synchronizer shows the
    pin two cycles late; edges a few cycles beyond the grant and the window's end decide for
    sure, and a pin that changes closer to them is left to the design.
    """
    window = cfg.sclk_div
    sure_high = range(start_cycle - 2 - SYNC_STAGES, response_cycle + window + 2)
    sure_low = range(start_cycle + 1, response_cycle + window - 2)
    if all(pin_at_edge(edge) for edge in sure_high):
        return True
    if any(not pin_at_edge(edge) for edge in sure_low):
        return False
    raise ModelAmbiguity(f"{where}: INT changes at the grant or at the end of the stuck window")


def reread_due_cycle(response_cycle: int, cfg: Config, done_after=DONE_AFTER_NCS_RISE_CYCLES):
    """The stuck window's last cycle (d + 2H with done_i in cycle d): a window that ends with INT
    high makes the re-read pending there, with this cycle's time base as TIME (section 6)."""
    return response_cycle + done_after + cfg.sclk_div


def read_granted_in_window(pending_ns, next_start_ns, window_end: int, timebase: TimeBase, where: str):
    """Whether a DATA read of the sensor is granted during the stuck window, which then ends with
    no verdict (section 6): a read made pending by a qualify pulse since the last grant, and the
    sensor's next transfer starting as the window ends. Such a read is granted at the first cycle
    the engine takes one, inside the window when the bus is free; a read granted after the
    window waited for another sensor's transfer, hundreds of cycles.

    pending_ns: the qualify pulses since the read's grant; next_start_ns: the nCS fall of the
    sensor's next transfer (None: none in the record).
    """
    end_ns = timebase.edge_ns(window_end)
    margin_ns = GRANT_MARGIN_CYCLES * CLK_PERIOD_NS
    if any(abs(time_ns - end_ns) <= margin_ns for time_ns in pending_ns):
        raise ModelAmbiguity(f"{where}: INT qualifies as the stuck window ends")
    if next_start_ns is None or not any(time_ns < end_ns for time_ns in pending_ns):
        return False
    return timebase.cycle_at(next_start_ns) - window_end <= GRANT_MARGIN_CYCLES + SYNC_STAGES


def sensor_expected_beats(
    sensor, runs, init_transactions, reads, cfg: Config, table=DEFAULT_INIT_TABLE
):
    """Expected beats of one sensor, before the FIFO, and a list of errors.

    runs: the sensor's INT high runs (int_high_runs); reads: its DATA read transactions in
    order. Each read must have a qualified data-ready or a re-read pending at its grant; a
    pending data-ready left unread at the end is reported too. After each read the stuck
    window is judged from the runs: the first one that ends with INT held high since the
    read's grant gives a re-read, the one after that re-read STUCK, which this model does not
    follow (an error here).
    """
    errors = []
    period_ns = CLK_PERIOD_NS
    expected_init = len(expected_init_transactions(table))
    if len(init_transactions) < expected_init:
        return [], [f"sensor {sensor}: init did not finish"]
    run_entry_ns = init_transactions[-1]["end_ns"] + RUN_ENTRY_CYCLES * period_ns
    fmt = format_after_init(table)

    qualifies = []  # qualify pulses while in RUN
    pending = None  # dict(stamp, rise_ns, overrun)
    for run in runs:
        if not run.qualifies:
            continue
        margin_ns = RUN_ENTRY_MARGIN_CYCLES * period_ns
        if run.qualify_ns <= run_entry_ns - margin_ns:
            # Qualified during INIT: only its level counts, if still high on entry to RUN.
            low = run.level_low_ns
            if low is not None and abs(low - run_entry_ns) <= margin_ns:
                raise ModelAmbiguity(f"sensor {sensor}: INT level falls as RUN starts ({low} ns)")
            if low is None or low > run_entry_ns:
                pending = dict(stamp=run.stamp, rise_ns=run.rise_ns, overrun=False)
            continue
        # Qualifying after RUN starts, or so close to it that the level on entry and the
        # pulse give the same pending read.
        qualifies.append(run)
    qualifies = sorted(qualifies, key=lambda run: run.qualify_ns)
    margin_ns = GRANT_MARGIN_CYCLES * period_ns
    beats = []
    seq = 0
    position = 0

    def take(run, pending):
        overrun = pending is not None
        return dict(stamp=run.stamp, rise_ns=run.rise_ns, overrun=overrun)

    timebase = next((run.timebase for run in runs if run.timebase is not None), None)

    def pin_at_edge(cycle):
        return any(run.high_at_edge(cycle) for run in runs)

    reread_mark = False  # the last window ended with INT held high and gave a re-read
    for index, read in enumerate(reads):
        grant_ns = read["start_ns"] - period_ns
        # Qualify pulses clearly before this grant.
        while position < len(qualifies) and qualifies[position].qualify_ns < grant_ns - margin_ns:
            pending = take(qualifies[position], pending)
            position += 1
        # Pulses close to the grant: with nothing pending, the first one is the request that
        # was granted (a grant needs a request); otherwise the order cannot be told apart.
        near = []
        while position < len(qualifies) and qualifies[position].qualify_ns <= grant_ns + margin_ns:
            near.append(qualifies[position])
            position += 1
        if near and (pending is not None or len(near) > 1):
            raise ModelAmbiguity(
                f"sensor {sensor}: INT qualifies at {[run.qualify_ns for run in near]} ns, within"
                f" {GRANT_MARGIN_CYCLES} cycles of a grant at {grant_ns} ns with a read pending"
            )
        if near:
            pending = take(near[0], None)
        if pending is None:
            errors.append(
                f"sensor {sensor}: DATA read at {read['start_ns']} ns without a qualified"
                " data-ready pending"
            )
            stamp, rise_ns, overrun = 0, None, False
        else:
            stamp, rise_ns, overrun = pending["stamp"], pending["rise_ns"], pending["overrun"]
        pending = None
        fields = make_beat_fields(
            sensor, stamp, seq, fmt, list(read["data"]), first=(seq == 0), overrun=overrun
        )
        beats.append(
            ExpectedBeat(
                fields=fields,
                read_start_ns=read["start_ns"],
                read_end_ns=read["end_ns"],
                rise_ns=rise_ns,
            )
        )
        seq += 1
        if timebase is None:
            reread_mark = False  # INT never high: every window sees it low
            continue
        response = timebase.cycle_at(read["end_ns"])
        where = f"sensor {sensor} after the read ending at {read['end_ns']} ns"
        start = timebase.cycle_at(read["start_ns"])
        next_start = reads[index + 1]["start_ns"] if index + 1 < len(reads) else None
        since_grant = [run.qualify_ns for run in qualifies[position:]]
        window_end = reread_due_cycle(response, cfg)
        held_high = stuck_window_held_high(pin_at_edge, start, response, cfg, where)
        if not held_high and not reread_mark:
            continue  # the mark stays clear, with a verdict or without one
        if read_granted_in_window(since_grant, next_start, window_end, timebase, where):
            continue  # no verdict: that read takes the sample, the mark stays as it is
        if not held_high:
            reread_mark = False
            continue
        if reread_mark:
            errors.append(
                f"{where}: INT high through the stuck window after a re-read: STUCK and POLL,"
                " which this model does not follow"
            )
            return beats, errors
        reread_mark = True
        # Pending in the window's last cycle, stamped with that cycle's time base.
        reread = Request(timebase.edge_ns(window_end), timebase.value_of_cycle(window_end))
        close = [run.qualify_ns for run in qualifies[position:]]
        close = [time_ns for time_ns in close if abs(time_ns - reread.qualify_ns) <= margin_ns]
        if close:
            raise ModelAmbiguity(f"{where}: INT qualifies at {close[0]} ns, as the re-read is due")
        times = [run.qualify_ns for run in qualifies]
        qualifies.insert(bisect.bisect_right(times, reread.qualify_ns, lo=position), reread)
    for run in qualifies[position:]:
        pending = take(run, pending)
    if pending is not None:
        if pending["rise_ns"] is None:
            errors.append(f"sensor {sensor}: a re-read was never served")
        else:
            errors.append(
                f"sensor {sensor}: data-ready of INT rise at {pending['rise_ns']} ns was never read"
            )
    return beats, errors


def check_watchdog_quiet(sensor, runs, init_transactions, end_ns, cfg: Config):
    """This model does not follow a stale re-init: report a record that would reach the watchdog."""
    if not init_transactions:
        return []
    start = init_transactions[-1]["end_ns"]
    pulses = [run.qualify_ns for run in runs if run.qualifies and run.qualify_ns > start]
    marks = [start] + pulses + [end_ns]
    longest = max(later - earlier for earlier, later in zip(marks, marks[1:]))
    limit = (cfg.watchdog_cycles - 50) * CLK_PERIOD_NS
    if longest >= limit:
        return [
            f"sensor {sensor}: {longest / CLK_PERIOD_NS:.0f} cycles without data-ready,"
            " the watchdog would fire"
        ]
    return []


# -------------------------------------------------------------------------------------------------
# Stream FIFO (specification section 8)
# -------------------------------------------------------------------------------------------------


class ReadyWave:
    """tready as sampled at each rising clock edge, from its recorded changes.

    A change recorded at time t is seen from the first edge strictly after t.
    """

    def __init__(self, changes, initial_level, timebase: TimeBase):
        self.timebase = timebase
        self.edges = []  # edge index from which the level holds
        self.levels = []
        self.edges.append(-(1 << 62))
        self.levels.append(1 if initial_level else 0)
        for time_ns, level in changes:
            edge = timebase.edge_index_ps(to_ps(time_ns)) + 1
            level = 1 if level else 0
            if self.edges[-1] == edge:
                self.levels[-1] = level
            elif self.levels[-1] != level:
                self.edges.append(edge)
                self.levels.append(level)

    def level(self, edge: int) -> int:
        return self.levels[bisect.bisect_right(self.edges, edge) - 1]

    def next_high(self, edge: int) -> int:
        """First edge at or after edge where tready is sampled high."""
        position = bisect.bisect_right(self.edges, edge) - 1
        if self.levels[position]:
            return edge
        for later in range(position + 1, len(self.edges)):
            if self.levels[later]:
                return self.edges[later]
        return 1 << 62


def fifo_drops(push_edges, ready: ReadyWave, depth: int, visible_delay: int):
    """Which pushes a FIFO of `depth` beats drops, given the push edges in order.

    A beat pushed at edge p can leave at edge p + 1 + visible_delay at the earliest, one beat
    per edge while tready is high. A push meeting `depth` beats is dropped, even if a beat
    leaves at that same edge.
    """
    dropped = []
    held = []  # push edges of the beats inside
    last_pop = -(1 << 62)
    for push in push_edges:
        # Pops strictly before this push.
        while held:
            candidate = ready.next_high(max(last_pop + 1, held[0] + 1 + visible_delay))
            if candidate >= push:
                break
            held.pop(0)
            last_pop = candidate
        if len(held) >= depth:
            dropped.append(True)
        else:
            held.append(push)
            dropped.append(False)
    return dropped


# The frame reaches the FIFO a few cycles after nCS rises (response, scheduler, frame builder).
PUSH_DELAY_RANGE = range(1, 9)
VISIBLE_DELAY_RANGE = range(0, 3)


def apply_fifo(beats_in_push_order, ready: ReadyWave, cfg: Config):
    """Mark dropped beats and set DROP on the first beat entering after a drop.

    The exact cycles from nCS rising to the push, and from the push to tvalid, belong to
    the design; the model tries the plausible ones and insists they agree.
    """
    timebase = ready.timebase
    end_edges = [timebase.edge_index_ps(to_ps(beat.read_end_ns)) for beat in beats_in_push_order]
    outcome = None
    for push_delay in PUSH_DELAY_RANGE:
        for visible_delay in VISIBLE_DELAY_RANGE:
            pushes = [edge + push_delay for edge in end_edges]
            result = fifo_drops(pushes, ready, cfg.fifo_depth, visible_delay)
            if outcome is None:
                outcome = result
            elif result != outcome:
                changed = [index for index, (a, b) in enumerate(zip(outcome, result)) if a != b]
                beat = beats_in_push_order[changed[0]]
                raise ModelAmbiguity(
                    f"FIFO drop of {beat.describe()} depends on the design's exact push latency;"
                    " move the tready change away from frame arrivals"
                )
    dropped_since = False
    for order, (beat, dropped) in enumerate(zip(beats_in_push_order, outcome or [])):
        beat.push_order = order
        beat.dropped = dropped
        if dropped:
            dropped_since = True
            continue
        if dropped_since:
            beat.fields["flags"] |= 1 << pkg_structs.FLAG_DROP
            dropped_since = False
    return outcome or []


# -------------------------------------------------------------------------------------------------
# Whole-block expectation
# -------------------------------------------------------------------------------------------------


@dataclass
class Expectation:
    beats: dict  # sensor -> list[ExpectedBeat] (dropped ones included, marked)
    errors: list
    runs: dict  # sensor -> list[HighRun]
    reads: dict  # sensor -> list of DATA read transactions

    def kept(self, sensor):
        return [beat for beat in self.beats.get(sensor, []) if not beat.dropped]

    def dropped(self, sensor=None):
        sensors = self.beats if sensor is None else [sensor]
        return [beat for s in sensors for beat in self.beats.get(s, []) if beat.dropped]


def expect(
    cfg: Config,
    timebase: TimeBase,
    int_changes,
    plant_transactions,
    end_ns,
    ready_changes=(),
    ready_initial=1,
    table=DEFAULT_INIT_TABLE,
    check_watchdog=True,
) -> Expectation:
    """Expected stream of the whole block.

    int_changes: sensor -> [(time_ns, level)] of each INT pin; plant_transactions:
    sensor -> the plant's transaction list; ready_changes: [(time_ns, level)] of tready.
    """
    errors = []
    beats = {}
    runs = {}
    reads = {}
    for sensor in range(cfg.num_sensors):
        runs[sensor] = int_high_runs(sensor, int_changes.get(sensor, []), timebase, cfg, end_ns)
        init_part, data_reads, split_errors = split_transactions(
            sensor, plant_transactions[sensor], table
        )
        errors += split_errors
        reads[sensor] = data_reads
        sensor_beats, sensor_errors = sensor_expected_beats(
            sensor, runs[sensor], init_part, data_reads, cfg, table
        )
        errors += sensor_errors
        if check_watchdog:
            errors += check_watchdog_quiet(sensor, runs[sensor], init_part, end_ns, cfg)
        beats[sensor] = sensor_beats
    in_push_order = sorted(
        (beat for sensor_beats in beats.values() for beat in sensor_beats),
        key=lambda beat: beat.read_end_ns,
    )
    ready = ReadyWave(ready_changes, ready_initial, timebase)
    apply_fifo(in_push_order, ready, cfg)
    return Expectation(beats=beats, errors=errors, runs=runs, reads=reads)


def data_round_robin_order(last_granted: int, pending, num_sensors: int):
    """Grant order of DATA requests pending together: round-robin after the last one granted."""
    order = []
    for step in range(1, num_sensors + 1):
        sensor = (last_granted + step) % num_sensors
        if sensor in pending:
            order.append(sensor)
    return order


# Section 9: a MAINT request that has waited this many cycles is granted before DATA.
MAINT_AGE_CYCLES = 15_625


def aged_maint_accesses(num_sensors: int, t_data: int, t_maint: int) -> int:
    """Section 3.1: k = 1 + floor((N - 1) x T_DATA / (15,625 - T_MAINT)), the MAINT accesses
    the aging lets in between a read and its re-read; T_DATA and T_MAINT are bus times from one
    grant to the next (the I2C sequencer's specification, section 10, takes its own)."""
    return 1 + (num_sensors - 1) * t_data // (MAINT_AGE_CYCLES - t_maint)


def bus_budget(num_sensors: int, t_data: int, t_maint: int) -> int:
    """Section 3.1: B = (N + 1) x T_DATA + k x T_MAINT, the longest time from a read's nCS fall
    to its re-read's nCS rise; a configuration is legal only where every sample period is
    longer."""
    return (num_sensors + 1) * t_data + aged_maint_accesses(num_sensors, t_data, t_maint) * t_maint


# -------------------------------------------------------------------------------------------------
# Scoreboard
# -------------------------------------------------------------------------------------------------


@dataclass
class ReceivedBeat:
    value: int
    time_ns: float
    nbytes: int = 16

    @property
    def fields(self) -> dict:
        return pkg_structs.unpack("sample_beat_t", self.value)


@dataclass
class Scoreboard:
    """Collects every beat from the AXI4-Stream sink and compares them with the model.

    Beats are matched per sensor in arrival order; every field is compared. At the end
    nothing the model expects may be missing and nothing else may have arrived.
    """

    num_sensors: int
    log: object = None
    received: list = field(default_factory=list)
    mismatches: list = field(default_factory=list)
    max_report: int = 40

    def receive(self, value: int, time_ns: float, nbytes: int = 16):
        self.received.append(ReceivedBeat(value=int(value), time_ns=time_ns, nbytes=nbytes))

    def receive_frame(self, frame, time_ns: float):
        """One cocotbext-axi AxiStreamFrame (byte lanes, lane 0 least significant)."""
        data = bytes(frame.tdata)
        self.receive(int.from_bytes(data, "little"), time_ns, len(data))

    async def collect(self, sink, time_of):
        """Coroutine: take every frame from the sink for ever. time_of(frame) gives its time."""
        while True:
            frame = await sink.recv()
            self.receive_frame(frame, time_of(frame))

    def by_sensor(self):
        result = {}
        for beat in self.received:
            result.setdefault(beat.fields["sensor"], []).append(beat)
        return result

    def compare(self, expectation: Expectation):
        """Compare the received beats with the kept expected beats; return the mismatches."""
        mismatches = list(expectation.errors)
        received = self.by_sensor()
        for beat in self.received:
            if beat.nbytes != 16:
                mismatches.append(
                    f"beat at {beat.time_ns} ns: packet of {beat.nbytes} bytes"
                    " (tlast not on every beat)"
                )
        for sensor in sorted(set(received) | set(expectation.beats)):
            got = received.get(sensor, [])
            want = expectation.kept(sensor) if sensor < self.num_sensors else []
            for index, (expected, actual) in enumerate(zip(want, got)):
                actual_fields = actual.fields
                for name in BEAT_FIELDS:
                    if actual_fields[name] != expected.fields[name]:
                        mismatches.append(
                            f"sensor {sensor} beat {index} at {actual.time_ns:.0f} ns: {name} "
                            f"{_field_text(name, actual_fields[name])}"
                            f" expected {_field_text(name, expected.fields[name])}"
                            f" [expected {expected.describe()}]"
                        )
            for expected in want[len(got):]:
                mismatches.append(f"missing beat: {expected.describe()}")
            for actual in got[len(want):]:
                mismatches.append(
                    f"unexpected beat at {actual.time_ns:.0f} ns: {_describe_fields(actual.fields)}"
                )
        self.mismatches = mismatches
        return mismatches

    def check(self, expectation: Expectation):
        mismatches = self.compare(expectation)
        if mismatches:
            shown = mismatches[: self.max_report]
            more = len(mismatches) - len(shown)
            text = "\n  ".join(shown) + (f"\n  ... and {more} more" if more else "")
            raise AssertionError(f"scoreboard: {len(mismatches)} mismatch(es):\n  {text}")
        kept = sum(len(expectation.kept(sensor)) for sensor in expectation.beats)
        if self.log is not None:
            self.log.info(
                "scoreboard: %d beats equal to the model, %d dropped as expected",
                kept,
                len(expectation.dropped()),
            )
        return kept


def _field_text(name, value):
    if name == "flags":
        return f"{flag_text(value)} (0x{value:02X})"
    if name == "timestamp":
        return f"0x{value:08X}"
    if name in ("x", "y", "z"):
        return f"{signed16(value)} (0x{value:04X})"
    return str(value)


def _describe_fields(fields):
    return (
        f"sensor {fields['sensor']} seq {fields['seq']} time 0x{fields['timestamp']:08X}"
        f" flags {flag_text(fields['flags'])} format 0x{fields['format']:02X}"
        f" x {signed16(fields['x'])} y {signed16(fields['y'])} z {signed16(fields['z'])}"
    )


def _hex(values):
    return "[" + " ".join(f"{value:02X}" for value in values) + "]"
