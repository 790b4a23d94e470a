"""Unit tests of ivory_scheduler's wait bound and of the span the bus budget counts (specification
sections 3.1, 9 and 13): bus times of sclk_div 102, counted at the ports; no DATA request waits
for more than N-1 other DATA grants and 1 + floor(W / 15,625) MAINT grants, the aging reaches
two in one wait, and a re-read's span keeps N x T_DATA + k x T_MAINT and the budget B.
"""

from __future__ import annotations

import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, First, ReadOnly, Timer

import model
from test_scheduler import (
    CLK_PERIOD_NS,
    DATA,
    MAINT,
    SOURCES,
    WRAPPER,
    FakeEngine,
    SchedulerBench,
    SchedulerModel,
    data_request,
    maint_request,
    rng_for,
    watchdog_ns,
)

# Bus times (sections 3.1 and 4.2). sclk_div 102 is legal (section 3) and inside the budget for
# eight sensors at 800 Hz (section 3.1's table: 104 is the largest); eight reads take longer than
# three agings, so one DATA wait can see several aged MAINT grants.
SCLK_DIV = 102
HALF_PERIOD = SCLK_DIV // 2  # H
DATA_BYTES = 6  # the sample read, MaxBurstBytes
MAINT_BYTES = 1  # an init write or readback
GAP_CYCLES = 2 * HALF_PERIOD  # nCS high before the next transfer may start
HANDOVER_CYCLES = 1  # section 9: the granted request goes to the engine in the next cycle
T_DATA = 116 * HALF_PERIOD + 1  # section 3.1: bus time from one grant to the next
T_MAINT = 36 * HALF_PERIOD + 1
MAINT_AGE_CYCLES = model.MAINT_AGE_CYCLES  # section 9: a MAINT request this old goes first
# Section 6: the response's done in cycle d, the re-read pending from d + 2H + 1.
REREAD_DELAY = 2 * HALF_PERIOD + 1
# Section 9 leaves done_o in the response cycle or the next (the allowance of test_scheduler).
DONE_LATENCY_MAX = 1
# Section 3.1's figures at the default sclk_div 12, to check the formula as transcribed.
DEFAULT_HALF_PERIOD = 6
DEFAULT_BUDGETS = {4: 3_702, 8: 6_490}


def ncs_low_cycles(nbytes: int, half_period: int = HALF_PERIOD) -> int:
    """Section 4.2: lead H, eight bits of 2H for the command and each byte, lag H."""
    return half_period + 8 * (1 + nbytes) * 2 * half_period + half_period


DATA_NCS_LOW = ncs_low_cycles(DATA_BYTES)
# A re-read's earliest pending cycle after the grant g0 of its read: hand-over, nCS low, the
# response in the cycle after nCS rose (section 4.4), done, then REREAD_DELAY. The bus can take
# a grant from g0 + T_DATA, so the re-read can leave it idle for the difference (3 cycles).
REREAD_PENDING_AFTER_GRANT = (
    HANDOVER_CYCLES + DATA_NCS_LOW + 1 + DONE_LATENCY_MAX + REREAD_DELAY
)
REREAD_HANDOFF = REREAD_PENDING_AFTER_GRANT - T_DATA


def bus_budget(sensors: int, half_period: int = HALF_PERIOD) -> int:
    """Section 3.1's B at half period H: T_DATA = 116H + 1, T_MAINT = 36H + 1."""
    return model.bus_budget(sensors, 116 * half_period + 1, 36 * half_period + 1)


def maint_grants_allowed(waited: int) -> int:
    """Section 9: a DATA request that waited `waited` cycles sees at most this many MAINT grants."""
    return 1 + waited // MAINT_AGE_CYCLES


def single_maint_span(sensors: int) -> int:
    """The span of a read and its re-read with a single MAINT access (k = 1)."""
    return (sensors + 1) * T_DATA + T_MAINT


def check_figures() -> None:
    """The formulas above agree with each other and with section 3.1's printed figures."""
    assert DATA_NCS_LOW + GAP_CYCLES + HANDOVER_CYCLES == T_DATA, "T_DATA against section 4.2"
    assert ncs_low_cycles(MAINT_BYTES) + GAP_CYCLES + HANDOVER_CYCLES == T_MAINT
    for sensors, printed in DEFAULT_BUDGETS.items():
        budget = bus_budget(sensors, DEFAULT_HALF_PERIOD)
        assert budget == printed, (
            f"B for {sensors} sensors at the default: {budget}, section 3.1 prints {printed}"
        )
    # B counts the re-read as T_DATA where only its nCS-low time precedes its nCS rise; the
    # hand-off cycles have to fit in the difference, the gap and the hand-over cycle.
    assert 0 < REREAD_HANDOFF <= T_DATA - DATA_NCS_LOW


# ------------------------------------------------------------------------------------------------
# Engine, scheduler model and port ledger
# ------------------------------------------------------------------------------------------------


class BusTimedEngine(FakeEngine):
    """The engine stand-in with the bus times of section 4.2.

    Accepted at the end of cycle k: nCS low in k+1 .. k+L, the response in k+L+1 (the cycle after
    the edge at which nCS rises), ready again in k+L+2H, when nCS has been high for 2H cycles.
    """

    def __init__(self, rng: random.Random) -> None:
        super().__init__(rng, duration=(0, 0), gap=(GAP_CYCLES - 1, GAP_CYCLES - 1))

    def accept(self, cycle: int, req: dict) -> None:
        low = ncs_low_cycles(req["cmd"]["nbytes"])
        self.duration = (low, low)
        super().accept(cycle, req)


class AgedSchedulerModel(SchedulerModel):
    """Section 9 with the MAINT aging: the count of cycles some MAINT request has waited restarts
    at every MAINT grant and whenever none is pending; at MAINT_AGE_CYCLES, MAINT goes first.
    A request pending from cycle r with no MAINT pending before it has waited 15,625 cycles in
    r + 15,625 (the reading test_scheduler_aging takes)."""

    def reset(self) -> None:
        super().reset()
        self.maint_wait = 0

    def expected(self, valid, reqs, ready: bool, apply_req: bool) -> tuple[int | None, bool]:
        maint_waiting = any(valid[s] and reqs[s]["cls"] == MAINT for s in range(self.sensors))
        aged = maint_waiting and self.maint_wait >= MAINT_AGE_CYCLES
        sensor, ack = super().expected(valid, reqs, ready, apply_req, (MAINT, DATA) if aged else (DATA, MAINT))
        maint_granted = sensor is not None and reqs[sensor]["cls"] == MAINT
        self.maint_wait = self.maint_wait + 1 if maint_waiting and not maint_granted else 0
        return sensor, ack

    def idle(self, cycles: int, maint_waiting: bool) -> None:
        """Cycles without a grant opportunity."""
        self.maint_wait = self.maint_wait + cycles if maint_waiting else 0


@dataclass
class DataWait:
    """One DATA request from its first pending cycle, as the ports show it."""

    sensor: int
    start: int
    others: int = 0  # DATA grants to other sensors meanwhile
    maint: int = 0  # MAINT grants meanwhile
    reread_of: int | None = None  # grant cycle of the read this one re-reads
    grant: int | None = None

    @property
    def waited(self) -> int:
        """W: cycles from the first pending cycle to the grant (0 if granted at once)."""
        return self.grant - self.start


@dataclass
class Span:
    """From a read's grant to its re-read's grant (section 3.1's span before the re-read's nCS)."""

    sensor: int
    first_grant: int
    reread_grant: int
    other_data: int
    maint: int

    @property
    def cycles(self) -> int:
        return self.reread_grant - self.first_grant


class PortLedger:
    """Grants and DATA waits counted from the request lines driven and grant_o read each cycle,
    apart from the scheduler model and the design's state."""

    def __init__(self, sensors: int) -> None:
        self.sensors = sensors
        self.open: list[DataWait | None] = [None] * sensors
        self.closed: list[DataWait] = []
        self.withdrawn = 0
        self.grants: list[tuple[int, int, int]] = []  # (cycle, sensor, class)
        self.aged_gaps: list[int] = []  # MAINT grant with DATA pending: cycles since the last MAINT
        self.reread_origin: dict[int, int] = {}  # sensor -> grant cycle of the read to re-read
        self.spans: list[Span] = []
        self.errors: list[str] = []

    def observe(self, cycle: int, valid: list[bool], classes: list[int], grant: int) -> None:
        if grant & (grant - 1):
            self.errors.append(f"cycle {cycle}: grant_o {grant:#x} has more than one bit")
        granted = grant.bit_length() - 1 if grant else None
        granted_class = None
        data_pending = any(valid[s] and classes[s] == DATA for s in range(self.sensors))
        if granted is not None:
            if not valid[granted]:
                self.errors.append(f"cycle {cycle}: grant to sensor {granted} without a request")
            granted_class = classes[granted]
            if granted_class == MAINT and data_pending:
                last_maint = next((g[0] for g in reversed(self.grants) if g[2] == MAINT), None)
                if last_maint is not None:
                    self.aged_gaps.append(cycle - last_maint)
                    if cycle - last_maint < MAINT_AGE_CYCLES:
                        self.errors.append(
                            f"cycle {cycle}: MAINT granted over a pending DATA request "
                            f"{cycle - last_maint} cycles after the last MAINT grant (aging "
                            f"{MAINT_AGE_CYCLES})"
                        )
            self.grants.append((cycle, granted, granted_class))
        for sensor in range(self.sensors):
            if not (valid[sensor] and classes[sensor] == DATA):
                if self.open[sensor] is not None:
                    self.withdrawn += 1  # withdrawn or replaced before its grant
                self.open[sensor] = None
                continue
            wait = self.open[sensor]
            if wait is None:
                wait = DataWait(sensor, cycle, reread_of=self.reread_origin.pop(sensor, None))
                self.open[sensor] = wait
            if granted == sensor:
                wait.grant = cycle
                self._close(wait)
                self.open[sensor] = None
            elif granted_class == DATA:
                wait.others += 1
            elif granted_class == MAINT:
                wait.maint += 1

    def _close(self, wait: DataWait) -> None:
        self.closed.append(wait)
        where = f"sensor {wait.sensor}, DATA pending from cycle {wait.start}, granted {wait.grant}"
        if wait.others > self.sensors - 1:
            self.errors.append(
                f"{where}: {wait.others} other DATA grants (N-1 = {self.sensors - 1})"
            )
        allowed = maint_grants_allowed(wait.waited)
        if wait.maint > allowed:
            self.errors.append(
                f"{where}: {wait.maint} MAINT grants in a wait of {wait.waited} cycles (at most "
                f"{allowed})"
            )
        if wait.reread_of is not None:
            self._check_span(wait)

    def _check_span(self, wait: DataWait) -> None:
        inside = [g for g in self.grants if wait.reread_of < g[0] < wait.grant]
        span = Span(
            sensor=wait.sensor,
            first_grant=wait.reread_of,
            reread_grant=wait.grant,
            other_data=sum(1 for g in inside if g[2] == DATA),
            maint=sum(1 for g in inside if g[2] == MAINT),
        )
        self.spans.append(span)
        where = (
            f"sensor {span.sensor}: read granted in {span.first_grant}, re-read in "
            f"{span.reread_grant}"
        )
        # Section 3.1: at most N - 1 other reads and k MAINT accesses go between.
        aged_bound = model.aged_maint_accesses(self.sensors, T_DATA, T_MAINT)
        if span.maint > aged_bound or span.other_data > self.sensors - 1:
            self.errors.append(
                f"{where}: {span.other_data} other reads and {span.maint} MAINT grants in the span;"
                f" section 3.1 allows {self.sensors - 1} and k = {aged_bound}"
            )
        limit = self.sensors * T_DATA + span.maint * T_MAINT + REREAD_HANDOFF
        if span.cycles > limit:
            self.errors.append(
                f"{where}: span {span.cycles} cycles with {span.other_data} other reads and "
                f"{span.maint} MAINT grants, over N x T_DATA + k x T_MAINT + {REREAD_HANDOFF} = "
                f"{limit}"
            )
        budget = bus_budget(self.sensors)
        if span.cycles + DATA_NCS_LOW > budget:
            self.errors.append(
                f"{where}: nCS fall to re-read nCS rise {span.cycles + DATA_NCS_LOW} cycles, over "
                f"B = {budget}"
            )


# ------------------------------------------------------------------------------------------------
# Bench: test_scheduler's bench with the aged model, the ledger and skipped bus time
# ------------------------------------------------------------------------------------------------


class BudgetBench(SchedulerBench):
    """SchedulerBench (every cycle against the model, done and frame routing) with the aging
    model and the port ledger. While a transfer is on the bus and nothing else is due, the bench
    lets the clock run with the inputs held; QUIET_OUTPUTS must stay low in such a stretch (read
    in its first and last cycles and at every change between), so no grant goes uncounted."""

    QUIET_OUTPUTS = ("grant_o", "done_o", "spi_req_valid_o", "frame_valid_o", "apply_ack_o")

    def __init__(self, dut, seed_name: str) -> None:
        super().__init__(dut, BusTimedEngine(rng_for(seed_name)))
        self.model = AgedSchedulerModel(self.sensors)
        self.ledger = PortLedger(self.sensors)
        self.skipping = False
        self.skipped_cycles = 0

    async def start(self) -> None:
        await super().start()
        cocotb.start_soon(self._watch_skipped())

    def _fairness(self, valid, reqs, grant: int) -> None:
        super()._fairness(valid, reqs, grant)
        self.ledger.observe(self.cycle, valid, [r["cls"] for r in reqs], grant)
        while self.ledger.errors:
            self.error(self.ledger.errors.pop(0))

    def _check_quiet(self, where: str) -> None:
        """The outputs that must stay low while the engine is busy with a transfer."""
        values = {name: int(getattr(self.dut, name).value) for name in self.QUIET_OUTPUTS}
        if any(values.values()):
            shown = ", ".join(f"{name} {value:#x}" for name, value in values.items())
            self.error(f"{where}, engine busy: {shown}")

    async def _watch_skipped(self) -> None:
        outputs = [getattr(self.dut, name) for name in self.QUIET_OUTPUTS]
        while True:
            await First(*(signal.value_change for signal in outputs))
            # A pulse of the stepped cycle before a stretch may fall in it; nothing may rise.
            if self.skipping:
                self._check_quiet(f"after cycle {self.cycle}")

    def quiet_through(self) -> int:
        """The last cycle up to which the engine holds ready low and sends no response, with no
        hand-over, done or apply due."""
        if (
            self.model.handing is not None
            or self.expect_done
            or self.apply_req
            or self.model.block_after_ack
            or any(agent.low_after_grant for agent in self.agents)
        ):
            return self.cycle
        last = self.engine.ready_from - 1
        if self.engine.rsp_cycle is not None and self.engine.rsp_cycle > self.cycle:
            last = min(last, self.engine.rsp_cycle - 1)
        return last

    async def skip_through(self, last: int) -> None:
        """Cycles self.cycle + 1 .. last with the inputs of the last stepped cycle."""
        cycles = last - self.cycle
        if cycles <= 0:
            return
        maint_waiting = any(a.valid and a.req["cls"] == MAINT for a in self.agents)
        self.skipping = True
        # The first cycle is read, so that a pulse of the stepped cycle that does not fall is
        # seen; the watcher sees every rise after it, and the last cycle is read again.
        await FallingEdge(self.dut.clk_i)
        await ReadOnly()
        self._check_quiet(f"cycle {self.cycle + 1}")
        if cycles > 1:
            # To the falling edge that begins `last`: a timer to a quarter period before it,
            # then the edge (cheaper than counting every edge).
            await Timer((cycles - 1) * CLK_PERIOD_NS - CLK_PERIOD_NS // 4, unit="ns")
            await FallingEdge(self.dut.clk_i)
            await ReadOnly()
            self._check_quiet(f"cycle {last}")
        self.skipping = False
        self.cycle = last
        self.skipped_cycles += cycles
        self.model.idle(cycles, maint_waiting)
        assert not self.errors, f"cycle {self.cycle}: {self.errors[0]}"


@dataclass
class Plan:
    cycle: int
    action: str  # "request", "withdraw" or "replace"
    request: dict
    target: dict | None = None  # the request a withdrawal or replacement applies to
    reread_of: int | None = None


class Traffic:
    """Per-sensor plans carried out in the cycle they name; subclasses decide them from the
    grants and dones the bench saw."""

    def __init__(self, bench: BudgetBench) -> None:
        self.bench = bench
        self.plans: dict[int, Plan] = {}
        self.grants_seen = 0
        self.dones_seen = [0] * bench.sensors
        self.last_grant: list[tuple[int, int] | None] = [None] * bench.sensors
        self.stopped = False

    def plan(self, sensor: int, plan: Plan) -> None:
        assert plan.cycle > self.bench.cycle, f"plan for cycle {plan.cycle} in {self.bench.cycle}"
        self.plans[sensor] = plan

    def next_cycle(self) -> int | None:
        return min((plan.cycle for plan in self.plans.values()), default=None)

    def act(self) -> None:
        """Carry out the plans of the next cycle."""
        due = self.bench.cycle + 1
        for sensor, plan in list(self.plans.items()):
            if plan.cycle != due:
                continue
            del self.plans[sensor]
            agent = self.bench.agents[sensor]
            if plan.action == "request":
                if plan.reread_of is not None:
                    self.bench.ledger.reread_origin[sensor] = plan.reread_of
                agent.request(plan.request)
                self.on_raised(sensor, plan.request)
            elif agent.valid and agent.req is plan.target:
                if plan.action == "withdraw":
                    agent.withdraw()
                else:
                    agent.request(plan.request)

    def observe(self) -> None:
        bench = self.bench
        for cycle, sensor, cls in bench.ledger.grants[self.grants_seen :]:
            self.last_grant[sensor] = (cycle, cls)
            plan = self.plans.get(sensor)
            if plan is not None and plan.action != "request":
                del self.plans[sensor]
            self.on_grant(sensor, cls, cycle)
        self.grants_seen = len(bench.ledger.grants)
        for sensor, agent in enumerate(bench.agents):
            if agent.dones > self.dones_seen[sensor]:
                self.dones_seen[sensor] = agent.dones
                self.on_done(sensor, bench.cycle)
        if self.stopped:
            return
        for sensor, agent in enumerate(bench.agents):
            if not agent.valid and not agent.low_after_grant and sensor not in self.plans:
                self.on_idle(sensor)

    def on_raised(self, sensor: int, request: dict) -> None:
        pass

    def on_grant(self, sensor: int, cls: int, cycle: int) -> None:
        pass

    def on_done(self, sensor: int, cycle: int) -> None:
        pass

    def on_idle(self, sensor: int) -> None:
        pass


class RoleTraffic(Traffic):
    """Fixed roles: "data" and "maint" ask again as soon as the grant lets them (polling faster
    than the bus; an init table), "alternate" and "alternate_maint" swap class at every grant
    (starting with DATA or MAINT), "reread" asks again REREAD_DELAY after each read's done, as a
    held sample's re-read does (section 6). A sensor first asks `start[sensor]` cycles after the
    next cycle (at once if not named)."""

    def __init__(
        self,
        bench: BudgetBench,
        roles: list[str],
        rng: random.Random,
        start: dict[int, int] | None = None,
    ) -> None:
        super().__init__(bench)
        self.roles = roles
        self.rng = rng
        maint_first = ("maint", "alternate_maint")
        self.next_class = [MAINT if role in maint_first else DATA for role in roles]
        first = bench.cycle + 1
        for sensor in range(bench.sensors):
            cycle = first + (start or {}).get(sensor, 0)
            self.plan(sensor, Plan(cycle, "request", self.request(self.next_class[sensor])))

    def request(self, cls: int) -> dict:
        return data_request(self.rng) if cls == DATA else maint_request(self.rng)

    def on_grant(self, sensor: int, cls: int, cycle: int) -> None:
        if self.roles[sensor].startswith("alternate"):
            self.next_class[sensor] = MAINT if cls == DATA else DATA

    def on_done(self, sensor: int, cycle: int) -> None:
        if self.roles[sensor] == "reread" and not self.stopped:
            grant_cycle, _ = self.last_grant[sensor]
            self.plan(
                sensor,
                Plan(cycle + REREAD_DELAY, "request", self.request(DATA), reread_of=grant_cycle),
            )

    def on_idle(self, sensor: int) -> None:
        if self.roles[sensor] != "reread":
            request = self.request(self.next_class[sensor])
            self.plan(sensor, Plan(self.bench.cycle + 1, "request", request))


class RandomTraffic(Traffic):
    """Random classes, random pauses from none to a bus round, re-reads after some reads, and now
    and then a restart that withdraws or replaces an ungranted request (section 6)."""

    DATA_SHARE = 0.7
    REREAD_SHARE = 0.3
    WITHDRAW_SHARE = 0.03
    REPLACE_SHARE = 0.03

    def __init__(self, bench: BudgetBench, rng: random.Random) -> None:
        super().__init__(bench)
        self.rng = rng
        self.reread_next = [False] * bench.sensors

    def pause(self) -> int:
        roll = self.rng.random()
        if roll < 0.5:
            return 1
        if roll < 0.8:
            return self.rng.randint(1, T_DATA)
        return self.rng.randint(1, self.bench.sensors * T_DATA)

    def on_raised(self, sensor: int, request: dict) -> None:
        roll = self.rng.random()
        later = self.bench.cycle + 1 + self.rng.randint(1, 2 * T_DATA)
        if roll < self.WITHDRAW_SHARE:
            self.plan(sensor, Plan(later, "withdraw", request, target=request))
        elif roll < self.WITHDRAW_SHARE + self.REPLACE_SHARE:
            self.plan(sensor, Plan(later, "replace", maint_request(self.rng), target=request))

    def on_grant(self, sensor: int, cls: int, cycle: int) -> None:
        self.reread_next[sensor] = cls == DATA and self.rng.random() < self.REREAD_SHARE

    def on_done(self, sensor: int, cycle: int) -> None:
        if self.reread_next[sensor]:
            self.reread_next[sensor] = False
            if not self.stopped:
                grant_cycle, _ = self.last_grant[sensor]
                reread = data_request(self.rng)
                self.plan(
                    sensor, Plan(cycle + REREAD_DELAY, "request", reread, reread_of=grant_cycle)
                )

    def on_idle(self, sensor: int) -> None:
        if self.reread_next[sensor]:
            return  # the read's done decides; nothing from this sensor before its re-read
        cls = DATA if self.rng.random() < self.DATA_SHARE else MAINT
        request = data_request(self.rng) if cls == DATA else maint_request(self.rng)
        self.plan(sensor, Plan(self.bench.cycle + self.pause(), "request", request))


async def drive(bench: BudgetBench, traffic: Traffic, cycles: int) -> None:
    """Run the traffic for `cycles` cycles, stepping only where something can happen."""
    end = bench.cycle + cycles
    while bench.cycle < end:
        traffic.act()
        await bench.step()
        # After a mismatch the stand-ins no longer follow the design (and can no longer skip).
        assert not bench.errors, f"cycle {bench.cycle}: {bench.errors[0]}"
        traffic.observe()
        last = min(bench.quiet_through(), end)
        upcoming = traffic.next_cycle()
        if upcoming is not None:
            last = min(last, upcoming - 1)
        await bench.skip_through(last)


def drain_cycles(sensors: int) -> int:
    """Generous: every sensor's request behind a full round and the aged accesses."""
    return 2 * (sensors + 2) * T_DATA + 4 * MAINT_AGE_CYCLES


async def drain(bench: BudgetBench, traffic: Traffic) -> None:
    """No new requests; run until every pending request is granted and answered."""
    traffic.stopped = True
    traffic.plans = {s: p for s, p in traffic.plans.items() if p.reread_of is not None}
    limit = bench.cycle + drain_cycles(bench.sensors)
    while any(a.valid or a.low_after_grant or a.outstanding for a in bench.agents) or traffic.plans:
        assert bench.cycle < limit, f"requests still pending in cycle {bench.cycle}"
        await drive(bench, traffic, T_DATA)


def largest_maint_wait(bench: BudgetBench) -> DataWait:
    return max(bench.ledger.closed, key=lambda w: (w.maint, w.waited))


# ------------------------------------------------------------------------------------------------
# Tests
# ------------------------------------------------------------------------------------------------

MAX_SENSORS = 8  # section 3: the largest configuration, for the watchdogs
RANDOM_ROUNDS = 25  # bus rounds of N reads in the random test
DIRECTED_ROUNDS = 6
RANDOM_CYCLES = MAX_SENSORS * RANDOM_ROUNDS * T_DATA + drain_cycles(MAX_SENSORS)
AGED_CYCLES = DIRECTED_ROUNDS * MAX_SENSORS * T_DATA + drain_cycles(MAX_SENSORS)
SPAN_CYCLES = DIRECTED_ROUNDS * (MAX_SENSORS + 2) * T_DATA + drain_cycles(MAX_SENSORS)
WATCHDOG_MARGIN = 1.1


@cocotb.test(timeout_time=watchdog_ns(int(WATCHDOG_MARGIN * RANDOM_CYCLES)), timeout_unit="ns")
async def random_traffic_bound(dut):
    """Random DATA and MAINT traffic with long transfers: every DATA wait within the bound."""
    check_figures()
    bench = BudgetBench(dut, "scheduler_budget_random_engine")
    await bench.start()
    sensors = bench.sensors
    traffic = RandomTraffic(bench, rng_for("scheduler_budget_random_traffic"))
    await drive(bench, traffic, sensors * RANDOM_ROUNDS * T_DATA)
    await drain(bench, traffic)
    bench.finish(min_grants=sensors * RANDOM_ROUNDS // 2)
    waits = bench.ledger.closed
    spans = bench.ledger.spans
    deepest = largest_maint_wait(bench)
    longest = max(waits, key=lambda w: w.waited)
    dut._log.info(
        f"{len(waits)} DATA waits ({bench.ledger.withdrawn} withdrawn), longest {longest.waited} "
        f"cycles with {longest.maint} MAINT grants; most MAINT grants {deepest.maint} in "
        f"{deepest.waited} cycles; {len(spans)} re-read spans, longest "
        f"{max(s.cycles for s in spans)}; aged gaps from {min(bench.ledger.aged_gaps)}; "
        f"{bench.skipped_cycles} of {bench.cycle} cycles skipped"
    )
    # The traffic must reach the region the bound is about.
    assert longest.waited >= MAINT_AGE_CYCLES, f"longest DATA wait {longest.waited} cycles"
    # Two MAINT grants in one wait at eight sensors. At four it takes sensors that read and ask
    # for MAINT at just the right moments, which this traffic does not hit; one is the goal there.
    maint_goal = 2 if sensors == MAX_SENSORS else 1
    assert deepest.maint >= maint_goal, f"most MAINT grants in one DATA wait {deepest.maint}"
    assert max(w.others for w in waits) == sensors - 1, "no DATA wait behind N-1 other reads"
    assert bench.ledger.withdrawn > 0, "no request was withdrawn or replaced"
    assert len(spans) >= 20 and any(s.maint > 0 for s in spans), f"{len(spans)} re-read spans"


@cocotb.test(timeout_time=watchdog_ns(int(WATCHDOG_MARGIN * AGED_CYCLES)), timeout_unit="ns")
async def aged_maint_twice_in_one_wait(dut):
    """A DATA request behind N-2 others with MAINT always pending sees two aged MAINT grants."""
    check_figures()
    bench = BudgetBench(dut, "scheduler_budget_aged_twice")
    await bench.start()
    sensors = bench.sensors
    # Sensor N-1 asks with everybody else in one cycle after reset, so the N-2 DATA sensors go
    # first (section 9: sensor 0 first after reset); sensor N-2 keeps a MAINT request pending.
    roles = ["data"] * (sensors - 2) + ["maint", "data"]
    waiting = sensors - 1
    traffic = RoleTraffic(bench, roles, rng_for("scheduler_budget_aged_twice_requests"))
    await drive(bench, traffic, DIRECTED_ROUNDS * sensors * T_DATA)
    await drain(bench, traffic)
    bench.finish(min_grants=DIRECTED_ROUNDS * (sensors - 1))
    first = next(w for w in bench.ledger.closed if w.sensor == waiting)
    dut._log.info(
        f"sensor {waiting}: pending from {first.start}, granted {first.grant} after {first.others} "
        f"reads and {first.maint} MAINT grants (at most {maint_grants_allowed(first.waited)}); "
        f"aged MAINT grants {bench.ledger.aged_gaps} cycles after the one before"
    )
    assert first.others == sensors - 2, f"the request waited for {first.others} reads"
    assert first.maint >= 2, (
        f"sensor {waiting} waited {first.waited} cycles and saw {first.maint} MAINT grants"
    )
    assert len(bench.ledger.aged_gaps) >= DIRECTED_ROUNDS, f"aged grants {bench.ledger.aged_gaps}"
    assert min(bench.ledger.aged_gaps) >= MAINT_AGE_CYCLES


@cocotb.test(timeout_time=watchdog_ns(int(WATCHDOG_MARGIN * SPAN_CYCLES)), timeout_unit="ns")
async def reread_span_near_budget(dut):
    """Re-reads behind N-1 other reads and the aged MAINT accesses: span and budget B."""
    check_figures()
    bench = BudgetBench(dut, "scheduler_budget_reread_span")
    await bench.start()
    sensors = bench.sensors
    # Sensor 0 re-reads after every read. Before its first read only sensor 2 reads, and sensor
    # N-1 waits with a MAINT request; sensor 0 asks so that its read takes the last grant before
    # that request ages, which then goes first in the span (section 9). Sensor 1 and the other
    # readers ask right after that grant; sensor 1 asks for MAINT after its read, and that
    # request ages inside the span: N-1 other reads and two aged accesses.
    grants_before_aging = -(-MAINT_AGE_CYCLES // T_DATA) - 1  # grants every T_DATA from cycle 0
    first_read = grants_before_aging * T_DATA
    roles = ["reread", "alternate"] + ["data"] * (sensors - 3) + ["alternate_maint"]
    start = {0: first_read - T_DATA + 1, 1: first_read + 1}
    start.update({sensor: first_read + 1 for sensor in range(3, sensors - 1)})
    traffic = RoleTraffic(bench, roles, rng_for("scheduler_budget_reread_requests"), start)
    await drive(bench, traffic, DIRECTED_ROUNDS * (sensors + 2) * T_DATA)
    await drain(bench, traffic)
    bench.finish(min_grants=DIRECTED_ROUNDS * sensors)
    spans = bench.ledger.spans
    dut._log.info(
        "re-read spans (cycles, other reads, MAINT): "
        f"{[(s.cycles, s.other_data, s.maint) for s in spans]}; limit N x T_DATA + k x T_MAINT + "
        f"{REREAD_HANDOFF}; B = {bus_budget(sensors)}, single-MAINT figure "
        f"{single_maint_span(sensors)}"
    )
    assert len(spans) >= DIRECTED_ROUNDS - 1, f"{len(spans)} spans"
    # Reached: N-1 other reads and two MAINT grants, which the single-MAINT figure does not hold.
    full = [s for s in spans if s.other_data == sensors - 1 and s.maint >= 2]
    assert full, "no span with N-1 other reads and two MAINT grants"
    assert any(s.cycles + DATA_NCS_LOW > single_maint_span(sensors) for s in full)


# ------------------------------------------------------------------------------------------------
# pytest entries: the default four sensors and the largest configuration
# ------------------------------------------------------------------------------------------------


def run_sensors(sensors: int, testcases: list[str]) -> None:
    import simrun

    simrun.run(
        toplevel="tb_scheduler",
        test_module="test_scheduler_budget",
        build_name=f"unit_scheduler_budget_n{sensors}",
        seed_name=f"scheduler_budget_n{sensors}",
        extra_sources=[WRAPPER],
        sources=SOURCES,
        parameters={"NUM_SENSORS": sensors},
        plusargs=[f"+num_sensors={sensors}"],
        testcase=testcases,
    )


def test_scheduler_budget_four_sensors():
    # With one of four sensors keeping MAINT pending, a DATA request waits behind at most two
    # reads, 2 x T_DATA + T_MAINT = 13,671 cycles between two MAINT grants, under the 15,625 of
    # the aging: the case of two aged grants in one wait needs more sensors.
    run_sensors(4, ["random_traffic_bound", "reread_span_near_budget"])


def test_scheduler_budget_eight_sensors():
    run_sensors(
        8, ["random_traffic_bound", "aged_maint_twice_in_one_wait", "reread_span_near_budget"]
    )
