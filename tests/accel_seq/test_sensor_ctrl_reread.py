"""Unit tests of ivory_sensor_ctrl: the stuck window, the re-read and STUCK (specification
sections 6 and 13).

A Python stand-in for the scheduler and the bus drives the controller's ports (section 13: a
grant only while req_valid_o is high, one done per grant with its bytes); the bench drives
int_sync_i, qualify_i, timestamp_i, level_i, time_i and restart_i itself. Cycle c of this bench
is the clock period in which the inputs driven at the c-th falling edge are sampled, and the
registered outputs read at that edge are the outputs in cycle c. time_i is the cycle number;
timestamp_i holds values from STAMP_BASE up, so a TIME taken from the time base cannot be
mistaken for a qualifier's stamp. level_i stays low: no test enters RUN with INT qualified.

Expected cycles, from section 6 (a DATA read in RUN granted in cycle g, its done_i in cycle d):
- The stuck window is cycles d+1 .. d+2H, 2H = sclk_div. int_sync_i in cycle d and in
  d+2H+1 is not in the window.
- Held high: INT high in every cycle from the read's grant to the end of its window, g ..
  d+2H. Readings taken where the text leaves the cycle open: "from the read's grant" starts
  with the cycle in which grant_i is high (INT low in g is low since the grant, INT low only in
  g-1 is not); "the read" is the read whose done opened the window, so a later grant, such as
  that of the read a qualify pulse made pending, does not start the count again. The bench
  holds INT high from a qualify pulse (before the grant) to the done, so its plans give INT in
  d .. d+2H+1 and, for a held sample or a stuck line, keep it high until the next read's done.
- The re-read becomes pending in the window's last cycle d+2H, decided by int_sync_i of that
  cycle, so req_valid_o (a registered request; section 13: it falls the cycle after the grant)
  first shows it in d+2H+1. Reading taken where the text leaves it open: "pending in d+2H"
  is the decision at the clock edge that ends d+2H, seen on the outputs from d+2H+1. Its TIME
  is time_i of cycle d+2H; POLLED and OVERRUN clear, FIRST clear (the read before it carried
  FIRST), seq one more than the read granted before it.
- STUCK: the window after the re-read's done ending with INT held high raises event_o.stuck
  and the state reads POLL, both first in d+2H+1 (the same edge), and no request follows.
- Back to RUN: INT low in glitch_cycles consecutive cycles L .. L+G-1 gives RUN from L+G.
- A window with INT low in any cycle, a window that ends high without INT held high, entering
  RUN or POLL and starting INIT clear the mark, so the next window held high gives a re-read,
  not STUCK.
- A window that ends high after INT was seen low since the grant is a new rise: no re-read,
  no stuck event. Where the bench stands in for the qualifier (section 5: a pulse in the cycle
  after glitch_cycles high synchronizer samples, so in r + glitch_cycles for int_sync_i high
  from cycle r on; once per high run, a bench pulse counting as its run's), the pulse makes
  one read pending with the pulse's timestamp (OVERRUN clear: no read is pending and ungranted
  then). A pulse while a read is on the bus shows as a request after that read's done
  (section 13), so the tests check the number, order and metadata of the grants after the
  rise, not the cycle of that request. For a rise in d+1 the pulse falls in d+1+glitch_cycles,
  inside the window (glitch_cycles < 2H), and the stand-in grants the read there.
- A DATA read R2 granted in cycle g2 during the window of the read R1 (d1+1 <= g2 <= d1+2H;
  R2 made pending by a qualify pulse while R1 was on the bus, so req_valid_o shows it from
  d1+1, and the stand-in holds the grant to the planned cycle) ends R1's window with no
  verdict: no re-read and no stuck event from it, the re-read mark as it was. Reading taken
  where the text leaves the cycle open: a grant in d1+2H, the window's last cycle, is a grant
  during the window, so it wins over that cycle's verdict. R2's own window decides, held high
  counted from g2: mark clear, a re-read first seen in d2+2H+1 with TIME = time_i of d2+2H;
  mark set (R1 a re-read), the stuck event and POLL in d2+2H+1; INT low in R2's window,
  nothing, RUN, and the mark cleared.
- OVERRUN: a qualify pulse in cycle q while the re-read is pending and not granted sets
  OVERRUN and takes timestamp_i of cycle q; the request's metadata shows it from q+1 (the same
  one-edge reading), the class and command stay as they were.
"""

from __future__ import annotations

from dataclasses import dataclass

import cocotb
import pkg_structs as ps
from cocotb.triggers import FallingEdge

import model
from test_sensor_ctrl_poll_stale import DATA_LATENCY, MAINT_LATENCY, SOURCES, CtrlBench

CFG = model.Config()
WINDOW = CFG.sclk_div  # 2H cycles of the stuck window
GLITCH = CFG.glitch_cycles
# Long enough that no poll expiry falls inside a test's time in POLL.
POLL_PERIOD = 8_000
STAMP_BASE = 0xA5A5_0000
# After a window: cycles checked for no request, no stuck event and an unchanged state.
QUIET_CYCLES = 100
# Limits of the waits (the cycle watchdog of every wait).
INIT_LIMIT = 2_000
READ_LIMIT = DATA_LATENCY + 200
STATE_LIMIT = 200
# How long a stuck line stays high in POLL before it is released.
STUCK_HOLD_CYCLES = 60
# Cycles after a restart pulse before the stand-in grants again.
RESTART_SETTLE_CYCLES = 3
WORD_MASK = 0xFFFF_FFFF


@dataclass(frozen=True)
class Window:
    """int_sync_i around a DATA done in cycle d: `levels` maps offsets from d (0 .. 2H+1) to the
    level; after d+2H+1 INT stays high until the next DATA done if `hold`, else it goes back to
    the bench's default."""

    levels: dict[int, int]
    hold: bool


def window(low_at: int | None = None, before: int = 1, after: int = 1, hold: bool = False) -> Window:
    """`before` in d, high in d+1 .. d+2H except in d+low_at (1 .. 2H), `after` in d+2H+1."""
    levels = {0: before, WINDOW + 1: after}
    for offset in range(1, WINDOW + 1):
        levels[offset] = 0 if offset == low_at else 1
    return Window(levels, hold)


# INT held high: high from the read's grant (the bench holds it high from the qualify pulse,
# before the grant) through d, the window and d+2H+1, and on until the next read's done, as a
# sample the part loaded as the burst ended (cleared only by the next read) or a stuck line.
HELD = window(before=1, after=1, hold=True)
# Held high through the window, low from d+2H+1 on: d+2H+1 is not in the window.
HELD_THEN_LOW = window(before=1, after=0)
# Low only in the last cycle (high in d, which is not in the window).
LOW_LAST = window(low_at=WINDOW, before=1, after=0)
# Low only in the first cycle (high in d+2H+1, which is not in the window).
LOW_FIRST = window(low_at=1, before=1, after=1)
LOW_MIDDLE = window(low_at=WINDOW // 2, before=1, after=0)
# A new rise: low in d (the read's own done, the part's next sample arriving as the burst
# ends), high in d+1 .. d+2H and on until the next read's done.
RISE_AT_DONE = window(before=0, after=1, hold=True)
# The part's INT after the read that took its sample: low from the done on.
ALL_LOW = Window({offset: 0 for offset in range(WINDOW + 2)}, hold=False)
# Offsets from a DATA grant (cycle g) of one low cycle: in g, or in the middle of the transfer.
LOW_AT_GRANT = {0: 0}
LOW_MID_READ = {DATA_LATENCY // 2: 0}


class ReReadBench(CtrlBench):
    """The poll-stale bench's stand-in, with the INT inputs and a per-cycle record."""

    def __init__(self, dut, seed_name: str):
        super().__init__(dut, seed_name)
        self.force_poll = 0
        self.int_default = 0
        self.int_hold = False  # INT high from a qualify pulse until the next DATA done
        self.int_plan: dict[int, int] = {}
        self.int_log: dict[int, int] = {}
        self.next_window: Window | None = None
        # Low cycles, as offsets from the next DATA grant, to drive around that grant.
        self.grant_plan: dict[int, int] | None = None
        # The qualifier stood in for: a qualify pulse in the cycle after glitch_cycles high
        # cycles of int_sync_i, once per high run (section 5). A bench pulse counts as the
        # pulse of the run it falls in.
        self.auto_qualify = False
        self.run_high = 0
        self.run_qualified = False
        self.auto_qualify_cycles: list[int] = []
        self.low_in_qualify_cycle = False  # INT low in the cycle of the next bench qualify pulse
        self.trace: dict[int, tuple[bool, dict, int, dict]] = {}
        self.stuck_cycles: list[int] = []
        self.qualify_request: int | None = None
        self.qualify_cycles: list[tuple[int, int]] = []  # (cycle, timestamp_i from that cycle)
        self.stamps = 0
        self.restart_request = False
        self.restart_cycles: list[int] = []
        self.cfg_request = False
        self.cfg_cycles: list[int] = []
        self.outstanding_cls = None
        self.data_dones: list[int] = []
        # No grant before this cycle (None: no limit); places a grant in an exact cycle.
        self.grant_from: int | None = None

    def cfg_word(self) -> int:
        entries = [dict(enable=1, addr=entry.addr, data=entry.data, mask=entry.mask) for entry in self.table]
        entries += [dict(enable=0, addr=0, data=0, mask=0)] * (ps.INIT_ENTRIES - len(entries))
        return ps.pack("sensor_cfg_t", enable=1, force_poll=self.force_poll, poll_period=POLL_PERIOD,
                       init_table=entries)

    async def _stand_in(self):
        """Each falling edge: record the outputs of this cycle, drive its inputs."""
        dut = self.dut
        dut.timestamp_i.value = STAMP_BASE
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            cycle = self.cycle
            dut.time_i.value = cycle & WORD_MASK
            valid = bool(int(dut.req_valid_o.value))
            request = ps.unpack("sensor_req_t", dut.req_o.value)
            status = ps.unpack("sensor_status_t", dut.status_o.value)
            event = ps.unpack("sensor_event_t", dut.event_o.value)
            self.trace[cycle] = (valid, request, status["state"], event)
            if not self.states or self.states[-1][1:] != (status["state"], status["attempts"]):
                self.states.append((cycle, status["state"], status["attempts"]))
            for name, record in (("stale", self.stale_cycles), ("init_done", self.init_done_cycles),
                                 ("stuck", self.stuck_cycles)):
                if event[name]:
                    record.append(cycle)
            if valid and not self.valid_before:
                self.request_rises.append((cycle, request))
            if valid and self.outstanding:
                self.errors.append(f"cycle {cycle}: a request while a granted transfer waits for its done")
            self.valid_before = valid

            stamp = None
            if self.auto_qualify and not self.run_qualified and self.run_high >= GLITCH:
                stamp = self.new_stamp()
                self.auto_qualify_cycles.append(cycle)
            elif self.qualify_request is not None:
                stamp = self.qualify_request
                self.qualify_request = None
            qualify = stamp is not None
            if qualify:
                if self.low_in_qualify_cycle:
                    self.int_plan[cycle] = 0
                    self.low_in_qualify_cycle = False
                dut.timestamp_i.value = stamp
                self.qualify_cycles.append((cycle, stamp))
                self.int_hold = True
                self.run_qualified = True
            dut.qualify_i.value = int(qualify)
            dut.restart_i.value = int(self.restart_request)
            if self.restart_request:
                self.restart_cycles.append(cycle)
                self.restart_request = False
            if self.cfg_request:
                dut.cfg_i.value = self.cfg_word()
                self.cfg_cycles.append(cycle)
                self.cfg_request = False
            grant = (valid and self.grant_allowed and not self.outstanding
                     and (self.grant_from is None or cycle >= self.grant_from))
            done = self.outstanding and not self.hold_done and cycle >= self.done_due
            data_done = done and self.outstanding_cls == ps.CLASS_DATA
            if grant and request["cls"] == ps.CLASS_DATA and self.grant_plan is not None:
                for offset, value in self.grant_plan.items():
                    self.int_plan[cycle + offset] = value
                self.grant_plan = None
            level = self.int_plan.pop(cycle, 1 if self.int_hold else self.int_default)
            if data_done:
                self.data_dones.append(cycle)
                self.int_hold = False
                if self.next_window is not None:
                    plan = self.next_window
                    level = plan.levels[0]
                    for offset, value in plan.levels.items():
                        if offset > 0:
                            self.int_plan[cycle + offset] = value
                    self.int_hold = plan.hold
                    self.next_window = None
            dut.int_sync_i.value = level
            self.int_log[cycle] = level
            if level:
                self.run_high += 1
            else:
                self.run_high = 0
                self.run_qualified = False
            dut.grant_i.value = int(grant)
            dut.done_i.value = int(done)
            dut.rdata_i.value = self.done_rdata if done else 0
            if done:
                self.outstanding = False
            if grant:
                self.granted.append((cycle, request))
                self.outstanding = True
                self.outstanding_cls = request["cls"]
                self.done_rdata = self.answer(request["cmd"])
                latency = DATA_LATENCY if request["cls"] == ps.CLASS_DATA else MAINT_LATENCY
                self.done_due = cycle + latency

    # Stimulus ------------------------------------------------------------------------------

    async def until(self, cycle: int, what: str):
        await self.wait_for(lambda: self.cycle >= cycle, what, max(cycle - self.cycle, 0) + 10)

    async def wait_for(self, condition, what: str, limit: int):
        """The base wait, with the problems found so far in the message when it times out."""
        try:
            await super().wait_for(condition, what, limit)
        except AssertionError as error:
            for text in self.errors:
                self.dut._log.error(text)
            raise AssertionError(f"{error}; problems before it:\n  " + "\n  ".join(self.errors[:30])) from None

    def new_stamp(self) -> int:
        stamp = STAMP_BASE + 0x100 + self.stamps
        self.stamps += 1
        return stamp

    async def qualify(self, what: str) -> tuple[int, int]:
        stamp = self.new_stamp()
        self.qualify_request = stamp
        await self.wait_for(lambda: any(seen == stamp for _, seen in self.qualify_cycles), f"qualify pulse ({what})",
                            10)
        return next(pair for pair in self.qualify_cycles if pair[1] == stamp)

    async def restart(self, what: str) -> int:
        count = len(self.restart_cycles)
        self.restart_request = True
        await self.wait_for(lambda: len(self.restart_cycles) > count, f"restart pulse ({what})", 10)
        return self.restart_cycles[-1]

    async def set_force_poll(self, value: int, what: str) -> int:
        self.force_poll = value
        count = len(self.cfg_cycles)
        self.cfg_request = True
        await self.wait_for(lambda: len(self.cfg_cycles) > count, f"cfg change ({what})", 10)
        return self.cfg_cycles[-1]

    async def reach_run(self, since: int, what: str) -> int:
        """The init table, then RUN (MODE clear); returns the first cycle seen in RUN."""
        await self.wait_for(lambda: self.state_now() == ps.STATE_RUN and self.states[-1][0] > since,
                            f"RUN ({what})", INIT_LIMIT)
        self.check_init(since, what)
        return self.states[-1][0]

    async def wait_grant(self, after: int, what: str) -> tuple[int, dict]:
        await self.wait_for(lambda: self.granted and self.granted[-1][0] >= after, f"grant ({what})", READ_LIMIT)
        return next((cycle, req) for cycle, req in self.granted if cycle >= after)

    async def wait_data_done(self, after: int, what: str) -> int:
        await self.wait_for(lambda: self.data_dones and self.data_dones[-1] > after, f"done ({what})", READ_LIMIT)
        return next(cycle for cycle in self.data_dones if cycle > after)

    # Checks --------------------------------------------------------------------------------

    def data_grants(self) -> list[tuple[int, dict]]:
        return [(cycle, req) for cycle, req in self.granted if req["cls"] == ps.CLASS_DATA]

    def check_data_request(self, request: dict, what: str, timestamp: int, first: int, overrun: int = 0):
        command, meta = request["cmd"], request["meta"]
        shape = (request["cls"], command["read"], command["addr"], command["nbytes"])
        if shape != (ps.CLASS_DATA, 1, model.REG_DATAX0, ps.MAX_BURST_BYTES):
            self.errors.append(f"{what}: request (class, read, addr, nbytes) {shape}, expected a six-byte DATA"
                               " read of DATAX0")
        flags = meta["flags"]
        seen = dict(polled=flags >> ps.FLAG_POLLED & 1, overrun=flags >> ps.FLAG_OVERRUN & 1,
                    first=flags >> ps.FLAG_FIRST & 1)
        want = dict(polled=0, overrun=overrun, first=first)
        if seen != want:
            self.errors.append(f"{what}: flags {seen}, expected {want}")
        if meta["timestamp"] != timestamp & WORD_MASK:
            self.errors.append(f"{what}: TIME 0x{meta['timestamp']:08X}, expected 0x{timestamp & WORD_MASK:08X}")

    def check_span(self, first: int, last: int, what: str, state: int):
        """Cycles first .. last: no request, no stuck event, the given state."""
        for cycle in range(first, last + 1):
            valid, _, seen_state, event = self.trace[cycle]
            if valid:
                self.errors.append(f"{what}: req_valid_o high in cycle {cycle} (checked {first} .. {last})")
                return
            if event["stuck"]:
                self.errors.append(f"{what}: stuck event in cycle {cycle}")
                return
            if seen_state != state:
                self.errors.append(f"{what}: state {seen_state} in cycle {cycle}, expected {state}")
                return

    def check_seq(self):
        """seq counts DATA grants from 0 after reset, init not restarting it (section 6)."""
        seqs = [req["meta"]["seq"] for _, req in self.data_grants()]
        want = [number & 0xFF for number in range(len(seqs))]
        if seqs != want:
            self.errors.append(f"seq of the DATA grants {seqs}, expected {want}")

    def report(self):
        self.check_seq()
        if self.stale_cycles:
            self.errors.append(f"stale events in cycles {self.stale_cycles}: every test stays inside the watchdog")
        super().report()


async def start_run(dut, seed_name: str) -> tuple[ReReadBench, int]:
    bench = ReReadBench(dut, seed_name)
    await bench.start()
    entered = await bench.reach_run(0, "after reset")
    return bench, entered


async def read_on_qualify(bench: ReReadBench, plan: Window, what: str, first: int = 0,
                          withhold_after_grant: bool = False) -> int:
    """A qualify pulse, its DATA read (checked) granted at once, the window plan after its done.
    Returns the done cycle d."""
    if bench.trace[bench.cycle][0] or bench.outstanding:
        bench.errors.append(f"{what}: a request or transfer already in flight before the qualify pulse")
    qualified, stamp = await bench.qualify(what)
    granted, request = await bench.wait_grant(qualified, what)
    bench.check_data_request(request, f"{what}, read on qualify", stamp, first)
    if withhold_after_grant:
        bench.grant_allowed = False
    bench.next_window = plan
    return await bench.wait_data_done(granted, what)


async def expect_quiet(bench: ReReadBench, done: int, what: str, state: int = ps.STATE_RUN):
    """No request, no stuck event and the state unchanged from d+1 to the quiet time's end."""
    await bench.until(done + WINDOW + QUIET_CYCLES, what)
    bench.check_span(done + 1, done + WINDOW + QUIET_CYCLES, what, state)


async def expect_reread(bench: ReReadBench, done: int, what: str, follow_on_bus: bool = True) -> int:
    """The re-read: req_valid_o first in d+2H+1 with TIME = time_i of d+2H, in RUN, no stuck.
    Returns the cycle the request appeared."""
    appear = done + WINDOW + 1
    await bench.until(appear + 2, what)
    bench.check_span(done + 1, done + WINDOW, f"{what}, window", ps.STATE_RUN)
    valid, request, state, event = bench.trace[appear]
    if not valid:
        later = next((cycle for cycle, rec in bench.trace.items() if cycle > done and rec[0]), None)
        bench.errors.append(f"{what}: no request in cycle {appear} (d+2H+1 for the done in {done});"
                            f" first request after the done in cycle {later}"
                            f"{'' if not bench.stuck_cycles else f', stuck events {bench.stuck_cycles}'}")
        return appear
    if event["stuck"] or state != ps.STATE_RUN:
        bench.errors.append(f"{what}: cycle {appear} state {state}, stuck {event['stuck']}: expected RUN, no stuck")
    bench.check_data_request(request, f"{what}, re-read", done + WINDOW, first=0)
    if follow_on_bus:
        await bench.until(appear + QUIET_CYCLES, what)
        grants = [cycle for cycle, _ in bench.data_grants() if cycle >= appear]
        if not grants or grants[0] != appear:
            bench.errors.append(f"{what}: re-read grants at {grants}, expected the stand-in's grant in {appear}")
        bench.check_span(appear + 1, appear + QUIET_CYCLES, f"{what}, re-read on the bus", ps.STATE_RUN)
    return appear


async def expect_stuck(bench: ReReadBench, done: int, what: str) -> int:
    """STUCK: event and POLL first in d+2H+1, no request; returns that cycle."""
    stuck = done + WINDOW + 1
    await bench.until(stuck + QUIET_CYCLES, what)
    bench.check_span(done + 1, done + WINDOW, f"{what}, window", ps.STATE_RUN)
    events = [cycle for cycle in bench.stuck_cycles if cycle > done]
    if events != [stuck]:
        bench.errors.append(f"{what}: stuck events in cycles {events}, expected [{stuck}] (d+2H+1, d = {done})")
    states = [(cycle, bench.trace[cycle][2]) for cycle in range(stuck - 1, stuck + 2)]
    if [state for _, state in states] != [ps.STATE_RUN, ps.STATE_POLL, ps.STATE_POLL]:
        bench.errors.append(f"{what}: states (cycle, state) {states}, expected RUN then POLL from {stuck}")
    for cycle in range(done + 1, stuck + QUIET_CYCLES + 1):
        if bench.trace[cycle][0]:
            bench.errors.append(f"{what}: req_valid_o high in cycle {cycle} after the stuck window")
            break
    return stuck


async def expect_served_read(bench: ReReadBench, read_grant: int, done: int, rise: int, what: str) -> int:
    """A new rise of INT in cycle `rise` during or just after the read granted in `read_grant`
    (its done in `done`): the qualifier stand-in pulses in rise + glitch_cycles, and exactly one
    read follows: the one that pulse made pending, with its timestamp, not POLLED, not OVERRUN (no read was pending
    and ungranted at the pulse), not FIRST. INT goes low at its done (the part clears data-ready
    as the read ends). Until its window and the quiet time have passed: no other DATA grant
    after `read_grant`, no stuck event, RUN throughout. Returns the served read's done."""
    pulse_due = rise + GLITCH
    await bench.wait_for(lambda: any(cycle >= rise for cycle in bench.auto_qualify_cycles),
                         f"qualifier pulse ({what})", READ_LIMIT)
    pulse = next(cycle for cycle in bench.auto_qualify_cycles if cycle >= rise)
    if pulse != pulse_due:
        bench.errors.append(f"{what}: the bench's qualifier pulsed in {pulse}, expected {pulse_due} (rise in {rise})")
    stamp = dict(bench.qualify_cycles)[pulse]
    granted, request = await bench.wait_grant(pulse + 1, what)
    bench.check_data_request(request, f"{what}, read of the new rise", stamp, first=0)
    bench.next_window = ALL_LOW
    served_done = await bench.wait_data_done(granted, f"{what}: read of the new rise")
    end = served_done + WINDOW + QUIET_CYCLES
    await bench.until(end, what)
    grants = [(cycle, f"0x{req['meta']['timestamp']:08X}") for cycle, req in bench.data_grants()
              if read_grant < cycle <= end]
    if [cycle for cycle, _ in grants] != [granted]:
        bench.errors.append(f"{what}: DATA grants (cycle, TIME) after the read granted in {read_grant}: {grants},"
                            f" expected only the read of the qualify pulse in {pulse}, granted in {granted} (no"
                            f" re-read; that read's done in {done}, d+2H = {done + WINDOW})")
    stuck = [cycle for cycle in bench.stuck_cycles if read_grant < cycle <= end]
    if stuck:
        bench.errors.append(f"{what}: stuck events in cycles {stuck} (that read's done in {done}, d+2H+1 ="
                            f" {done + WINDOW + 1}; the read of the pulse granted in {granted})")
    not_run = [cycle for cycle in range(read_grant, end + 1) if bench.trace[cycle][2] != ps.STATE_RUN]
    if not_run:
        bench.errors.append(f"{what}: state {bench.trace[not_run[0]][2]} in cycle {not_run[0]}, expected RUN")
    return served_done


async def settle(bench: ReReadBench, what: str):
    """Before the next round: no request and no transfer, and the window of the last read over,
    so that a read the design made against the text does not run into the next round's checks
    (the round that saw it has already reported it)."""
    await bench.wait_for(lambda: not bench.outstanding and not bench.trace[bench.cycle][0]
                         and bench.data_dones and bench.cycle > bench.data_dones[-1] + WINDOW + 1,
                         f"no request and no transfer ({what})", 3 * READ_LIMIT)


async def follow_with_reread(bench: ReReadBench, what: str):
    """A read whose window is held high: a re-read, not STUCK (the mark was clear), and the
    re-read's window low in its last cycle: nothing more."""
    done = await read_on_qualify(bench, HELD, f"{what}: read held high")
    appear = await expect_reread(bench, done, f"{what}: window held high")
    bench.next_window = LOW_LAST
    reread_done = await bench.wait_data_done(appear, f"{what}: re-read")
    await expect_quiet(bench, reread_done, f"{what}: re-read's window low in d+2H")


# Tests -------------------------------------------------------------------------------------


@cocotb.test()
async def window_not_high_throughout(dut):
    """INT low in only the last (d+2H), only the first (d+1) or one middle cycle of the window,
    high from the read's grant otherwise: no re-read, no stuck event, RUN. High in d or in d+2H+1
    outside the window changes nothing."""
    bench, _ = await start_run(dut, "window_not_high_throughout")
    for number, (plan, name) in enumerate(((LOW_LAST, "low in d+2H only"), (LOW_FIRST, "low in d+1 only"),
                                           (LOW_MIDDLE, "low in d+H only"))):
        done = await read_on_qualify(bench, plan, name, first=int(number == 0))
        await expect_quiet(bench, done, name)
    if bench.stuck_cycles:
        bench.errors.append(f"stuck events in cycles {bench.stuck_cycles}")
    bench.report()


@cocotb.test()
async def window_high_rereads(dut):
    """INT held high from the read's grant through the 2H cycles of its window: a re-read in
    d+2H+1 with TIME = time_i of d+2H, no flags, seq + 1, no stuck, RUN. Its own window, held
    high but low in the last cycle: nothing more. Twice: INT high on after the window, and low
    from d+2H+1 (not in the window; the re-read's grant then sees INT low, and its window is low
    too)."""
    bench, _ = await start_run(dut, "window_high_rereads")
    for number, (plan, name) in enumerate(((HELD, "INT high on"), (HELD_THEN_LOW, "INT low from d+2H+1"))):
        done = await read_on_qualify(bench, plan, f"round {number}", first=int(number == 0))
        appear = await expect_reread(bench, done, f"round {number}: window held high, {name}")
        bench.next_window = LOW_LAST
        reread_done = await bench.wait_data_done(appear, f"round {number}: re-read")
        await expect_quiet(bench, reread_done, f"round {number}: re-read's window low in d+2H")
    first_done = bench.data_dones[0]
    if bench.stuck_cycles or any(state != ps.STATE_RUN for cycle, state, _ in bench.states if cycle > first_done):
        bench.errors.append(f"stuck events {bench.stuck_cycles}, states {bench.states}: expected RUN throughout")
    bench.report()


@cocotb.test()
async def reread_window_high_stuck(dut):
    """The re-read's window held high too (INT high from the re-read's grant on): stuck event
    and POLL in d2+2H+1, no request. INT then low for glitch_cycles: RUN; entering RUN cleared
    the mark, so a window held high gives a re-read again, not STUCK."""
    bench, _ = await start_run(dut, "reread_window_high_stuck")
    done = await read_on_qualify(bench, HELD, "first read", first=1)
    appear = await expect_reread(bench, done, "first window held high")
    # A stuck line: high through the re-read (HELD holds it until its done), its window and after.
    stuck_plan = window(before=1, after=1)
    bench.next_window = stuck_plan
    bench.int_default = 1
    reread_done = await bench.wait_data_done(appear, "re-read")
    stuck = await expect_stuck(bench, reread_done, "re-read's window high")
    await bench.until(stuck + STUCK_HOLD_CYCLES, "stuck line held")
    bench.int_default = 0
    await bench.wait_for(lambda: bench.int_log.get(bench.cycle) == 0, "INT released", 10)
    released = min(cycle for cycle in bench.int_log if cycle > stuck and bench.int_log[cycle] == 0)
    back = released + GLITCH
    await bench.until(back + 2, "back to RUN")
    states = [(cycle, bench.trace[cycle][2]) for cycle in range(stuck, back + 2)]
    want = [(cycle, ps.STATE_POLL if cycle < back else ps.STATE_RUN) for cycle in range(stuck, back + 2)]
    if states != want:
        changes = [pair for index, pair in enumerate(states) if index == 0 or pair[1] != states[index - 1][1]]
        bench.errors.append(f"INT low from cycle {released}: state changes {changes}, expected POLL until"
                            f" {back - 1} and RUN from {back} (glitch_cycles = {GLITCH} low cycles)")
    if bench.data_grants()[-1][0] != appear:
        bench.errors.append(f"DATA grants {[c for c, _ in bench.data_grants()]}: none expected after the re-read"
                            " while in POLL")
    done = await read_on_qualify(bench, HELD, "read after POLL")
    appear = await expect_reread(bench, done, "window held high after POLL and RUN")
    bench.next_window = LOW_LAST
    reread_done = await bench.wait_data_done(appear, "second re-read")
    await expect_quiet(bench, reread_done, "second re-read's window low")
    if bench.stuck_cycles != [stuck]:
        bench.errors.append(f"stuck events in cycles {bench.stuck_cycles}, expected [{stuck}]")
    bench.report()


@cocotb.test()
async def reread_window_low_clears_mark(dut):
    """The re-read's window with INT low in one cycle (middle, first, last in three rounds; high
    from the re-read's grant otherwise): no stuck event, RUN, and the mark is cleared: the next
    window held high gives a re-read."""
    bench, _ = await start_run(dut, "reread_window_low_clears_mark")
    for number, (plan, name) in enumerate(((LOW_MIDDLE, "low in d2+H"), (LOW_FIRST, "low in d2+1"),
                                           (LOW_LAST, "low in d2+2H"))):
        done = await read_on_qualify(bench, HELD, f"round {number}", first=int(number == 0))
        appear = await expect_reread(bench, done, f"round {number}: window held high")
        bench.next_window = plan
        reread_done = await bench.wait_data_done(appear, f"round {number}: re-read")
        await expect_quiet(bench, reread_done, f"round {number}: re-read's window {name}")
    if bench.stuck_cycles:
        bench.errors.append(f"stuck events in cycles {bench.stuck_cycles}: every re-read window saw INT low")
    bench.report()


@cocotb.test()
async def restart_clears_mark(dut):
    """restart_i while the re-read waits for its grant (withdrawn, INIT), and while it is on the
    bus (INIT after its done, whose window does not count): after each INIT, RUN, the first read
    carries FIRST and its window held high gives a re-read, not STUCK. INIT always ends in
    an entry into RUN or POLL, which clears the mark as well, so the ports cannot tell which of
    the two cleared it."""
    bench, _ = await start_run(dut, "restart_clears_mark")
    # Round 1: the re-read pending, not granted.
    done = await read_on_qualify(bench, HELD, "round 1", first=1, withhold_after_grant=True)
    appear = done + WINDOW + 1
    await bench.until(appear + 3, "round 1: re-read pending")
    if not bench.trace[appear][0]:
        bench.errors.append(f"round 1: no re-read request in cycle {appear} (d+2H+1 for the done in {done}),"
                            f" stuck events {bench.stuck_cycles}")
    restarted = await bench.restart("round 1, re-read pending")
    # The restart acts at the edge that ends its cycle; the stand-in grants again a little later,
    # so the withdrawn re-read is not granted in the cycle in which it disappears.
    await bench.until(restarted + RESTART_SETTLE_CYCLES, "round 1: restart taken")
    bench.grant_allowed = True
    await bench.reach_run(restarted, "round 1: init after the restart")
    done = await read_on_qualify(bench, HELD, "round 1: read after INIT", first=1)
    appear = await expect_reread(bench, done, "round 1: window held high after INIT")
    bench.next_window = LOW_LAST
    reread_done = await bench.wait_data_done(appear, "round 1: re-read")
    await expect_quiet(bench, reread_done, "round 1: re-read's window low")
    # Round 2: the re-read granted and on the bus when the restart comes.
    done = await read_on_qualify(bench, HELD, "round 2")
    appear = await expect_reread(bench, done, "round 2: window held high", follow_on_bus=False)
    await bench.until(appear + 5, "round 2: re-read on the bus")
    restarted = await bench.restart("round 2, re-read on the bus")
    # The re-read's done comes in INIT; INT held high after it must not count.
    bench.next_window = HELD
    reread_done = await bench.wait_data_done(restarted, "round 2: re-read")
    await bench.reach_run(reread_done, "round 2: init after the restart")
    after_restart = [cycle for cycle, _ in bench.granted if cycle > restarted]
    if not after_restart or after_restart[0] <= reread_done:
        bench.errors.append(f"round 2: grants after the restart in {after_restart[:3]}: the first expected after"
                            f" the re-read's done in {reread_done}")
    done = await read_on_qualify(bench, HELD, "round 2: read after INIT", first=1)
    appear = await expect_reread(bench, done, "round 2: window held high after INIT")
    bench.next_window = LOW_FIRST
    reread_done = await bench.wait_data_done(appear, "round 2: re-read")
    await expect_quiet(bench, reread_done, "round 2: re-read's window low")
    if bench.stuck_cycles:
        bench.errors.append(f"stuck events in cycles {bench.stuck_cycles}: the restarts cleared the mark")
    bench.report()


@cocotb.test()
async def force_poll_clears_mark(dut):
    """MODE (force_poll) set while the re-read is on the bus: POLL; the re-read's done in POLL
    opens no window (INT held high through d2+2H, no stuck); MODE clear and INT low: RUN; the
    next window held high gives a re-read, not STUCK."""
    bench, _ = await start_run(dut, "force_poll_clears_mark")
    done = await read_on_qualify(bench, HELD, "first read", first=1)
    appear = await expect_reread(bench, done, "first window held high", follow_on_bus=False)
    await bench.until(appear + 5, "re-read on the bus")
    changed = await bench.set_force_poll(1, "MODE set")
    await bench.wait_for(lambda: bench.state_now() == ps.STATE_POLL, "POLL after MODE set", STATE_LIMIT)
    bench.next_window = HELD_THEN_LOW
    reread_done = await bench.wait_data_done(changed, "re-read")
    if bench.trace[reread_done][2] != ps.STATE_POLL:
        bench.errors.append(f"state {bench.trace[reread_done][2]} at the re-read's done in {reread_done},"
                            " expected POLL")
    await expect_quiet(bench, reread_done, "re-read's done in POLL", state=ps.STATE_POLL)
    cleared = await bench.set_force_poll(0, "MODE clear")
    await bench.wait_for(lambda: bench.state_now() == ps.STATE_RUN, "RUN after MODE clear", STATE_LIMIT)
    if bench.states[-1][0] <= cleared:
        bench.errors.append(f"RUN in cycle {bench.states[-1][0]}, before MODE cleared in {cleared}")
    done = await read_on_qualify(bench, HELD, "read after POLL")
    appear = await expect_reread(bench, done, "window held high after POLL")
    bench.next_window = LOW_LAST
    reread_done = await bench.wait_data_done(appear, "second re-read")
    await expect_quiet(bench, reread_done, "second re-read's window low")
    if bench.stuck_cycles:
        bench.errors.append(f"stuck events in cycles {bench.stuck_cycles}: entering POLL and RUN cleared the mark")
    bench.report()


@cocotb.test()
async def overrun_while_reread_pending(dut):
    """A qualify pulse while the re-read waits for its grant: OVERRUN and the qualifier's newer
    timestamp from the next cycle on, class and command unchanged, one read granted; the read
    after it has OVERRUN clear."""
    bench, _ = await start_run(dut, "overrun_while_reread_pending")
    done = await read_on_qualify(bench, HELD, "first read", first=1, withhold_after_grant=True)
    appear = done + WINDOW + 1
    await bench.until(appear + 4, "re-read pending")
    if not bench.trace[appear][0]:
        bench.errors.append(f"no re-read request in cycle {appear} (d+2H+1 for the done in {done}), stuck events"
                            f" {bench.stuck_cycles}")
    qualified, stamp = await bench.qualify("re-read pending")
    await bench.until(qualified + 4, "OVERRUN shown")
    bench.grant_allowed = True
    granted, request = await bench.wait_grant(qualified + 4, "re-read")
    bench.check_span(done + 1, done + WINDOW, "window", ps.STATE_RUN)
    first_request = bench.trace[appear][1]
    for cycle in range(appear, granted + 1):
        valid, seen = bench.trace[cycle][:2]
        if not valid:
            bench.errors.append(f"req_valid_o low in cycle {cycle}: the re-read pending from {appear} until its"
                                f" grant in {granted}")
            break
        if (seen["cls"], seen["cmd"]) != (first_request["cls"], first_request["cmd"]):
            bench.errors.append(f"cycle {cycle}: class or command changed while the request waited")
            break
    for cycle in range(appear, qualified + 1):
        bench.check_data_request(bench.trace[cycle][1], f"re-read in cycle {cycle} (before the qualify in"
                                 f" {qualified})", done + WINDOW, first=0)
    for cycle in range(qualified + 1, granted + 1):
        bench.check_data_request(bench.trace[cycle][1], f"re-read in cycle {cycle} (after the qualify in"
                                 f" {qualified})", stamp, first=0, overrun=1)
    bench.check_data_request(request, "granted re-read", stamp, first=0, overrun=1)
    bench.next_window = LOW_MIDDLE
    reread_done = await bench.wait_data_done(granted, "re-read")
    bench.check_span(granted + 1, reread_done, "re-read on the bus", ps.STATE_RUN)
    await expect_quiet(bench, reread_done, "re-read's window low")
    done = await read_on_qualify(bench, LOW_LAST, "read after the overrun")
    await expect_quiet(bench, done, "window low after the overrun read")
    if len(bench.data_grants()) != 3 or bench.stuck_cycles:
        bench.errors.append(f"DATA grants in cycles {[c for c, _ in bench.data_grants()]}, stuck events"
                            f" {bench.stuck_cycles}: expected three reads and no stuck event")
    bench.report()


@cocotb.test()
async def low_before_grant_rereads(dut):
    """The first cycle that counts for "held high" is the grant's: INT low only in the cycle
    before the grant (the qualify pulse's cycle, g-1), high from g through the window: a re-read
    in d+2H+1 as for any window held high."""
    bench, _ = await start_run(dut, "low_before_grant_rereads")
    bench.low_in_qualify_cycle = True
    qualified, stamp = await bench.qualify("INT low in the qualify cycle")
    granted, request = await bench.wait_grant(qualified, "read on qualify")
    bench.check_data_request(request, "read on qualify", stamp, first=1)
    if granted != qualified + 1 or bench.int_log[qualified] != 0 or bench.int_log[granted] != 1:
        bench.errors.append(f"bench: qualify in {qualified}, grant in {granted}, INT {bench.int_log[qualified]} then"
                            f" {bench.int_log[granted]}: expected the grant in the next cycle, INT low then high")
    bench.next_window = HELD
    done = await bench.wait_data_done(granted, "read on qualify")
    appear = await expect_reread(bench, done, "INT low only before the grant")
    bench.next_window = LOW_LAST
    reread_done = await bench.wait_data_done(appear, "re-read")
    await expect_quiet(bench, reread_done, "re-read's window low in d+2H")
    if bench.stuck_cycles:
        bench.errors.append(f"stuck events in cycles {bench.stuck_cycles}")
    bench.report()


@cocotb.test()
async def rise_since_grant_no_reread(dut):
    """INT low in one cycle between the read's grant and its done (the grant's cycle g, the
    middle of the transfer, the done's cycle d; three rounds), high from then through d+1 ..
    d+2H: a new rise, not a held sample: no re-read, no stuck event, RUN, nothing requested to
    the quiet time's end (the bench gives no qualify pulse here). The mark is not set: the next
    window held high gives a re-read, not STUCK."""
    bench, _ = await start_run(dut, "rise_since_grant_no_reread")
    rounds = ((LOW_AT_GRANT, window(before=1, after=0), "low in g"),
              (LOW_MID_READ, window(before=1, after=0), f"low in g+{DATA_LATENCY // 2}"),
              (None, window(before=0, after=0), "low in d"))
    for number, (grant_plan, plan, name) in enumerate(rounds):
        what = f"round {number} ({name})"
        bench.grant_plan = grant_plan
        done = await read_on_qualify(bench, plan, what, first=int(number == 0))
        granted = [cycle for cycle, _ in bench.data_grants()][-1]
        await expect_quiet(bench, done, f"{what}: window high after INT low since the grant")
        lows = [cycle for cycle in range(granted, done + WINDOW + 1) if bench.int_log[cycle] == 0]
        if len(lows) != 1 or any(bench.int_log[cycle] != 1 for cycle in range(done + 1, done + WINDOW + 1)):
            bench.errors.append(f"bench, {what}: INT low in {lows} from the grant in {granted} to d+2H, d = {done}")
        await settle(bench, what)
        await follow_with_reread(bench, f"{what}, then")
        await settle(bench, f"{what}, then")
    if bench.stuck_cycles:
        bench.errors.append(f"stuck events in cycles {bench.stuck_cycles}")
    bench.report()


@cocotb.test()
async def rise_since_grant_qualified(dut):
    """The same rises with the qualifier stood in for (a pulse glitch_cycles after the rise,
    section 5), as the part makes them: INT low in the read's grant cycle g, or in the middle of
    the transfer (the next sample arrives during the read; the pulse comes while the read is on
    the bus), or in its done's cycle d (the sample arrives as the burst ends; the pulse, in
    d+1+glitch_cycles, falls inside the window and its read is granted there). Exactly one read
    follows the rise, the qualifier's, with its timestamp; no re-read of the first read's
    window, no stuck event, RUN. Then a window held high gives a re-read, not STUCK."""
    bench, _ = await start_run(dut, "rise_since_grant_qualified")
    bench.auto_qualify = True
    rounds = ((LOW_AT_GRANT, window(before=1, after=1, hold=True), "low in g"),
              (LOW_MID_READ, window(before=1, after=1, hold=True), f"low in g+{DATA_LATENCY // 2}"),
              (None, RISE_AT_DONE, "low in d"))
    for number, (grant_plan, plan, name) in enumerate(rounds):
        what = f"round {number} ({name})"
        bench.grant_plan = grant_plan
        done = await read_on_qualify(bench, plan, what, first=int(number == 0))
        granted = [cycle for cycle, _ in bench.data_grants()][-1]
        low = max(cycle for cycle in range(granted, done + 1) if bench.int_log[cycle] == 0)
        await expect_served_read(bench, granted, done, low + 1, what)
        await settle(bench, what)
    bench.auto_qualify = False
    await follow_with_reread(bench, "after the rounds")
    await settle(bench, "after the rounds")
    if bench.stuck_cycles:
        bench.errors.append(f"stuck events in cycles {bench.stuck_cycles}")
    bench.report()


@cocotb.test()
async def rise_since_reread_grant(dut):
    """After a re-read (the mark set), INT low in one cycle between the re-read's grant and its
    done, high through its window (d2+1 .. d2+2H): no STUCK, RUN, and the mark cleared: the next
    window held high gives a re-read, not STUCK. Three rounds: low in the re-read's grant cycle
    (no qualify pulse, the window decision alone); low in the middle of the re-read and low in
    d2, each with the qualifier stood in for: exactly one read follows the rise, the
    qualifier's, with its timestamp."""
    bench, _ = await start_run(dut, "rise_since_reread_grant")
    rounds = ((LOW_AT_GRANT, window(before=1, after=0), False, "low in the re-read's grant cycle"),
              (LOW_MID_READ, window(before=1, after=1, hold=True), True,
               f"low in g2+{DATA_LATENCY // 2}, qualified"),
              (None, RISE_AT_DONE, True, "low in d2, qualified"))
    for number, (grant_plan, plan, qualified, name) in enumerate(rounds):
        what = f"round {number} ({name})"
        done = await read_on_qualify(bench, HELD, what, first=int(number == 0))
        bench.grant_plan = grant_plan
        bench.auto_qualify = qualified
        appear = await expect_reread(bench, done, f"{what}: first window held high")
        bench.next_window = plan
        reread_done = await bench.wait_data_done(appear, f"{what}: re-read")
        await bench.until(reread_done + WINDOW + 1, f"{what}: re-read's window")
        lows = [cycle for cycle in range(appear, reread_done + WINDOW + 1) if bench.int_log[cycle] == 0]
        if len(lows) != 1:
            bench.errors.append(f"bench, {what}: INT low in {lows} from the re-read's grant in {appear} to d2+2H,"
                                f" d2 = {reread_done}")
        if qualified:
            await expect_served_read(bench, appear, reread_done, lows[-1] + 1, f"{what}: after the re-read")
        else:
            await expect_quiet(bench, reread_done, f"{what}: re-read's window high after INT low since its grant")
        bench.auto_qualify = False
        await settle(bench, what)
        await follow_with_reread(bench, f"{what}, then")
        await settle(bench, f"{what}, then")
    if bench.stuck_cycles:
        bench.errors.append(f"stuck events in cycles {bench.stuck_cycles}: no window was held high after a re-read")
    bench.report()


# Cycles after a read's done (d) in which the stand-in grants the next read, inside the window
# d+1 .. d+2H: its first, a middle and its last cycle.
WINDOW_GRANT_OFFSETS = ((1, "d+1"), (WINDOW // 2, "d+H"), (WINDOW, "d+2H"))
# A stuck line's window: high in d .. d+2H+1, the bench's default (then high) after it.
STUCK_LINE = window(before=1, after=1)


async def read_granted_in_window(bench: ReReadBench, first_grant: int, offset: int, what: str,
                                 second_plan: Window) -> tuple[int, int, int]:
    """R1 granted in `first_grant` with INT held high (the bench holds it from a qualify pulse,
    or from the window that made R1 a re-read): a qualify pulse while R1 is on the bus makes R2
    pending; R1's window held high (HELD); the stand-in grants R2 in d1+offset, inside R1's
    window. R2's window follows `second_plan`. Checks R2's request (pending from d1+1, class and
    command stable, the pulse's timestamp, no flags) and, from d1+1 to R2's done, RUN and no stuck
    event (a request while R2 is on the bus is the bench's error). Returns (d1, g2, d2)."""
    await bench.until(first_grant + 5, f"{what}: R1 on the bus")
    if not bench.outstanding or bench.granted[-1][0] != first_grant:
        bench.errors.append(f"{what}: R1 granted in {first_grant} is not on the bus in cycle {bench.cycle}")
    qualified, stamp = await bench.qualify(f"{what}: R2's data-ready while R1 is on the bus")
    first_done_due = bench.done_due
    bench.grant_from = first_done_due + offset
    bench.next_window = HELD
    first_done = await bench.wait_data_done(first_grant, f"{what}: R1")
    if first_done != first_done_due:
        bench.errors.append(f"bench, {what}: R1's done in {first_done}, planned for {first_done_due}")
    second_grant, request = await bench.wait_grant(first_done + 1, f"{what}: R2")
    bench.grant_from = None
    if second_grant != first_done + offset:
        valid = [cycle for cycle in range(first_done + 1, second_grant + 1) if bench.trace[cycle][0]]
        bench.errors.append(f"{what}: R2 granted in {second_grant}, planned for d1+{offset} = {first_done + offset}"
                            f" (d1 = {first_done}); req_valid_o high in {valid[:3]}..")
    first_request = bench.trace[first_done + 1][1]
    for cycle in range(first_done + 1, second_grant + 1):
        valid, seen = bench.trace[cycle][:2]
        if not valid:
            bench.errors.append(f"{what}: req_valid_o low in cycle {cycle}: R2 pending from the pulse in {qualified},"
                                f" shown from d1+1 = {first_done + 1} to its grant in {second_grant}")
            break
        if (seen["cls"], seen["cmd"]) != (first_request["cls"], first_request["cmd"]):
            bench.errors.append(f"{what}: cycle {cycle}: R2's class or command changed while it waited")
            break
    bench.check_data_request(request, f"{what}: R2", stamp, first=0)
    bench.next_window = second_plan
    second_done = await bench.wait_data_done(second_grant, f"{what}: R2")
    for cycle in range(first_done + 1, second_done + 1):
        state, event = bench.trace[cycle][2], bench.trace[cycle][3]
        if event["stuck"] or state != ps.STATE_RUN:
            bench.errors.append(f"{what}: cycle {cycle} state {state}, stuck {event['stuck']} (R1's window from"
                                f" {first_done + 1}, R2 granted in {second_grant}, its done in {second_done}):"
                                " expected RUN and no stuck event, R2's grant ended R1's window with no verdict")
            break
    lows = [cycle for cycle in range(first_grant, second_done + 1) if bench.int_log[cycle] == 0]
    if lows:
        bench.errors.append(f"bench, {what}: INT low in {lows[:5]} between R1's grant in {first_grant} and R2's done")
    return first_done, second_grant, second_done


@cocotb.test()
async def read_in_window_mark_clear_rereads(dut):
    """R1 (a read on qualify, the mark clear) with INT held high from its grant on; a qualify
    pulse while R1 is on the bus; R2 granted in d1+1, d1+H and d1+2H (three rounds) inside R1's
    window, INT high throughout. R1's window ends with no verdict: no request and no stuck event
    from it. R2's window held high: exactly one re-read, first seen in d2+2H+1 with TIME = time_i
    of d2+2H; its window low in its last cycle: nothing more, RUN. The DATA grants of a round are
    exactly R1, R2 and the re-read."""
    bench, _ = await start_run(dut, "read_in_window_mark_clear_rereads")
    for number, (offset, name) in enumerate(WINDOW_GRANT_OFFSETS):
        what = f"round {number} (R2 granted in {name})"
        if bench.trace[bench.cycle][0] or bench.outstanding:
            bench.errors.append(f"{what}: a request or transfer already in flight before R1's qualify pulse")
        qualified, stamp = await bench.qualify(f"{what}: R1")
        first_grant, request = await bench.wait_grant(qualified, f"{what}: R1")
        bench.check_data_request(request, f"{what}: R1", stamp, first=int(number == 0))
        _, second_grant, second_done = await read_granted_in_window(bench, first_grant, offset, what, HELD)
        appear = await expect_reread(bench, second_done, f"{what}: R2's window held high")
        bench.next_window = LOW_LAST
        reread_done = await bench.wait_data_done(appear, f"{what}: re-read")
        await expect_quiet(bench, reread_done, f"{what}: re-read's window low in d+2H")
        grants = [cycle for cycle, _ in bench.data_grants() if cycle >= first_grant]
        if grants != [first_grant, second_grant, appear]:
            bench.errors.append(f"{what}: DATA grants in {grants}, expected R1 in {first_grant}, R2 in {second_grant}"
                                f" and the re-read of R2's window in {appear} (d2+2H+1, d2 = {second_done})")
        await settle(bench, what)
    if bench.stuck_cycles:
        bench.errors.append(f"stuck events in cycles {bench.stuck_cycles}: the mark was clear at every R2 window")
    bench.report()


@cocotb.test()
async def read_in_window_mark_set_stuck(dut):
    """R1 is a re-read (the mark set), INT held high from its grant on; a qualify pulse while R1
    is on the bus; R2 granted in d1+1, d1+H and d1+2H (three rounds) inside R1's window. R1's
    window ends with no verdict and leaves the mark set: no stuck event and RUN up to R2's
    window. R2's window held high (a stuck line): the stuck event and POLL first in d2+2H+1,
    no request, no third read. INT then low for glitch_cycles: RUN (the mark cleared) before the
    next round."""
    bench, _ = await start_run(dut, "read_in_window_mark_set_stuck")
    stuck_seen = []
    for number, (offset, name) in enumerate(WINDOW_GRANT_OFFSETS):
        what = f"round {number} (R2 granted in {name})"
        done = await read_on_qualify(bench, HELD, f"{what}: R0", first=int(number == 0))
        first_grant = await expect_reread(bench, done, f"{what}: R0's window held high", follow_on_bus=False)
        bench.int_default = 1
        _, second_grant, second_done = await read_granted_in_window(bench, first_grant, offset, what, STUCK_LINE)
        stuck = await expect_stuck(bench, second_done, f"{what}: R2's window held high, the mark set")
        stuck_seen.append(stuck)
        grants = [cycle for cycle, _ in bench.data_grants() if cycle >= first_grant]
        if grants != [first_grant, second_grant]:
            bench.errors.append(f"{what}: DATA grants in {grants}, expected R1 (the re-read) in {first_grant} and R2"
                                f" in {second_grant} only")
        await bench.until(stuck + STUCK_HOLD_CYCLES, f"{what}: stuck line held")
        bench.int_default = 0
        await bench.wait_for(lambda: bench.int_log.get(bench.cycle) == 0, f"{what}: INT released", 10)
        released = min(cycle for cycle in bench.int_log if cycle > stuck and bench.int_log[cycle] == 0)
        back = released + GLITCH
        await bench.until(back + 2, f"{what}: back to RUN")
        states = [(cycle, bench.trace[cycle][2]) for cycle in range(stuck, back + 2)]
        want = [(cycle, ps.STATE_POLL if cycle < back else ps.STATE_RUN) for cycle in range(stuck, back + 2)]
        if states != want:
            changes = [pair for index, pair in enumerate(states) if index == 0 or pair[1] != states[index - 1][1]]
            bench.errors.append(f"{what}: INT low from cycle {released}: state changes {changes}, expected POLL until"
                                f" {back - 1} and RUN from {back}")
        await bench.wait_for(lambda: bench.state_now() == ps.STATE_RUN, f"{what}: RUN", STATE_LIMIT)
        await settle(bench, what)
    if bench.stuck_cycles != stuck_seen:
        bench.errors.append(f"stuck events in cycles {bench.stuck_cycles}, expected one per round: {stuck_seen}")
    bench.report()


@cocotb.test()
async def read_in_window_mark_set_low_clears(dut):
    """R1 is a re-read (the mark set), INT held high from its grant on; a qualify pulse while R1
    is on the bus; R2 granted in d1+1, d1+H and d1+2H (three rounds) inside R1's window. R2's
    window with INT low in one cycle (its last, first and middle cycle in the three rounds): no
    stuck event, RUN, no request, and the mark cleared: the next window held high gives a
    re-read, not STUCK."""
    bench, _ = await start_run(dut, "read_in_window_mark_set_low_clears")
    plans = ((LOW_LAST, "low in d2+2H"), (LOW_FIRST, "low in d2+1"), (LOW_MIDDLE, "low in d2+H"))
    for number, ((offset, name), (plan, low)) in enumerate(zip(WINDOW_GRANT_OFFSETS, plans)):
        what = f"round {number} (R2 granted in {name}, its window {low})"
        done = await read_on_qualify(bench, HELD, f"{what}: R0", first=int(number == 0))
        first_grant = await expect_reread(bench, done, f"{what}: R0's window held high", follow_on_bus=False)
        _, second_grant, second_done = await read_granted_in_window(bench, first_grant, offset, what, plan)
        await expect_quiet(bench, second_done, f"{what}: R2's window")
        grants = [cycle for cycle, _ in bench.data_grants() if cycle >= first_grant]
        if grants != [first_grant, second_grant]:
            bench.errors.append(f"{what}: DATA grants in {grants}, expected R1 (the re-read) in {first_grant} and R2"
                                f" in {second_grant} only")
        await settle(bench, what)
        await follow_with_reread(bench, f"{what}, then")
        await settle(bench, f"{what}, then")
    if bench.stuck_cycles:
        bench.errors.append(f"stuck events in cycles {bench.stuck_cycles}: every R2 window saw INT low")
    bench.report()


def _run(testcase):
    import simrun

    # One build for the file: pytest runs a file's tests on one worker (--dist loadfile).
    simrun.run(
        "ivory_sensor_ctrl",
        "test_sensor_ctrl_reread",
        "unit_sensor_ctrl_reread",
        testcase,
        sources=SOURCES,
        testcase=testcase,
    )


def test_window_not_high_throughout():
    _run("window_not_high_throughout")


def test_window_high_rereads():
    _run("window_high_rereads")


def test_reread_window_high_stuck():
    _run("reread_window_high_stuck")


def test_reread_window_low_clears_mark():
    _run("reread_window_low_clears_mark")


def test_restart_clears_mark():
    _run("restart_clears_mark")


def test_force_poll_clears_mark():
    _run("force_poll_clears_mark")


def test_overrun_while_reread_pending():
    _run("overrun_while_reread_pending")


def test_low_before_grant_rereads():
    _run("low_before_grant_rereads")


def test_rise_since_grant_no_reread():
    _run("rise_since_grant_no_reread")


def test_rise_since_grant_qualified():
    _run("rise_since_grant_qualified")


def test_rise_since_reread_grant():
    _run("rise_since_reread_grant")


def test_read_in_window_mark_clear_rereads():
    _run("read_in_window_mark_clear_rereads")


def test_read_in_window_mark_set_stuck():
    _run("read_in_window_mark_set_stuck")


def test_read_in_window_mark_set_low_clears():
    _run("read_in_window_mark_set_low_clears")
