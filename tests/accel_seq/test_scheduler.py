"""Unit tests of ivory_scheduler: arbitration, hand-over to the bit engine, done and frame routing,
and apply.

The expected values come from a Python model of the specification (sections 9 and 13, and the
engine handshake of section 4.4): a grant only when the engine is
ready, no request is being handed to it and no apply is due; DATA before MAINT; round-robin
inside each class from after the last sensor granted in that class, sensor 0 first after
reset; the request and the frame metadata are captured at the grant and handed to the engine
in the next cycle; one done per grant to the owning sensor with the engine's read bytes and,
for DATA, one frame with the captured metadata; apply_ack in the first cycle the engine is
ready and nothing is being handed over, with no grant in that cycle nor the next.

The engine is a Python stand-in with short transfers: ready low from the accepting edge
until a gap after the one-cycle response, like the real engine. Sensors are Python agents
that follow the controller side of section 13 (a granted request falls in the next cycle).
Section 9 does not fix the cycle of done_o and frame_valid_o relative to the response; the
check allows the response cycle or the next one, at one latency for the whole run.
"""

from __future__ import annotations

import random
import zlib
from pathlib import Path

import cocotb
import pkg_structs as ps
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

TESTS_DIR = Path(__file__).resolve().parent
REPO_ROOT = TESTS_DIR.parents[1]
SOURCES = [
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_accel_pkg.sv",
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_scheduler.sv",
]
WRAPPER = TESTS_DIR / "wrappers" / "tb_scheduler.sv"

CLK_PERIOD_NS = 20
MAX_REPORTED_ERRORS = 20
DATA = ps.CLASS_DATA
MAINT = ps.CLASS_MAINT
SAMPLE_CMD = {"read": 1, "addr": 0x32, "nbytes": 6, "wdata": [0] * 6}


def rng_for(name: str) -> random.Random:
    """A random generator fixed by a readable seed name."""
    return random.Random(zlib.crc32(name.encode()))


def watchdog_ns(cycles: int) -> int:
    return cycles * CLK_PERIOD_NS


def configured_sensors() -> int:
    if "num_sensors" not in cocotb.plusargs:
        raise AssertionError("run without +num_sensors: the test cannot know the built count")
    return int(cocotb.plusargs["num_sensors"])


def random_meta(rng: random.Random) -> dict:
    return {
        "timestamp": rng.randrange(1 << 32),
        "flags": rng.randrange(256) & 0x1C,
        "seq": rng.randrange(256),
        "format": rng.randrange(256),
    }


def random_maint_cmd(rng: random.Random) -> dict:
    read = rng.randrange(2)
    return {
        "read": read,
        "addr": rng.randrange(64),
        "nbytes": 1,
        "wdata": [0 if read else rng.randrange(256)] + [0] * 5,
    }


def data_request(rng: random.Random) -> dict:
    return {"cls": DATA, "cmd": dict(SAMPLE_CMD), "meta": random_meta(rng)}


def maint_request(rng: random.Random) -> dict:
    return {"cls": MAINT, "cmd": random_maint_cmd(rng), "meta": random_meta(rng)}


def garbage_request(rng: random.Random) -> dict:
    """What the request lines may carry while valid is low."""
    cmd = {
        "read": rng.randrange(2),
        "addr": rng.randrange(64),
        "nbytes": rng.randint(1, 6),
        "wdata": [rng.randrange(256) for _ in range(6)],
    }
    return {"cls": rng.randrange(2), "cmd": cmd, "meta": random_meta(rng)}


# ------------------------------------------------------------------------------------------------
# Environment stand-ins
# ------------------------------------------------------------------------------------------------


class SensorAgent:
    """The controller side of one sensor: at most one request line set, dropped after grant."""

    def __init__(self, index: int) -> None:
        self.index = index
        self.valid = False
        self.req: dict = garbage_request(random.Random(index))
        self.low_after_grant = False
        self.grants = 0
        self.dones = 0
        self.frames: list[dict] = []

    def request(self, req: dict) -> None:
        assert not self.low_after_grant, "a granted request must fall for one cycle"
        self.valid = True
        self.req = req

    def withdraw(self) -> None:
        self.valid = False

    @property
    def outstanding(self) -> int:
        return self.grants - self.dones


class FakeEngine:
    """Bit engine handshake with short transfers.

    A request accepted at the end of cycle k runs for `duration` cycles; its response is valid
    in cycle k + 1 + duration; ready is low from cycle k + 1 until `gap` cycles after the
    response. While idle the engine may also hold ready low for a few cycles, but never in a
    cycle in which the scheduler hands over a request (the real engine stays ready between a
    grant and the hand-over).
    """

    def __init__(self, rng: random.Random, duration=(0, 6), gap=(1, 4), idle_block=0.0) -> None:
        self.rng = rng
        self.duration = duration
        self.gap = gap
        self.idle_block = idle_block
        self.reset()

    def reset(self) -> None:
        self.ready_from = 0
        self.rsp_cycle = None
        self.rsp = None
        self.accepted = 0

    def inputs(self, cycle: int, handing: bool) -> tuple[bool, dict | None]:
        if (
            self.idle_block
            and not handing
            and cycle >= self.ready_from
            and self.rng.random() < self.idle_block
        ):
            self.ready_from = cycle + self.rng.randint(1, 5)
        ready = cycle >= self.ready_from
        rsp = self.rsp if cycle == self.rsp_cycle else None
        return ready, rsp

    def accept(self, cycle: int, req: dict) -> None:
        duration = self.rng.randint(*self.duration)
        gap = self.rng.randint(*self.gap)
        self.rsp_cycle = cycle + 1 + duration
        self.ready_from = self.rsp_cycle + gap
        cmd = req["cmd"]
        if cmd["read"]:
            rdata = [self.rng.randrange(256) if i < cmd["nbytes"] else 0 for i in range(6)]
        else:
            rdata = [0] * 6
        self.rsp = {"sensor": req["sensor"], "read": cmd["read"], "rdata": rdata}
        self.accepted += 1


# ------------------------------------------------------------------------------------------------
# Model of the scheduler (section 9) and the bench
# ------------------------------------------------------------------------------------------------


class SchedulerModel:
    def __init__(self, sensors: int) -> None:
        self.sensors = sensors
        self.reset()

    def reset(self) -> None:
        self.last = {DATA: self.sensors - 1, MAINT: self.sensors - 1}
        self.handing = None  # request captured at a grant, handed over in this cycle
        self.block_after_ack = False
        self.owner = None  # granted transfer awaiting its response: (sensor, class, meta)

    def pick(self, valid: list[bool], reqs: list[dict], order=(DATA, MAINT)) -> int | None:
        """Round-robin inside each class, the classes in the given order (section 9)."""
        for cls in order:
            for step in range(1, self.sensors + 1):
                sensor = (self.last[cls] + step) % self.sensors
                if valid[sensor] and reqs[sensor]["cls"] == cls:
                    return sensor
        return None

    def expected(self, valid, reqs, ready: bool, apply_req: bool, order=(DATA, MAINT)) -> tuple[int | None, bool]:
        """(sensor granted or None, apply_ack) for the current cycle."""
        handing = self.handing is not None
        ack = apply_req and ready and not handing
        if not ready or handing or apply_req or self.block_after_ack:
            return None, ack
        return self.pick(valid, reqs, order), ack


class SchedulerBench:
    def __init__(self, dut, engine: FakeEngine) -> None:
        self.dut = dut
        self.sensors = configured_sensors()
        self.engine = engine
        self.model = SchedulerModel(self.sensors)
        self.agents = [SensorAgent(s) for s in range(self.sensors)]
        self.cycle = 0
        self.errors: list[str] = []
        self.apply_req = False
        self.apply_acks: list[int] = []
        self.grant_log: list[tuple[int, int, int]] = []  # (cycle, sensor, class)
        self.expect_done: list[dict] = []  # responses whose done (and frame) is due
        self.done_latency: set[int] = set()
        self.frames_seen = 0
        self.scramble_idle_lines = False
        self.garbage_rng = rng_for("scheduler_idle_lines")
        # Fairness: per sensor, DATA grants to others since its DATA request became pending.
        self.data_wait = [None] * self.sensors
        self.max_data_wait = 0
        self.req_width = ps.width("sensor_req_t")

    def error(self, text: str) -> None:
        if len(self.errors) < MAX_REPORTED_ERRORS:
            self.dut._log.error(text)
        self.errors.append(text)

    async def start(self) -> None:
        dut = self.dut
        dut.rst_ni.value = 0
        dut.sensor_req_valid_i.value = 0
        dut.sensor_req_i.value = 0
        dut.spi_req_ready_i.value = 0
        dut.spi_rsp_valid_i.value = 0
        dut.spi_rsp_i.value = 0
        dut.apply_req_i.value = 0
        Clock(dut.clk_i, CLK_PERIOD_NS, unit="ns").start()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        built = int(dut.num_sensors_o.value)
        assert built == self.sensors, f"test top built for {built} sensors, run for {self.sensors}"
        assert len(dut.sensor_req_i) == self.sensors * self.req_width
        assert len(dut.spi_req_o) == ps.width("spi_req_t")
        assert len(dut.frame_o) == ps.width("frame_req_t")
        await self.step(reset=True)
        await self.step(reset=True)

    # one cycle ------------------------------------------------------------------------------

    async def step(self, reset: bool = False) -> None:
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        where = f"cycle {self.cycle}"
        if reset:
            dut.rst_ni.value = 0
            for agent in self.agents:
                agent.valid = False
                agent.low_after_grant = False
            self.model.reset()
            self.engine.reset()
            self.expect_done.clear()
            self.apply_req = False
            self.data_wait = [None] * self.sensors
            for agent in self.agents:
                agent.grants = agent.dones
        else:
            dut.rst_ni.value = 1
        handing = self.model.handing is not None
        ready, rsp = self.engine.inputs(self.cycle, handing) if not reset else (False, None)
        valid = [agent.valid and not agent.low_after_grant for agent in self.agents]
        reqs = []
        for agent in self.agents:
            if self.scramble_idle_lines and not valid[agent.index]:
                agent.req = garbage_request(self.garbage_rng)
            reqs.append(agent.req)
        dut.sensor_req_valid_i.value = sum(1 << s for s in range(self.sensors) if valid[s])
        dut.sensor_req_i.value = ps.pack_array("sensor_req_t", reqs)
        dut.spi_req_ready_i.value = int(ready)
        dut.spi_rsp_valid_i.value = int(rsp is not None)
        dut.spi_rsp_i.value = ps.pack("spi_rsp_t", **rsp) if rsp is not None else 0
        dut.apply_req_i.value = int(self.apply_req)
        await ReadOnly()

        grant = int(dut.grant_o.value)
        done = int(dut.done_o.value)
        spi_valid = int(dut.spi_req_valid_o.value)
        frame_valid = int(dut.frame_valid_o.value)
        ack = int(dut.apply_ack_o.value)
        if reset:
            if grant or done or spi_valid or frame_valid or ack:
                self.error(
                    f"{where}: in reset grant {grant:#x} done {done:#x} spi_req_valid "
                    f"{spi_valid} frame_valid {frame_valid} apply_ack {ack}"
                )
            for agent in self.agents:
                agent.low_after_grant = False
            return

        # Grant and apply against the model.
        expected_sensor, expected_ack = self.model.expected(valid, reqs, ready, self.apply_req)
        expected_grant = 0 if expected_sensor is None else 1 << expected_sensor
        if grant != expected_grant:
            self.error(
                f"{where}: grant_o {grant:#x}, model {expected_grant:#x} (valid "
                f"{[int(v) for v in valid]}, classes {[r['cls'] for r in reqs]}, "
                f"ready {int(ready)}, "
                f"handing {int(handing)}, apply {int(self.apply_req)}, last {self.model.last})"
            )
        if grant & ~sum(1 << s for s in range(self.sensors) if valid[s]):
            self.error(f"{where}: grant_o {grant:#x} to a sensor without a valid request")
        if grant and self.model.owner is not None:
            self.error(f"{where}: grant while a transfer is outstanding")
        if ack != int(expected_ack):
            self.error(
                f"{where}: apply_ack_o {ack}, model {int(expected_ack)} (apply_req "
                f"{int(self.apply_req)}, ready {int(ready)}, handing {int(handing)}, last acks "
                f"{self.apply_acks[-2:]}, last grants {self.grant_log[-2:]})"
            )

        # Hand-over: the request captured at the grant, in the cycle after it.
        if spi_valid != int(handing):
            self.error(f"{where}: spi_req_valid_o {spi_valid}, model {int(handing)}")
        elif handing:
            spi_req = ps.unpack("spi_req_t", dut.spi_req_o.value)
            if spi_req != self.model.handing["spi_req"]:
                captured = self.model.handing["spi_req"]
                self.error(f"{where}: spi_req_o {spi_req}, captured {captured}")

        # Response: due done (and frame).
        if rsp is not None:
            owner = self.model.owner
            if owner is None:
                self.error(f"{where}: test error: response without a transfer")
            else:
                self.expect_done.append(
                    {"cycle": self.cycle, "sensor": owner[0], "cls": owner[1], "meta": owner[2],
                     "rdata": rsp["rdata"], "done": False, "frame": owner[1] != DATA}
                )
                self.model.owner = None
        self._check_done(done, frame_valid, where)

        # Advance the model and the environment to the next cycle.
        for agent in self.agents:
            agent.low_after_grant = False
        self._fairness(valid, reqs, grant)
        if ack:
            self.apply_acks.append(self.cycle)
            self.apply_req = False
        self.model.block_after_ack = bool(expected_ack)
        if handing and spi_valid and ready:
            self.engine.accept(self.cycle, self.model.handing["spi_req"])
            self.model.owner = self.model.handing["owner"]
        self.model.handing = None
        if expected_sensor is not None and grant == expected_grant:
            sensor = expected_sensor
            req = reqs[sensor]
            self.model.last[req["cls"]] = sensor
            self.model.handing = {
                "spi_req": {"sensor": sensor, "cmd": req["cmd"]},
                "owner": (sensor, req["cls"], dict(req["meta"])),
            }
            agent = self.agents[sensor]
            agent.grants += 1
            agent.valid = False
            agent.low_after_grant = True
            self.grant_log.append((self.cycle, sensor, req["cls"]))

    def _check_done(self, done: int, frame_valid: int, where: str) -> None:
        dut = self.dut
        rdata = ps.unpack("frame_req_t", dut.frame_o.value) if frame_valid else None
        done_rdata = None
        if done:
            done_rdata = [(int(dut.rdata_o.value) >> (8 * i)) & 0xFF for i in range(6)]
        if done:
            if done & (done - 1):
                self.error(f"{where}: done_o {done:#x} has more than one bit")
            sensor = done.bit_length() - 1
            match = next((e for e in self.expect_done if not e["done"]), None)
            if match is None or sensor != match["sensor"]:
                self.error(f"{where}: done_o {done:#x} without a response of that sensor ({match})")
            else:
                match["done"] = True
                self.done_latency.add(self.cycle - match["cycle"])
                self.agents[sensor].dones += 1
                if done_rdata != match["rdata"]:
                    self.error(f"{where}: rdata_o {done_rdata}, engine read {match['rdata']}")
        if frame_valid:
            match = next((e for e in self.expect_done if not e["frame"]), None)
            if match is None:
                self.error(f"{where}: frame_valid_o without a DATA response")
            else:
                match["frame"] = True
                self.done_latency.add(self.cycle - match["cycle"])
                expected = {key: match[key] for key in ("sensor", "meta", "rdata")}
                if rdata != expected:
                    self.error(f"{where}: frame_o {rdata}, expected {expected}")
                self.agents[match["sensor"]].frames.append(rdata)
                self.frames_seen += 1
        for event in self.expect_done:
            if self.cycle - event["cycle"] >= 1 and not (event["done"] and event["frame"]):
                self.error(f"{where}: response of cycle {event['cycle']} without done/frame")
                event["done"] = event["frame"] = True
        self.expect_done = [e for e in self.expect_done if not (e["done"] and e["frame"])]
        if len(self.done_latency) > 1:
            self.error(f"{where}: done/frame latency varies: {sorted(self.done_latency)}")
            self.done_latency = {min(self.done_latency)}

    def _fairness(self, valid, reqs, grant: int) -> None:
        granted = grant.bit_length() - 1 if grant else None
        granted_data = granted is not None and reqs[granted]["cls"] == DATA
        for sensor in range(self.sensors):
            pending = valid[sensor] and reqs[sensor]["cls"] == DATA
            if not pending or sensor == granted:
                self.data_wait[sensor] = None
                continue
            if self.data_wait[sensor] is None:
                self.data_wait[sensor] = 0
            if granted_data:
                self.data_wait[sensor] += 1
                self.max_data_wait = max(self.max_data_wait, self.data_wait[sensor])
                if self.data_wait[sensor] > self.sensors - 1:
                    self.error(
                        f"cycle {self.cycle}: sensor {sensor} DATA request waited "
                        f"{self.data_wait[sensor]} other DATA grants"
                    )

    # helpers --------------------------------------------------------------------------------

    async def run(self, cycles: int) -> None:
        for _ in range(cycles):
            await self.step()

    async def until_quiet(self, limit: int) -> None:
        """Run until no request is valid and every transfer is finished."""
        for _ in range(limit):
            await self.step()
            busy = any(a.valid or a.low_after_grant or a.outstanding for a in self.agents)
            if not busy and self.model.owner is None and self.model.handing is None:
                await self.run(3)
                return
        raise AssertionError(f"scheduler not quiet after {limit} cycles")

    def grants_since(self, cycle: int) -> list[tuple[int, int, int]]:
        return [g for g in self.grant_log if g[0] >= cycle]

    def finish(self, min_grants: int) -> None:
        assert len(self.grant_log) >= min_grants, f"only {len(self.grant_log)} grants"
        assert not self.errors, f"{len(self.errors)} mismatches; first: {self.errors[0]}"
        for agent in self.agents:
            assert agent.outstanding == 0, (
                f"sensor {agent.index}: {agent.outstanding} grants without done"
            )


def transfer_span(engine: FakeEngine) -> int:
    return 2 + engine.duration[1] + engine.gap[1] + 2


# ------------------------------------------------------------------------------------------------
# Tests
# ------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=watchdog_ns(3_000), timeout_unit="ns")
async def same_cycle_data_round_robin(dut):
    """DATA requests raised together are served back to back in round-robin order."""
    rng = rng_for("scheduler_same_cycle")
    engine = FakeEngine(rng, duration=(2, 5), gap=(1, 3))
    bench = SchedulerBench(dut, engine)
    await bench.start()
    n = bench.sensors
    await bench.run(3)

    # All N at once after reset: 0, 1, ..., N-1, each in the first cycle the engine allows.
    start = bench.cycle + 1
    for agent in bench.agents:
        agent.request(data_request(rng))
    await bench.until_quiet(n * transfer_span(engine) + 20)
    order = [g[1] for g in bench.grants_since(start)]
    assert order == list(range(n)), f"grant order {order} after reset"

    # Two INTs in the same cycle, then pairs at other positions of the pointer.
    for first, second in ((n - 1, 0), (min(2, n - 1), 0), (1 % n, n - 1)):
        if first == second:
            continue
        last = bench.model.last[DATA]
        start = bench.cycle + 1
        bench.agents[first].request(data_request(rng))
        bench.agents[second].request(data_request(rng))
        await bench.until_quiet(2 * transfer_span(engine) + 20)
        order = [g[1] for g in bench.grants_since(start)]
        expected = sorted((first, second), key=lambda s: (s - last - 1) % n)
        assert order == expected, f"pair {first},{second} after last {last}: order {order}"
    assert bench.frames_seen == len(bench.grant_log)
    bench.finish(min_grants=n)


@cocotb.test(timeout_time=watchdog_ns(3_000), timeout_unit="ns")
async def data_before_maint(dut):
    """DATA wins over MAINT; each class keeps its own round-robin pointer."""
    rng = rng_for("scheduler_data_before_maint")
    engine = FakeEngine(rng, duration=(1, 4), gap=(1, 2))
    bench = SchedulerBench(dut, engine)
    await bench.start()
    n = bench.sensors
    await bench.run(2)
    start = bench.cycle + 1
    # MAINT from every sensor but the last, DATA from the last, all in the same cycle.
    for agent in bench.agents[:-1]:
        agent.request(maint_request(rng))
    bench.agents[-1].request(data_request(rng))
    await bench.until_quiet((n + 1) * transfer_span(engine) + 20)
    grants = bench.grants_since(start)
    assert grants[0][1:] == (n - 1, DATA), f"first grant {grants[0]}"
    assert [g[1] for g in grants[1:]] == list(range(n - 1)), f"MAINT order {grants[1:]}"
    assert all(g[2] == MAINT for g in grants[1:])
    # The MAINT pointer is at n-2 and the DATA pointer at n-1: MAINT from everybody goes
    # n-1, 0, ...; a DATA request arriving meanwhile is served at the next opportunity.
    start = bench.cycle + 1
    for agent in bench.agents:
        agent.request(maint_request(rng))
    await bench.step()
    # Sensor 0's MAINT request, still ungranted, is replaced by a DATA request.
    assert not bench.agents[0].low_after_grant
    bench.agents[0].request(data_request(rng))
    await bench.until_quiet((n + 2) * transfer_span(engine) + 20)
    grants = bench.grants_since(start)
    assert grants[0][1:] == (n - 1, MAINT), f"MAINT pointer not kept separately: {grants[:2]}"
    # Frames only for DATA grants.
    data_grants = sum(1 for g in bench.grant_log if g[2] == DATA)
    assert bench.frames_seen == data_grants, (
        f"{bench.frames_seen} frames for {data_grants} DATA grants"
    )
    bench.finish(min_grants=2 * n)


@cocotb.test(timeout_time=watchdog_ns(2_000), timeout_unit="ns")
async def metadata_captured_at_grant(dut):
    """The frame carries the metadata of the grant cycle, not what the lines carry later."""
    rng = rng_for("scheduler_meta_at_grant")
    engine = FakeEngine(rng, duration=(6, 10), gap=(1, 2))
    bench = SchedulerBench(dut, engine)
    await bench.start()
    await bench.run(2)
    for sensor in range(bench.sensors):
        agent = bench.agents[sensor]
        agent.request(data_request(rng))
        granted_meta = None
        for _ in range(40):
            # Ungranted metadata may change every cycle (newer timestamp, OVERRUN).
            if agent.valid and not agent.low_after_grant:
                agent.req = {"cls": DATA, "cmd": dict(SAMPLE_CMD), "meta": random_meta(rng)}
            before = agent.grants
            await bench.step()
            if agent.grants > before:
                granted_meta = dict(agent.req["meta"])
                # After the grant the lines change: a new read pending with other metadata.
                agent.req = {"cls": DATA, "cmd": dict(SAMPLE_CMD), "meta": random_meta(rng)}
                await bench.step()
                agent.request(agent.req)
                break
        assert granted_meta is not None, f"sensor {sensor} never granted"
        await bench.until_quiet(3 * transfer_span(engine) + 20)
        assert agent.frames[0]["meta"] == granted_meta, (
            f"sensor {sensor}: frame meta {agent.frames[0]['meta']}, at grant {granted_meta}"
        )
        assert agent.frames[1]["meta"] != granted_meta
        agent.frames.clear()
    bench.finish(min_grants=2 * bench.sensors)


@cocotb.test(timeout_time=watchdog_ns(3_000), timeout_unit="ns")
async def no_grant_while_outstanding(dut):
    """With every sensor requesting, nothing is granted between a grant and its response."""
    rng = rng_for("scheduler_outstanding")
    engine = FakeEngine(rng, duration=(15, 25), gap=(1, 1))
    bench = SchedulerBench(dut, engine)
    await bench.start()
    for agent in bench.agents:
        agent.request(data_request(rng) if agent.index % 2 else maint_request(rng))
    for _ in range(600):
        await bench.step()
        for agent in bench.agents:
            if not agent.valid and not agent.low_after_grant and not agent.outstanding:
                agent.request(data_request(rng) if rng.random() < 0.5 else maint_request(rng))
    for agent in bench.agents:
        agent.withdraw()
    await bench.until_quiet(transfer_span(engine) + 40)
    cycles = [g[0] for g in bench.grant_log]
    spacing = min(b - a for a, b in zip(cycles, cycles[1:]))
    assert spacing >= 2 + 15 + 1, f"grants {spacing} cycles apart"
    bench.finish(min_grants=15)


@cocotb.test(timeout_time=watchdog_ns(4_000), timeout_unit="ns")
async def apply_between_transfers(dut):
    """apply_ack only with the engine ready and nothing handed over; no grant then or next."""
    rng = rng_for("scheduler_apply")
    engine = FakeEngine(rng, duration=(4, 8), gap=(1, 3))
    bench = SchedulerBench(dut, engine)
    await bench.start()
    await bench.run(2)

    # Idle bus, requests pending: the ack comes in the same cycle and two cycles go ungranted.
    bench.apply_req = True
    for agent in bench.agents:
        agent.request(data_request(rng))
    first = bench.cycle + 1
    await bench.run(4)
    assert bench.apply_acks == [first], f"apply_ack cycles {bench.apply_acks}, expected {first}"
    first_grant = bench.grants_since(first)[0]
    assert first_grant[0] == first + 2, f"first grant after the ack: {first_grant}"

    # Apply requested while a transfer is on the bus: ack in the first ready cycle after it.
    await bench.step()
    bench.apply_req = True
    await bench.run(3 * transfer_span(engine))
    assert len(bench.apply_acks) == 2

    # Apply raised in the cycle of a hand-over: no ack in it.
    await bench.until_quiet(6 * transfer_span(engine) + 40)
    bench.agents[0].request(data_request(rng))
    await bench.step()
    assert bench.agents[0].low_after_grant, "test set-up: the request was not granted"
    bench.apply_req = True
    hand_over = bench.cycle + 1
    await bench.run(transfer_span(engine) + 4)
    assert len(bench.apply_acks) == 3 and bench.apply_acks[-1] > hand_over

    # Random applies under random load. A new APPLY is not raised in the cycle right after an
    # ack: a register write takes longer, and the spec leaves open whether apply_req may still
    # be high in that cycle.
    for _ in range(800):
        recent_ack = bench.apply_acks and bench.cycle + 1 - bench.apply_acks[-1] < 2
        if not bench.apply_req and not recent_ack and rng.random() < 0.03:
            bench.apply_req = True
        for agent in bench.agents:
            if not agent.valid and not agent.low_after_grant and rng.random() < 0.2:
                agent.request(data_request(rng) if rng.random() < 0.6 else maint_request(rng))
        await bench.step()
    bench.apply_req = False
    for agent in bench.agents:
        agent.withdraw()
    await bench.until_quiet(transfer_span(engine) + 40)
    assert len(bench.apply_acks) >= 10
    bench.finish(min_grants=40)


@cocotb.test(timeout_time=watchdog_ns(3_000), timeout_unit="ns")
async def maint_behind_continuous_data(dut):
    """A MAINT request waits while DATA keeps coming and is granted once DATA stops."""
    rng = rng_for("scheduler_maint_behind_data")
    engine = FakeEngine(rng, duration=(2, 4), gap=(1, 2))
    bench = SchedulerBench(dut, engine)
    await bench.start()
    n = bench.sensors
    maint_sensor = 1 % n
    data_sensors = [s for s in range(n) if s != maint_sensor] or [maint_sensor]
    bench.agents[maint_sensor].request(maint_request(rng))
    feeding = True
    stop_cycle = None
    for index in range(500):
        if index == 400:
            feeding = False
            stop_cycle = bench.cycle
        for sensor in data_sensors:
            agent = bench.agents[sensor]
            if feeding and sensor != maint_sensor and not agent.valid and not agent.low_after_grant:
                agent.request(data_request(rng))
        await bench.step()
    maint_grants = [g for g in bench.grant_log if g[2] == MAINT]
    if n > 1:
        assert len(maint_grants) == 1 and maint_grants[0][0] > stop_cycle, (
            f"MAINT grants {maint_grants}, DATA stopped at cycle {stop_cycle}"
        )
        data_grants = [g for g in bench.grant_log if g[2] == DATA]
        assert len(data_grants) >= 40
    await bench.until_quiet(transfer_span(engine) * (n + 1) + 20)
    bench.finish(min_grants=10)


@cocotb.test(timeout_time=watchdog_ns(14_000), timeout_unit="ns")
async def random_load_fairness(dut):
    """Random requests, classes, withdrawals and engine timing against the model."""
    bench_rng = rng_for("scheduler_random_load")
    engine = FakeEngine(
        rng_for("scheduler_random_engine"), duration=(0, 6), gap=(1, 4), idle_block=0.05
    )
    bench = SchedulerBench(dut, engine)
    bench.scramble_idle_lines = True
    await bench.start()
    for _ in range(5_000):
        for agent in bench.agents:
            if agent.low_after_grant:
                continue
            if not agent.valid:
                if bench_rng.random() < 0.15:
                    if bench_rng.random() < 0.7:
                        agent.request(data_request(bench_rng))
                    else:
                        agent.request(maint_request(bench_rng))
            else:
                roll = bench_rng.random()
                if roll < 0.01:
                    agent.withdraw()  # a restart withdraws an ungranted request
                elif roll < 0.02:
                    agent.request(maint_request(bench_rng))  # or replaces it
                elif agent.req["cls"] == DATA and roll < 0.2:
                    agent.req = dict(agent.req, meta=random_meta(bench_rng))
        await bench.step()
    for agent in bench.agents:
        agent.withdraw()
    await bench.until_quiet(transfer_span(engine) + 40)
    assert bench.max_data_wait >= 1, "load never made a DATA request wait"
    classes = {g[2] for g in bench.grant_log}
    assert classes == {DATA, MAINT}
    bench.finish(min_grants=300)


@cocotb.test(timeout_time=watchdog_ns(2_000), timeout_unit="ns")
async def reset_with_transfer_outstanding(dut):
    """Reset during a transfer: no done for it, pointers back to sensor 0."""
    rng = rng_for("scheduler_reset")
    engine = FakeEngine(rng, duration=(10, 12), gap=(1, 2))
    bench = SchedulerBench(dut, engine)
    await bench.start()
    n = bench.sensors
    for agent in bench.agents:
        agent.request(data_request(rng))
    await bench.run(2 + transfer_span(engine))  # sensor 0 done, sensor 1 on the bus
    assert bench.model.owner is not None or bench.model.handing is not None
    for _ in range(3):
        await bench.step(reset=True)
    start = bench.cycle + 1
    for agent in reversed(bench.agents):
        agent.request(data_request(rng))
    await bench.until_quiet(n * transfer_span(engine) + 20)
    order = [g[1] for g in bench.grants_since(start)]
    assert order == list(range(n)), f"order after reset {order}"
    bench.finish(min_grants=n + 1)


# ------------------------------------------------------------------------------------------------
# pytest entries: the default four sensors and the largest configuration
# ------------------------------------------------------------------------------------------------


def run_sensors(sensors: int, seed_name: str) -> None:
    import simrun

    simrun.run(
        toplevel="tb_scheduler",
        test_module="test_scheduler",
        build_name=f"unit_scheduler_n{sensors}",
        seed_name=seed_name,
        extra_sources=[WRAPPER],
        sources=SOURCES,
        parameters={"NUM_SENSORS": sensors},
        plusargs=[f"+num_sensors={sensors}"],
    )


def test_scheduler_four_sensors():
    run_sensors(4, "scheduler_four_sensors")


def test_scheduler_eight_sensors():
    run_sensors(8, "scheduler_eight_sensors")
