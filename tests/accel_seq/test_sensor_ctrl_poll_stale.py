"""Unit tests of ivory_sensor_ctrl: the watchdog in POLL (specification sections 6 and 13).

In POLL the watchdog runs only while a poll read is pending or on the bus and is restarted by
each completed poll read; reaching watchdog_cycles raises the stale event and restarts INIT at
entry 0 with a fresh attempt count. At the top level the scheduler's round-robin bound keeps a
poll read far below the default watchdog_cycles, so these tests drive the controller's ports
directly: a Python stand-in for the scheduler and the bus grants, withholds the grant, or holds
the done, following section 13 (a grant only while req_valid_o is high, one done per grant with
its bytes). Expected values come from sections 6 and 10 (the reset init table) and model.py.
"""

from __future__ import annotations

import random
from pathlib import Path

import cocotb
import pkg_structs as ps
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import model

REPO_ROOT = Path(__file__).resolve().parents[2]
SOURCES = [
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_accel_pkg.sv",
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_sensor_ctrl.sv",
]
CLK_PERIOD_NS = 20
CFG = model.Config()
WATCHDOG_CYCLES = CFG.watchdog_cycles
# Shorter than watchdog_cycles, so several polls fall in one watchdog time.
POLL_PERIOD = 2_000
# The stand-in answers an init access this many cycles after its grant, a poll read after a
# six-byte read on the bus (section 4.2: H + 56 x 2H + H = 684 cycles of nCS low).
MAINT_LATENCY = 12
DATA_LATENCY = CFG.sample_read_cycles()
# The stale event is a registered pulse: reaching watchdog_cycles of pending (or granted) time
# shows it within this many cycles either way.
STALE_SLACK_CYCLES = 2
# Poll expiries are POLL_PERIOD apart (section 6); the request follows the expiry by a cycle.
POLL_SLACK_CYCLES = 2
NORMAL_POLLS = 3


class CtrlBench:
    """One controller, the default init table, a scheduler and bus stand-in and a record."""

    def __init__(self, dut, seed_name: str):
        self.dut = dut
        self.rng = random.Random(seed_name)
        self.cycle = 0
        self.errors: list[str] = []
        self.table = model.DEFAULT_INIT_TABLE
        # Register file of the stand-in sensor: what the init writes leave for the readbacks.
        self.sensor_regs: dict[int, int] = {}
        self.grant_allowed = True
        self.hold_done = False
        self.granted: list[tuple[int, dict]] = []  # (cycle of the granting edge, request)
        self.request_rises: list[tuple[int, dict]] = []
        self.stale_cycles: list[int] = []
        self.init_done_cycles: list[int] = []
        self.states: list[tuple[int, int, int]] = []  # (cycle, state, attempts) at each change
        self.done_due: int | None = None
        self.done_rdata = 0
        self.outstanding = False
        self.valid_before = False

    def cfg_word(self) -> int:
        entries = [dict(enable=1, addr=entry.addr, data=entry.data, mask=entry.mask) for entry in self.table]
        entries += [dict(enable=0, addr=0, data=0, mask=0)] * (ps.INIT_ENTRIES - len(entries))
        return ps.pack("sensor_cfg_t", enable=1, force_poll=1, poll_period=POLL_PERIOD, init_table=entries)

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.cfg_i.value = self.cfg_word()
        for name in ("restart_i", "qualify_i", "level_i", "timestamp_i", "int_sync_i", "grant_i", "done_i",
                     "rdata_i"):
            getattr(dut, name).value = 0
        dut.time_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLK_PERIOD_NS, unit="ns").start())
        for _ in range(5):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self._stand_in())

    async def _stand_in(self):
        """Each falling edge: read what the last rising edge left, drive the next one's inputs."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            dut.time_i.value = self.cycle & 0xFFFF_FFFF
            valid = bool(int(dut.req_valid_o.value))
            request = ps.unpack("sensor_req_t", dut.req_o.value)
            status = ps.unpack("sensor_status_t", dut.status_o.value)
            event = ps.unpack("sensor_event_t", dut.event_o.value)
            if not self.states or self.states[-1][1:] != (status["state"], status["attempts"]):
                self.states.append((self.cycle, status["state"], status["attempts"]))
            if event["stale"]:
                self.stale_cycles.append(self.cycle)
            if event["init_done"]:
                self.init_done_cycles.append(self.cycle)
            if valid and not self.valid_before:
                self.request_rises.append((self.cycle, request))
            if valid and self.outstanding:
                self.errors.append(f"cycle {self.cycle}: a request while a granted transfer waits for its done")
            self.valid_before = valid

            grant = valid and self.grant_allowed and not self.outstanding
            done = self.outstanding and not self.hold_done and self.cycle >= self.done_due
            dut.grant_i.value = int(grant)
            dut.done_i.value = int(done)
            dut.rdata_i.value = self.done_rdata if done else 0
            if done:
                self.outstanding = False
            if grant:
                self.granted.append((self.cycle, request))
                self.outstanding = True
                self.done_rdata = self.answer(request["cmd"])
                latency = DATA_LATENCY if request["cls"] == ps.CLASS_DATA else MAINT_LATENCY
                self.done_due = self.cycle + latency

    def answer(self, command) -> int:
        """The stand-in sensor: a write stores its byte, a read returns the stored bytes (DATA
        reads return random sample bytes)."""
        if not command["read"]:
            self.sensor_regs[command["addr"]] = command["wdata"][0]
            return 0
        if command["nbytes"] == 1:
            return self.sensor_regs.get(command["addr"], 0)
        return self.rng.getrandbits(8 * ps.MAX_BURST_BYTES)

    async def cycles(self, count: int):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    async def wait_for(self, condition, what: str, limit: int):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk_i)
        raise AssertionError(f"cycle {self.cycle}: no {what} within {limit} cycles")

    def state_now(self) -> int | None:
        return self.states[-1][1] if self.states else None

    def check_init(self, since: int, what: str):
        """The grants since a cycle: the table's writes and readbacks in order (section 6)."""
        seen = [
            (req["cls"], req["cmd"]["read"], req["cmd"]["addr"], req["cmd"]["nbytes"],
             None if req["cmd"]["read"] else req["cmd"]["wdata"][0])
            for cycle, req in self.granted if cycle > since
        ][: 2 * len(self.table)]
        want = []
        for entry in self.table:
            want.append((ps.CLASS_MAINT, 0, entry.addr, 1, entry.data))
            want.append((ps.CLASS_MAINT, 1, entry.addr, 1, None))
        if seen != want:
            self.errors.append(f"{what}: init accesses {seen}, the table gives {want}")

    def check_poll_request(self, request: dict, what: str):
        command, flags = request["cmd"], request["meta"]["flags"]
        shape = (request["cls"], command["read"], command["addr"], command["nbytes"], flags >> ps.FLAG_POLLED & 1)
        if shape != (ps.CLASS_DATA, 1, model.REG_DATAX0, ps.MAX_BURST_BYTES, 1):
            self.errors.append(f"{what}: request {shape}, expected a POLLED six-byte DATA read of DATAX0")

    async def reach_poll(self, since: int, what: str):
        """The init table, then POLL (MODE forces it); returns the cycle POLL was seen."""
        await self.wait_for(lambda: self.state_now() == ps.STATE_POLL, f"POLL ({what})", 2_000)
        self.check_init(since, what)
        return self.states[-1][0]

    def report(self):
        for text in self.errors:
            self.dut._log.error(text)
        assert not self.errors, f"{len(self.errors)} problem(s):\n  " + "\n  ".join(self.errors[:30])


async def poll_normally(bench: CtrlBench, entered: int, what: str) -> int:
    """NORMAL_POLLS poll reads granted at once: POLL_PERIOD apart from entering POLL, no stale.
    Returns the cycle of the last done."""
    previous = entered
    stale_before = len(bench.stale_cycles)
    for number in range(NORMAL_POLLS):
        rises = len(bench.request_rises)
        await bench.wait_for(lambda: len(bench.request_rises) > rises, f"poll request {number} ({what})",
                             POLL_PERIOD + 100)
        cycle, request = bench.request_rises[-1]
        bench.check_poll_request(request, f"{what}, poll {number}")
        if abs(cycle - previous - POLL_PERIOD) > POLL_SLACK_CYCLES:
            bench.errors.append(f"{what}: poll {number} requested {cycle - previous} cycles after the previous"
                                f" (or entering POLL), expected {POLL_PERIOD}")
        previous = cycle
        await bench.wait_for(lambda: not bench.outstanding and bench.granted[-1][0] >= cycle,
                             f"done of poll {number} ({what})", DATA_LATENCY + 100)
    if len(bench.stale_cycles) != stale_before:
        bench.errors.append(f"{what}: stale at {bench.stale_cycles[stale_before:]} while every poll read"
                            " completed")
    return bench.cycle


async def check_stale_and_reinit(bench: CtrlBench, pending_from: int, what: str):
    """The stale event watchdog_cycles after the poll read became pending, then INIT from entry 0
    with attempts 0, the whole table after any held done, and POLL again."""
    await bench.wait_for(lambda: bench.stale_cycles, f"stale event ({what})", WATCHDOG_CYCLES + 100)
    stale = bench.stale_cycles[0]
    waited = stale - pending_from
    if abs(waited - WATCHDOG_CYCLES) > STALE_SLACK_CYCLES:
        bench.errors.append(f"{what}: stale {waited} cycles after the poll read became pending,"
                            f" expected watchdog_cycles = {WATCHDOG_CYCLES}")
    await bench.cycles(2)
    state_change = next(((cycle, state, attempts) for cycle, state, attempts in bench.states if cycle >= stale),
                        None)
    if state_change is None or state_change[1:] != (ps.STATE_INIT, 0) or state_change[0] > stale + 1:
        bench.errors.append(f"{what}: after the stale event the state record is {bench.states[-3:]}, expected INIT,"
                            f" attempts 0 with the event")
    return stale


@cocotb.test()
async def poll_read_never_granted(dut):
    """Polls granted at once never go stale; a poll read that waits watchdog_cycles for its grant
    raises the stale event and the init table runs again from entry 0, back to POLL."""
    bench = CtrlBench(dut, "poll_read_never_granted")
    await bench.start()
    entered = await bench.reach_poll(0, "after reset")
    await poll_normally(bench, entered, "before the stall")
    bench.grant_allowed = False
    rises = len(bench.request_rises)
    await bench.wait_for(lambda: len(bench.request_rises) > rises, "the stalled poll request", POLL_PERIOD + 100)
    pending_from, request = bench.request_rises[-1]
    bench.check_poll_request(request, "stalled poll")
    stale = await check_stale_and_reinit(bench, pending_from, "poll read never granted")
    bench.grant_allowed = True
    again = await bench.reach_poll(stale, "init after the stale event")
    await poll_normally(bench, again, "after the re-init")
    first = bench.request_rises[-NORMAL_POLLS][1]["meta"]["flags"] >> ps.FLAG_FIRST & 1
    if not first:
        bench.errors.append("first poll read after the re-init: FIRST clear (section 6: FIRST after every entry"
                            " into streaming from INIT)")
    if len(bench.stale_cycles) != 1 or len(bench.init_done_cycles) != 2:
        bench.errors.append(f"stale events {bench.stale_cycles}, init_done events {bench.init_done_cycles}:"
                            " expected one and two")
    bench.report()


@cocotb.test()
async def poll_read_done_held(dut):
    """A granted poll read whose done does not come: stale watchdog_cycles after the read became
    pending; no request while the transfer waits for its done, whose data is discarded; then the
    init table from entry 0 and POLL again."""
    bench = CtrlBench(dut, "poll_read_done_held")
    await bench.start()
    entered = await bench.reach_poll(0, "after reset")
    await poll_normally(bench, entered, "before the stall")
    bench.hold_done = True
    rises = len(bench.request_rises)
    await bench.wait_for(lambda: len(bench.request_rises) > rises, "the stalled poll request", POLL_PERIOD + 100)
    pending_from, request = bench.request_rises[-1]
    bench.check_poll_request(request, "stalled poll")
    grants = len(bench.granted)
    stale = await check_stale_and_reinit(bench, pending_from, "poll read done held")
    await bench.cycles(3 * MAINT_LATENCY)
    if len(bench.granted) != grants:
        bench.errors.append(f"{len(bench.granted) - grants} grants while the poll read waited for its done")
    bench.hold_done = False
    again = await bench.reach_poll(stale, "init after the stale event")
    await poll_normally(bench, again, "after the re-init")
    if len(bench.stale_cycles) != 1 or len(bench.init_done_cycles) != 2:
        bench.errors.append(f"stale events {bench.stale_cycles}, init_done events {bench.init_done_cycles}:"
                            " expected one and two")
    bench.report()


def _run(testcase):
    import simrun

    simrun.run(
        "ivory_sensor_ctrl",
        "test_sensor_ctrl_poll_stale",
        f"unit_sensor_ctrl_{testcase}",
        testcase,
        sources=SOURCES,
        testcase=testcase,
    )


def test_poll_read_never_granted():
    _run("poll_read_never_granted")


def test_poll_read_done_held():
    _run("poll_read_done_held")
