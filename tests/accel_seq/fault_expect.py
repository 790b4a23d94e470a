"""Expected behaviour of one sensor through the faults of the specification, section 11.

Built on the transaction model (model.py): the same time base, INT high runs, beat fields,
FIFO rule and margins, extended with what the streaming model leaves out: init attempts with
readback mismatches and FAILED, the watchdog and its re-init, the re-read after a stuck window
that ends with INT high, stuck INT with timed polling and the return to RUN, restarts (REINIT,
apply) and the end of an epoch at a reset. Inputs are what the bench drove or observed on the
pins, as in model.py: INT waveforms and plant transactions.
"""

from __future__ import annotations

import bisect
from dataclasses import dataclass, field

import model
import pkg_structs

CLK_NS = model.CLK_PERIOD_NS
SYNC_STAGES = model.SYNC_STAGES
TIME_MASK = model.TIME_MASK
INIT_RETRIES = 3  # package: InitRetries
INIT_ATTEMPTS = 1 + INIT_RETRIES  # the first attempt and the retries
POLL_PERIOD_DEFAULT = 15625  # package: PollPeriodDefault
SAMPLE_READ_BYTES = model.SAMPLE_BYTES
REG_DATAX0 = model.REG_DATAX0
REG_DATA_FORMAT = model.REG_DATA_FORMAT

# A read that ends this close before a reset may or may not have reached the stream
# (response, frame builder, FIFO and the AXI4-Stream handshake take a few cycles).
OPTIONAL_BEAT_CYCLES = 16
# Events whose exact cycle belongs to the design (watchdog expiry, stale event, restart)
# are judged with this margin; stimulus closer than that is a model ambiguity.
EVENT_MARGIN_CYCLES = 4
# POLL is entered when the stuck window of 2H cycles after the response ends; the response,
# the done pulse and the window start are placed by the design within this many cycles.
POLL_ENTRY_SLACK_CYCLES = 5
# A pending request is served within this many cycles more than the longest bus wait.
BUS_SLACK_CYCLES = 40
# DATA reads of a stuck INT line in RUN before POLL: the read, then its re-read, whose window
# ends with INT high too (specification section 6).
READS_BEFORE_STUCK = 2

STATE_NAMES = {
    pkg_structs.STATE_DISABLED: "DISABLED",
    pkg_structs.STATE_INIT: "INIT",
    pkg_structs.STATE_RUN: "RUN",
    pkg_structs.STATE_POLL: "POLL",
    pkg_structs.STATE_FAILED: "FAILED",
}


def bus_wait_cycles(cfg: model.Config) -> int:
    """Longest wait of a request for the bus: every other sensor's read and one MAINT access."""
    return (
        cfg.num_sensors * (cfg.sample_read_cycles() + cfg.gap_cycles())
        + cfg.one_byte_cycles()
        + cfg.gap_cycles()
        + BUS_SLACK_CYCLES
    )


def is_data_read(transaction) -> bool:
    """A complete six-byte auto-incrementing read from DATAX0."""
    return (
        bool(transaction.get("complete"))
        and transaction.get("rw") == 1
        and transaction.get("mb") == 1
        and transaction.get("addr") == REG_DATAX0
        and len(transaction.get("data", [])) == SAMPLE_READ_BYTES
    )


def enabled_entries(table):
    return [entry for entry in table if getattr(entry, "enable", True)]


@dataclass(frozen=True)
class TableEntry(model.InitEntry):
    """An init table entry with its ENABLE bit (model.InitEntry lists enabled entries only)."""

    enable: bool = True

    def register_value(self) -> int:
        """INIT_ENTRY register: [31] ENABLE, [21:16] ADDR, [15:8] MASK, [7:0] DATA."""
        return (int(self.enable) << 31) | ((self.addr & 0x3F) << 16) | ((self.mask & 0xFF) << 8) | (self.data & 0xFF)


@dataclass
class Restart:
    """A restart of the sensor (REINIT, or an apply that changed its table or enabled it).

    It takes effect between earliest_ns (the register write issued) and latest_ns (write
    answered, or apply done); table is the active table from then on (None: unchanged).
    kind "disable" is an apply that cleared the sensor's ENABLE bit: DISABLED, no request, the
    table taken up for the next enable (section 10).
    """

    earliest_ns: float
    latest_ns: float
    table: tuple | None = None
    kind: str = "reinit"


@dataclass
class FaultBeat(model.ExpectedBeat):
    """An expected beat; POLLED beats carry their poll segment and expiry number."""

    poll_segment: int | None = None
    poll_index: int = 0
    optional: bool = False


@dataclass
class PollSegment:
    """One stay in POLL: its first poll instant lies in [first_lo, first_hi] (time base cycles)."""

    entry_ns: float
    first_lo: int
    first_hi: int
    nominal_first: int
    end_ns: float | None = None


class PinWave:
    """An INT pin's level over time from its recorded changes (a change at an edge is seen after it)."""

    def __init__(self, changes, initial=0):
        self.initial = 1 if initial else 0
        self.times = []
        self.levels = []
        level = self.initial
        for time_ns, new_level in changes:
            new_level = 1 if new_level else 0
            if new_level != level:
                self.times.append(time_ns)
                self.levels.append(new_level)
                level = new_level

    def level_at(self, time_ns):
        index = bisect.bisect_right(self.times, time_ns) - 1
        return self.initial if index < 0 else self.levels[index]

    def at_edge(self, timebase: model.TimeBase, cycle: int) -> int:
        """Pin value taken by the rising edge that starts time-base cycle `cycle`."""
        return self.level_at(timebase.edge_ns(cycle) - 1e-3)

    def changes_after(self, time_ns):
        start = bisect.bisect_right(self.times, time_ns)
        return list(zip(self.times[start:], self.levels[start:]))


class SensorTimeline:
    """One sensor through one reset epoch, from its pins and its plant's transactions.

    run() walks the transactions in order and, between them, the timed events of the
    specification (section 6): qualify pulses, restarts, the watchdog, re-reads, poll instants
    and the return from POLL to RUN. It gives the expected beats (before the FIFO), the errors
    found in the transfers themselves, the events and the state history.
    """

    # Cycles from the cycle in which a DATA read's transaction ends (nCS rises: the response)
    # to the owner's done_i; the stuck window follows done_i.
    DONE_AFTER_END_CYCLES = model.DONE_AFTER_NCS_RISE_CYCLES

    def __init__(
        self,
        sensor,
        cfg: model.Config,
        timebase: model.TimeBase,
        table=model.DEFAULT_INIT_TABLE,
        poll_period=POLL_PERIOD_DEFAULT,
        force_poll=False,
        restarts=(),
        start_ns=None,
        init_wait_cycles=None,
    ):
        if poll_period >= cfg.watchdog_cycles:
            raise model.ModelAmbiguity(
                "POLL_PERIOD at or above WATCHDOG_CYCLES: the specification does not say when the"
                " watchdog starts counting in POLL"
            )
        self.sensor = sensor
        self.cfg = cfg
        self.timebase = timebase
        self.table = tuple(table)
        self.poll_period = poll_period
        self.force_poll = force_poll
        self.restarts = sorted(restarts, key=lambda restart: restart.earliest_ns)
        self.start_ns = timebase.zero_edge_ns if start_ns is None else start_ns
        # Longest wait of the first init access after a restart (None: bus_wait_cycles). With
        # DATA reads pending at every grant a MAINT request waits until it has aged (section 9).
        self.init_wait_cycles = init_wait_cycles
        self.beats: list[FaultBeat] = []
        self.errors: list[str] = []
        self.events: list[tuple[str, float]] = []
        self.history: list[tuple[float, int]] = []
        self.poll_segments: list[PollSegment] = []
        self.grants: list[float] = []  # nCS fall of every DATA read (SAMPLES counts these)
        self.attempt_history: list[tuple[float, int]] = []
        self.format_history: list[tuple[float, int]] = [(self.start_ns, 0)]
        self.current_restart = None
        self.broken = False
        self.state = pkg_structs.STATE_INIT
        self.attempts = 0

    # ---------------------------------------------------------------------------------------------

    def cycle(self, time_ns) -> int:
        return self.timebase.cycle_at(time_ns)

    @staticmethod
    def ns(cycles) -> float:
        return cycles * CLK_NS

    def _where(self, time_ns):
        return f"sensor {self.sensor} at {time_ns:.0f} ns"

    def _error(self, time_ns, text):
        self.errors.append(f"{self._where(time_ns)}: {text}")

    def _set_state(self, time_ns, state):
        self.state = state
        self.history.append((time_ns, state))

    def _set_attempts(self, time_ns, attempts):
        self.attempts = attempts
        self.attempt_history.append((time_ns, attempts))

    def _enter_init(self, time_ns, reason, table=None):
        if table is not None:
            self.table = tuple(table)
        self.entries = enabled_entries(self.table)
        self.entry_index = 0
        self.phase_write = True
        self._set_attempts(time_ns, 0)
        self.pending = None
        self._clear_reread()
        self.init_reason = (reason, time_ns)
        self.init_first_seen = False
        self._set_state(time_ns, pkg_structs.STATE_INIT)

    # ---------------------------------------------------------------------------------------------

    def run(self, int_changes, transactions, end_ns, cut_ns=None):
        """Walk the epoch. cut_ns: the reset that ended it (None: the record ends at end_ns)."""
        cfg = self.cfg
        self.cut_ns = cut_ns
        self.end_ns = cut_ns if cut_ns is not None else end_ns
        self.pin = PinWave(int_changes)
        self.runs = [
            run
            for run in model.int_high_runs(self.sensor, int_changes, self.timebase, cfg, self.end_ns)
            if run.qualifies
        ]
        self.runs.sort(key=lambda run: run.qualify_ns)
        self.qualify_index = 0
        self.restart_index = 0
        self.seq = 0
        self.fmt = 0
        self.first_pending = False
        self.watchdog_ns = None
        self.poll = None  # dict(segment, next_index, next_ns, return_ns)
        self.reread_mark = False  # the last stuck window ended with INT held high: a re-read was made
        self.reread_due = None  # time-base cycle of a re-read not yet pending
        self.next_start_ns = None
        self._enter_init(self.start_ns, "reset")
        ordered = sorted(transactions, key=lambda transaction: transaction["start_ns"])
        for index, transaction in enumerate(ordered):
            if self.broken:
                break
            # The next transfer's start: a DATA read granted during a stuck window ends it.
            self.next_start_ns = ordered[index + 1]["start_ns"] if index + 1 < len(ordered) else None
            if cut_ns is not None and transaction["start_ns"] >= cut_ns:
                self._error(transaction["start_ns"], "transaction after the reset in this epoch's record")
                break
            grant_ns = transaction["start_ns"] - CLK_NS
            self._advance(grant_ns)
            self._check_restart_window(transaction)
            cut = cut_ns is not None and transaction["end_ns"] >= cut_ns - 1e-3
            self._transaction(transaction, cut)
            if cut:
                break
        if not self.broken:
            self._advance(self.end_ns)
            if cut_ns is None:
                self._check_end()
        return self

    # ---------------------------------------------------------------------------------------------
    # Timed events
    # ---------------------------------------------------------------------------------------------

    def _next_event(self):
        candidates = []
        if self.qualify_index < len(self.runs):
            candidates.append((self.runs[self.qualify_index].qualify_ns, 0, "qualify"))
        if self.restart_index < len(self.restarts):
            candidates.append((self.restarts[self.restart_index].earliest_ns, 1, "restart"))
        if self.state == pkg_structs.STATE_RUN and self.watchdog_ns is not None:
            candidates.append((self.watchdog_ns, 2, "watchdog"))
        if self.state == pkg_structs.STATE_RUN and self.reread_due is not None:
            candidates.append((self.timebase.edge_ns(self.reread_due), 5, "reread"))
        if self.state == pkg_structs.STATE_POLL and self.poll is not None:
            candidates.append((self.poll["next_ns"], 3, "expiry"))
            if self.poll["return_ns"] is not None:
                candidates.append((self.poll["return_ns"], 4, "return"))
        return min(candidates) if candidates else None

    def _advance(self, until_ns):
        while not self.broken:
            event = self._next_event()
            if event is None or event[0] >= until_ns:
                return
            time_ns, _, kind = event
            getattr(self, f"_on_{kind}")(time_ns)

    def _on_qualify(self, time_ns):
        run = self.runs[self.qualify_index]
        self.qualify_index += 1
        if self.state != pkg_structs.STATE_RUN:
            return  # outside RUN only the qualified level counts, judged when RUN starts
        overrun = self.pending is not None
        self.pending = dict(stamp=run.stamp, rise_ns=run.rise_ns, overrun=overrun, polled=False, since_ns=time_ns)
        self.watchdog_ns = time_ns + self.ns(self.cfg.watchdog_cycles)

    def _on_restart(self, time_ns):
        restart = self.restarts[self.restart_index]
        self.restart_index += 1
        self.events.append((restart.kind, time_ns))
        self.watchdog_ns = None
        if self.poll is not None:
            self.poll_segments[self.poll["segment"]].end_ns = time_ns
        self.poll = None
        self.current_restart = restart
        if restart.kind == "disable":
            self._disable(time_ns, restart.table)
            return
        self._enter_init(time_ns, restart.kind, restart.table)
        if not self.entries:
            self._init_without_entries(restart.earliest_ns, restart.latest_ns)

    def _disable(self, time_ns, table):
        """ENABLE off: any request withdrawn, no transfer until an apply enables the sensor again."""
        if table is not None:
            self.table = tuple(table)
        self.pending = None
        self._clear_reread()
        self._set_state(time_ns, pkg_structs.STATE_DISABLED)

    def _on_watchdog(self, time_ns):
        margin = self.ns(EVENT_MARGIN_CYCLES)
        for run in self.runs:
            if abs(run.qualify_ns - time_ns) <= margin:
                raise model.ModelAmbiguity(
                    f"{self._where(time_ns)}: INT qualifies at {run.qualify_ns} ns, as the watchdog expires"
                )
        if self.pending is not None:
            raise model.ModelAmbiguity(f"{self._where(time_ns)}: a read pending for WATCHDOG_CYCLES")
        self.watchdog_ns = None
        self.events.append(("stale", time_ns))
        self._enter_init(time_ns, "stale")
        if not self.entries:
            self._init_without_entries(time_ns, time_ns)

    def _on_expiry(self, time_ns):
        poll = self.poll
        index = poll["next_index"]
        segment = self.poll_segments[poll["segment"]]
        stamp = segment.nominal_first + (index - 1) * self.poll_period
        overrun = self.pending is not None
        self.pending = dict(
            stamp=stamp,
            rise_ns=None,
            overrun=overrun,
            polled=True,
            since_ns=time_ns,
            segment=poll["segment"],
            index=index,
        )
        poll["next_index"] = index + 1
        poll["next_ns"] = self.timebase.edge_ns(segment.nominal_first + index * self.poll_period)
        self.events.append(("poll", time_ns))

    def _on_reread(self, time_ns):
        """The stuck window's last cycle with INT held high: a DATA read pending as after a new
        data-ready, TIME the time base of that cycle, no flag of its own, the watchdog not
        restarted (section 6)."""
        due = self.reread_due
        self.reread_due = None
        margin = self.ns(model.GRANT_MARGIN_CYCLES)
        close = [run.qualify_ns for run in self.runs if abs(run.qualify_ns - time_ns) <= margin]
        if close:
            raise model.ModelAmbiguity(f"{self._where(time_ns)}: INT qualifies at {close[0]} ns, as the re-read is due")
        overrun = self.pending is not None
        self.pending = dict(
            stamp=self.timebase.value_of_cycle(due), rise_ns=None, overrun=overrun, polled=False, since_ns=time_ns
        )
        self.events.append(("reread", time_ns))

    def _clear_reread(self):
        """Entering RUN or POLL and starting INIT clear the re-read mark (section 6)."""
        self.reread_mark = False
        self.reread_due = None

    def _on_return(self, time_ns):
        if self.pending is not None:
            raise model.ModelAmbiguity(f"{self._where(time_ns)}: a poll read pending as POLL returns to RUN")
        self.poll_segments[self.poll["segment"]].end_ns = time_ns
        self.poll = None
        self.events.append(("run", time_ns))
        self._set_state(time_ns, pkg_structs.STATE_RUN)
        self._clear_reread()
        self.watchdog_ns = time_ns + self.ns(self.cfg.watchdog_cycles)
        # The pin is low here (that is what ended POLL): no read is pending on entry.

    # ---------------------------------------------------------------------------------------------
    # POLL entry and exit
    # ---------------------------------------------------------------------------------------------

    def _poll_slack_cycles(self):
        segment = self.poll_segments[self.poll["segment"]]
        return segment.first_hi - segment.first_lo + 2

    def _enter_poll(self, response_ns, entry_lo, entry_hi, reason):
        period = self.poll_period
        nominal_entry = (entry_lo + entry_hi) // 2
        segment = PollSegment(
            entry_ns=self.timebase.edge_ns(nominal_entry),
            first_lo=entry_lo + period - 1,
            first_hi=entry_hi + period + 1,
            nominal_first=nominal_entry + period,
        )
        self.poll_segments.append(segment)
        self.poll = dict(
            segment=len(self.poll_segments) - 1,
            next_index=1,
            next_ns=self.timebase.edge_ns(segment.nominal_first),
            return_ns=None,
        )
        self.watchdog_ns = None
        self._clear_reread()
        self._set_state(self.timebase.edge_ns(nominal_entry), pkg_structs.STATE_POLL)
        self.events.append((reason, response_ns))
        if not self.force_poll:
            self.poll["return_ns"] = self._find_return(self.timebase.edge_ns(entry_lo), self.timebase.edge_ns(entry_hi))

    def _find_return(self, entry_lo_ns, entry_hi_ns):
        """When POLL returns to RUN: once the pin is seen low for glitch_cycles consecutive cycles."""
        cfg = self.cfg
        timebase = self.timebase
        margin = self.ns(3)
        if not self.pin.level_at(entry_lo_ns - margin):
            raise model.ModelAmbiguity(f"{self._where(entry_lo_ns)}: INT already low as POLL starts")
        changes = self.pin.changes_after(entry_lo_ns - margin)
        for position, (time_ns, level) in enumerate(changes):
            if level:
                continue
            if time_ns <= entry_hi_ns + margin:
                raise model.ModelAmbiguity(f"{self._where(time_ns)}: INT falls as POLL starts")
            rise_ns = changes[position + 1][0] if position + 1 < len(changes) else None
            rise_edge = timebase.edge_index_ps(model.to_ps(rise_ns)) if rise_ns is not None else 1 << 40
            low_samples = rise_edge - timebase.edge_index_ps(model.to_ps(time_ns))
            if low_samples >= cfg.glitch_cycles + 1:
                first_low = timebase.cycle_at(time_ns) + 1
                return_ns = timebase.edge_ns(first_low + SYNC_STAGES + cfg.glitch_cycles)
                self._check_return_clear(time_ns, return_ns)
                return return_ns
            if low_samples >= cfg.glitch_cycles - 1:
                raise model.ModelAmbiguity(
                    f"{self._where(time_ns)}: INT low for {low_samples} samples in POLL, at the glitch_cycles limit"
                )
        return None

    def _check_return_clear(self, fall_ns, return_ns):
        """No poll instant close to the return: the specification does not order the two."""
        segment = self.poll_segments[self.poll["segment"]]
        slack = self._poll_slack_cycles() + EVENT_MARGIN_CYCLES
        fall_cycle = self.cycle(fall_ns)
        return_cycle = self.cycle(return_ns)
        base = (fall_cycle - segment.nominal_first) // self.poll_period
        for step in range(-1, 2):
            instant = segment.nominal_first + (base + step) * self.poll_period
            if fall_cycle - slack <= instant <= return_cycle + slack:
                raise model.ModelAmbiguity(
                    f"{self._where(fall_ns)}: a poll instant (cycle {instant}) falls while POLL returns to RUN"
                )

    # ---------------------------------------------------------------------------------------------
    # Transactions
    # ---------------------------------------------------------------------------------------------

    def _check_restart_window(self, transaction):
        start = transaction["start_ns"]
        for restart in self.restarts:
            if start < restart.earliest_ns < transaction["end_ns"]:
                raise model.ModelAmbiguity(f"{self._where(start)}: a restart arrives while a transfer runs")
            if restart.earliest_ns <= start <= restart.latest_ns + CLK_NS:
                # A restart into a table without entries enters RUN at once: the read that the
                # qualified level made pending may start inside the restart's window.
                entered_run = self.state == pkg_structs.STATE_RUN and self.history[-1][0] >= restart.earliest_ns
                if entered_run and not self.entries:
                    continue
                if self.state != pkg_structs.STATE_INIT or self.entry_index != 0 or not self.phase_write:
                    raise model.ModelAmbiguity(
                        f"{self._where(start)}: a transfer starts inside a restart window"
                        f" ({restart.earliest_ns:.0f}..{restart.latest_ns:.0f} ns)"
                    )

    def _transaction(self, transaction, cut):
        state = self.state
        if state == pkg_structs.STATE_INIT:
            self._init_transaction(transaction, cut)
        elif state in (pkg_structs.STATE_RUN, pkg_structs.STATE_POLL):
            self._data_transaction(transaction, cut)
        else:
            self._error(transaction["start_ns"], f"transfer while {STATE_NAMES[state]}: {describe(transaction)}")
            self.broken = True

    def _init_transaction(self, transaction, cut):
        start = transaction["start_ns"]
        if not self.entries:
            raise model.ModelAmbiguity(f"{self._where(start)}: an init table without enabled entries")
        entry = self.entries[self.entry_index]
        if not self.init_first_seen:
            self.init_first_seen = True
            self._check_init_start(start)
        want_rw = 0 if self.phase_write else 1
        what = (
            f"init attempt {self.attempts + 1} entry {self.entry_index}"
            f" ({'write' if self.phase_write else 'readback'} of 0x{entry.addr:02X})"
        )
        if cut:
            # Only the bits on the wire before the reset can be judged.
            if transaction.get("rw") not in (None, want_rw) or transaction.get("addr") not in (None, entry.addr):
                self._error(start, f"{what} expected, reset cut {describe(transaction)}")
            return
        ok = (
            transaction.get("complete")
            and transaction.get("rw") == want_rw
            and transaction.get("mb") == 0
            and transaction.get("addr") == entry.addr
            and len(transaction.get("data", [])) == 1
        )
        if ok and self.phase_write and list(transaction["data"]) != [entry.data]:
            ok = False
        if not ok:
            self._error(start, f"{what} expected, got {describe(transaction)}")
            self.broken = True
            return
        if self.phase_write:
            self.phase_write = False
            return
        self.phase_write = True
        value = transaction["data"][0]
        end = transaction["end_ns"]
        if (value ^ entry.data) & entry.mask == 0:
            if entry.addr == REG_DATA_FORMAT:
                self.fmt = entry.data
                self.format_history.append((end, self.fmt))
            self.entry_index += 1
            if self.entry_index == len(self.entries):
                self._init_done(end)
            return
        self.events.append(("mismatch", end))
        self._set_attempts(end, self.attempts + 1)
        self.entry_index = 0
        if self.attempts >= INIT_ATTEMPTS:
            self.events.append(("failed", end))
            self._set_state(end, pkg_structs.STATE_FAILED)

    def _check_init_start(self, start):
        reason, since = self.init_reason
        cfg = self.cfg
        wait = self.ns(bus_wait_cycles(cfg))
        if reason == "stale":
            if start < since - self.ns(EVENT_MARGIN_CYCLES):
                self._error(start, f"init restarted before the watchdog expired ({since:.0f} ns)")
            if start > since + wait:
                self._error(start, f"init restarted {(start - since) / CLK_NS:.0f} cycles after the watchdog expired")
        elif reason == "reset":
            # MAINT is round-robin: every sensor's first write comes within one access of each.
            cycles = cfg.gap_cycles() + cfg.num_sensors * (cfg.one_byte_cycles() + cfg.gap_cycles()) + 20
            if start > since + self.ns(cycles):
                self._error(start, f"first init write {(start - since) / CLK_NS:.0f} cycles after the reset")
        elif self.current_restart is not None:
            latest = self.current_restart.latest_ns
            if self.init_wait_cycles is not None:
                wait = self.ns(self.init_wait_cycles)
            if start > latest + wait:
                self._error(start, f"init started {(start - latest) / CLK_NS:.0f} cycles after the {reason}")

    def _init_done(self, end_ns, window_ns=None):
        """INIT ends at end_ns: RUN (or POLL under MODE) RUN_ENTRY_CYCLES later, with a read pending
        if the qualified level is high then. window_ns (lo, hi): the span in which RUN may start
        when the entry time is known only that well (a table without entries); by default the
        entry within RUN_ENTRY_MARGIN_CYCLES."""
        cfg = self.cfg
        entry_ns = end_ns + self.ns(model.RUN_ENTRY_CYCLES)
        self.events.append(("init_done", end_ns))
        self.first_pending = True
        self.pending = None
        if self.force_poll:
            entry = self.cycle(entry_ns)
            self._enter_poll(end_ns, entry - 2, entry + POLL_ENTRY_SLACK_CYCLES, "forced_poll")
            return
        self._set_state(entry_ns, pkg_structs.STATE_RUN)
        self._clear_reread()
        self.watchdog_ns = entry_ns + self.ns(cfg.watchdog_cycles)
        margin = self.ns(model.RUN_ENTRY_MARGIN_CYCLES)
        window_lo, window_hi = window_ns or (entry_ns - margin, entry_ns + margin)
        # The qualified level on entry: the newest run that qualified before RUN, if still high.
        earlier = [run for run in self.runs if run.qualify_ns <= window_lo]
        if earlier:
            run = earlier[-1]
            low = run.level_low_ns
            if low is not None and window_lo <= low <= window_hi:
                raise model.ModelAmbiguity(f"{self._where(low)}: INT level falls as RUN starts")
            if low is None or low > window_hi:
                self.pending = dict(stamp=run.stamp, rise_ns=run.rise_ns, overrun=False, polled=False, since_ns=entry_ns)
        # Pulses close to the entry give the same pending read as the level: taken as pulses.
        self.qualify_index = bisect.bisect_right([run.qualify_ns for run in self.runs], window_lo)

    def _init_without_entries(self, earliest_ns, latest_ns):
        """A table without enabled entries is done as INIT starts (section 6): RUN, or POLL under
        MODE, somewhere between earliest_ns and latest_ns (the restart's window), with a read
        pending at once if the qualified level is high then."""
        margin = self.ns(model.RUN_ENTRY_MARGIN_CYCLES)
        window_lo, window_hi = earliest_ns - margin, latest_ns + margin
        close = [run.qualify_ns for run in self.runs if window_lo <= run.qualify_ns <= window_hi]
        if close:
            raise model.ModelAmbiguity(f"{self._where(close[0])}: INT qualifies as an init without entries ends")
        self._init_done(earliest_ns, window_ns=(window_lo, window_hi))

    def _data_transaction(self, transaction, cut):
        start = transaction["start_ns"]
        grant_ns = start - CLK_NS
        self._take_close_request(grant_ns)
        if not cut and not is_data_read(transaction):
            self._error(
                start,
                f"six-byte MB read of 0x32 expected in {STATE_NAMES[self.state]} (no watchdog expiry or"
                f" restart is due), got {describe(transaction)}",
            )
            self.broken = True
            return
        if self.pending is None:
            self._error(start, f"DATA read in {STATE_NAMES[self.state]} without a pending data-ready or poll")
            self.broken = True
            return
        if cut:
            if transaction.get("rw") not in (None, 1) or transaction.get("addr") not in (None, REG_DATAX0):
                self._error(start, f"DATA read expected, reset cut {describe(transaction)}")
            self.seq += 1
            self.grants.append(start)
            return
        pending = self.pending
        self.pending = None
        polled = pending["polled"]
        fields = model.make_beat_fields(
            self.sensor,
            pending["stamp"],
            self.seq,
            self.fmt,
            list(transaction["data"]),
            first=self.first_pending,
            overrun=pending["overrun"],
            polled=polled,
        )
        beat = FaultBeat(
            fields=fields,
            read_start_ns=start,
            read_end_ns=transaction["end_ns"],
            rise_ns=pending["rise_ns"],
            poll_segment=pending.get("segment"),
            poll_index=pending.get("index", 0),
        )
        if self.cut_ns is not None and transaction["end_ns"] > self.cut_ns - self.ns(OPTIONAL_BEAT_CYCLES):
            beat.optional = True
        self.beats.append(beat)
        self.grants.append(start)
        self.seq += 1
        self.first_pending = False
        if self.state == pkg_structs.STATE_RUN:
            self._check_stuck(transaction["end_ns"], transaction["start_ns"])

    def _take_close_request(self, grant_ns):
        """A request event this close to a grant: with nothing pending it is the one granted
        (a grant needs a request); with a read already pending the order cannot be told."""
        if self.state == pkg_structs.STATE_RUN:
            margin = self.ns(model.GRANT_MARGIN_CYCLES)
            near = [run for run in self.runs[self.qualify_index :] if run.qualify_ns <= grant_ns + margin]
            if self.reread_due is not None and self.timebase.edge_ns(self.reread_due) <= grant_ns + margin:
                if near or self.pending is not None:
                    raise model.ModelAmbiguity(
                        f"{self._where(grant_ns)}: a re-read due next to a grant with another read pending"
                    )
                self._on_reread(self.timebase.edge_ns(self.reread_due))
                return
            if near and self.pending is not None:
                raise model.ModelAmbiguity(
                    f"{self._where(grant_ns)}: INT qualifies at {near[0].qualify_ns} ns, next to a grant with a"
                    " read pending"
                )
            if len(near) > 1:
                raise model.ModelAmbiguity(f"{self._where(grant_ns)}: two qualify pulses next to one grant")
            if near:
                self._on_qualify(near[0].qualify_ns)
        elif self.state == pkg_structs.STATE_POLL and self.poll is not None:
            slack = self.ns(self._poll_slack_cycles())
            if self.poll["next_ns"] <= grant_ns + slack:
                if self.pending is not None:
                    raise model.ModelAmbiguity(
                        f"{self._where(grant_ns)}: a poll instant next to a grant with a read pending"
                    )
                self._on_expiry(self.poll["next_ns"])

    def _check_stuck(self, response_ns, start_ns):
        """The stuck window: the 2H cycles after the response, with the synchronized INT held high
        from the read's grant to the window's end. The first such window gives a re-read at its
        last cycle; the one after that re-read gives STUCK and POLL; any other window (INT seen
        low since the grant) clears the mark; a DATA read granted during the window ends it with
        no verdict (section 6)."""
        window = self.cfg.sclk_div
        response = self.cycle(response_ns)

        def pin_at_edge(cycle):
            return self.pin.at_edge(self.timebase, cycle)

        where = self._where(response_ns)
        window_end = model.reread_due_cycle(response, self.cfg, self.DONE_AFTER_END_CYCLES)
        since_grant = [run.qualify_ns for run in self.runs[self.qualify_index :]]
        held_high = model.stuck_window_held_high(pin_at_edge, self.cycle(start_ns), response, self.cfg, where)
        if not held_high and not self.reread_mark:
            return  # the mark stays clear, with a verdict or without one
        if model.read_granted_in_window(since_grant, self.next_start_ns, window_end, self.timebase, where):
            return  # no verdict: that read takes the sample, the mark stays as it is
        if not held_high:
            self.reread_mark = False
            return
        if self.reread_mark:
            entry_lo = response + window - 1
            self._enter_poll(response_ns, entry_lo, entry_lo + POLL_ENTRY_SLACK_CYCLES + 1, "stuck")
            return
        self.reread_mark = True
        self.reread_due = window_end

    def _check_end(self):
        end = self.end_ns
        limit = self.ns(bus_wait_cycles(self.cfg))
        if self.pending is not None and self.pending["since_ns"] < end - limit:
            kind = "poll" if self.pending["polled"] else "data-ready"
            self._error(end, f"a {kind} pending since {self.pending['since_ns']:.0f} ns was never read")
        if self.state == pkg_structs.STATE_INIT:
            reason, since = self.init_reason
            if not self.init_first_seen and since < end - limit:
                self._error(end, f"INIT entered at {since:.0f} ns ({reason}) but no init transfer followed")

    # ---------------------------------------------------------------------------------------------
    # Queries
    # ---------------------------------------------------------------------------------------------

    def count(self, kind, until_ns=None):
        return sum(1 for name, time_ns in self.events if name == kind and (until_ns is None or time_ns <= until_ns))

    def state_at(self, time_ns, margin_cycles=EVENT_MARGIN_CYCLES):
        """State at time_ns; ModelAmbiguity when a change lies within the margin."""
        margin = self.ns(margin_cycles)
        state = pkg_structs.STATE_INIT
        for change_ns, new_state in self.history:
            if abs(change_ns - time_ns) <= margin and new_state != state:
                raise model.ModelAmbiguity(f"{self._where(time_ns)}: state changes at {change_ns:.0f} ns")
            if change_ns <= time_ns:
                state = new_state
        return state

    def attempts_at(self, time_ns):
        value = 0
        for change_ns, attempts in self.attempt_history:
            if change_ns <= time_ns:
                value = attempts
        return value

    def format_at(self, time_ns):
        value = 0
        for change_ns, fmt in self.format_history:
            if change_ns <= time_ns:
                value = fmt
        return value

    def status_word(self, time_ns, cleared_ns=None, margin_cycles=EVENT_MARGIN_CYCLES):
        """SENSOR_STATUS at time_ns: state, stickies (set after cleared_ns[bit]), attempts."""
        cleared_ns = cleared_ns or {}

        def event_since(bit, kind):
            start = cleared_ns.get(bit, -1.0)
            return any(name == kind and start < when <= time_ns for name, when in self.events)

        def flag_since(bit, flag):
            start = cleared_ns.get(bit, -1.0)
            return any(
                beat.fields["flags"] >> flag & 1 and start < beat.read_end_ns <= time_ns for beat in self.beats
            )

        word = self.state_at(time_ns, margin_cycles)
        word |= int(event_since(4, "stale")) << 4
        word |= int(event_since(5, "stuck")) << 5
        word |= int(event_since(6, "failed")) << 6
        word |= int(flag_since(7, pkg_structs.FLAG_SUSPECT)) << 7
        word |= (self.attempts_at(time_ns) & 0x7) << 8
        return word


def describe(transaction) -> str:
    data = " ".join(f"{value:02X}" for value in transaction.get("data", []))
    addr = transaction.get("addr")
    addr_text = "--" if addr is None else f"0x{addr:02X}"
    return (
        f"rw={transaction.get('rw')} mb={transaction.get('mb')} addr={addr_text} data=[{data}]"
        f" bits={transaction.get('bits')} complete={transaction.get('complete')}"
        f" ({transaction.get('start_ns', 0):.0f}..{transaction.get('end_ns', 0):.0f} ns)"
    )


def status_text(word: int) -> str:
    state = word & 0x7
    names = ((4, "STALE"), (5, "STUCK"), (6, "FAILED"), (7, "SUSPECT"))
    flags = [name for bit, name in names if word >> bit & 1]
    return (
        f"0x{word:03X} (state {STATE_NAMES.get(state, state)}, {'|'.join(flags) or 'no sticky bit'},"
        f" attempts {word >> 8 & 7})"
    )


# -------------------------------------------------------------------------------------------------
# Matching the stream
# -------------------------------------------------------------------------------------------------


def resolve_poll_stamps(timeline: SensorTimeline, received_fields):
    """Fix each stay in POLL's first poll instant from the stream, inside the specification's window.

    The first instant of a stay lies in a window a few cycles wide (the design places the
    response and the stuck window); every later instant is exactly POLL_PERIOD after the one
    before. Returns the errors found.
    """
    errors = []
    period = timeline.poll_period
    for segment_id, segment in enumerate(timeline.poll_segments):
        indexed = [(position, beat) for position, beat in enumerate(timeline.beats) if beat.poll_segment == segment_id]
        if not indexed:
            continue
        position, first = indexed[0]
        base = segment.first_lo
        if position < len(received_fields):
            candidate = (received_fields[position]["timestamp"] - (first.poll_index - 1) * period) & TIME_MASK
            if segment.first_lo <= candidate <= segment.first_hi:
                base = candidate
            else:
                errors.append(
                    f"sensor {timeline.sensor}: first poll instant of POLL stay {segment_id} at time base"
                    f" {candidate}; the specification puts it POLL_PERIOD after entering POLL, in"
                    f" {segment.first_lo}..{segment.first_hi}"
                )
        for _, beat in indexed:
            beat.fields["timestamp"] = (base + (beat.poll_index - 1) * period) & TIME_MASK
    return errors


def trim_optional(beats, received_count):
    """Drop trailing optional beats the stream did not deliver (reads ending just before a reset)."""
    beats = list(beats)
    while len(beats) > received_count and beats and beats[-1].optional:
        beats.pop()
    return beats


def same_fields(first, second):
    """True when two expected beat lists have equal fields, in order."""
    return len(first) == len(second) and all(a.fields == b.fields for a, b in zip(first, second))


@dataclass
class Record:
    """The part of a bench's record that belongs to one reset epoch."""

    timebase: model.TimeBase
    start_ns: float
    end_ns: float
    cut: bool
    int_changes: dict = field(default_factory=dict)
    transactions: dict = field(default_factory=dict)


def slice_record(timebase, start_ns, end_ns, cut, int_changes, plant_transactions):
    """INT changes and transactions inside [start_ns, end_ns]. The qualifier is held in reset up
    to the time base's zero edge (specification section 5), so the pin's changes before it are
    never seen; a pin high at that edge is high from it on, as a rise in cycle 0 (stamped 0)."""
    changes = {}
    transactions = {}
    zero_ns = timebase.zero_edge_ns
    for sensor, sensor_changes in int_changes.items():
        early = [level for time_ns, level in sensor_changes if time_ns <= zero_ns]
        inside = [(time_ns, level) for time_ns, level in sensor_changes if zero_ns < time_ns <= end_ns]
        if early and early[-1]:
            inside = [(zero_ns, 1)] + inside
        changes[sensor] = inside
    for sensor, sensor_transactions in plant_transactions.items():
        transactions[sensor] = [
            transaction
            for transaction in sensor_transactions
            if start_ns <= transaction["start_ns"] < end_ns
        ]
    return Record(timebase, start_ns, end_ns, cut, changes, transactions)
