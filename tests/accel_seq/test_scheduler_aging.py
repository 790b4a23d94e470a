"""Unit test of the scheduler's MAINT aging on a saturated bus (specification section 9).

Three sensors keep a DATA request valid at every grant opportunity (timed polling faster than
the bus), and the fourth raises a MAINT request. Section 9: DATA goes before MAINT until the
MAINT request has waited 15,625 cycles (one 3200 Hz period); then the next grant goes to MAINT.
The wait starts afresh after every MAINT grant and whenever no MAINT request is valid.

Expected grants come from that rule alone: every grant before the MAINT request has waited
MAINT_AGE_CYCLES is DATA, and the first grant at or after that cycle is the MAINT request.
The engine is a stand-in with short transfers (ready low from the accepting edge until a gap
after its one-cycle response), as in test_scheduler.py; around the aging time it stretches
a gap so that a grant opportunity falls one cycle before it or exactly on it.
"""

from __future__ import annotations

import random
import zlib
from pathlib import Path

import cocotb
import pkg_structs as ps
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

TESTS_DIR = Path(__file__).resolve().parent
REPO_ROOT = TESTS_DIR.parents[1]
SOURCES = [
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_accel_pkg.sv",
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_scheduler.sv",
]
WRAPPER = TESTS_DIR / "wrappers" / "tb_scheduler.sv"

CLK_PERIOD_NS = 20
NUM_SENSORS = 4
MAINT_SENSOR = 3
MAINT_AGE_CYCLES = 15_625  # section 9: one 3200 Hz period at 50 MHz
MAINT_REQUESTS = 4  # MAINT requests raised one after the other on the saturated bus
SAMPLE_CMD = {"read": 1, "addr": 0x32, "nbytes": 6, "wdata": [0] * 6}


def rng_for(name: str) -> random.Random:
    """A random generator fixed by a readable seed name."""
    return random.Random(zlib.crc32(name.encode()))


class SaturatedBus:
    """Sensors that always request, a stand-in engine, and the grant log."""

    def __init__(self, dut, rng: random.Random) -> None:
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.valid = [False] * NUM_SENSORS
        self.low_after_grant = [False] * NUM_SENSORS
        self.reqs = [self.data_request() for _ in range(NUM_SENSORS)]
        self.ready_from = 0
        self.rsp_cycle = None
        self.rsp = None
        # A cycle in which the engine is made ready, to put a grant opportunity exactly there.
        self.boundary = None
        self.grants: list[tuple[int, int, int]] = []  # (cycle, sensor, class)

    def data_request(self) -> dict:
        meta = {"timestamp": self.rng.randrange(1 << 32), "flags": 0, "seq": 0, "format": 0}
        return {"cls": ps.CLASS_DATA, "cmd": dict(SAMPLE_CMD), "meta": meta}

    def maint_request(self) -> dict:
        cmd = {"read": 0, "addr": 0x2D, "nbytes": 1, "wdata": [0x08, 0, 0, 0, 0, 0]}
        meta = {"timestamp": 0, "flags": 0, "seq": 0, "format": 0}
        return {"cls": ps.CLASS_MAINT, "cmd": cmd, "meta": meta}

    async def step(self, reset: bool = False) -> int:
        """One cycle; returns the granted sensor's one-hot grant vector."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        dut.rst_ni.value = 0 if reset else 1
        ready = not reset and self.cycle >= self.ready_from
        rsp = self.rsp if self.cycle == self.rsp_cycle else None
        valid = [self.valid[s] and not self.low_after_grant[s] for s in range(NUM_SENSORS)]
        dut.sensor_req_valid_i.value = sum(1 << s for s in range(NUM_SENSORS) if valid[s])
        dut.sensor_req_i.value = ps.pack_array("sensor_req_t", self.reqs)
        dut.spi_req_ready_i.value = int(ready)
        dut.spi_rsp_valid_i.value = int(rsp is not None)
        dut.spi_rsp_i.value = ps.pack("spi_rsp_t", **rsp) if rsp is not None else 0
        dut.apply_req_i.value = 0
        await ReadOnly()
        grant = int(dut.grant_o.value)
        spi_valid = int(dut.spi_req_valid_o.value)
        self.low_after_grant = [False] * NUM_SENSORS
        if reset:
            return 0
        if spi_valid and ready:
            # Accepted at this edge: a short transfer, its response, then a gap.
            request = ps.unpack("spi_req_t", int(dut.spi_req_o.value))
            self.rsp_cycle = self.cycle + 1 + self.rng.randint(0, 5)
            self.ready_from = self.rsp_cycle + self.rng.randint(1, 3)
            if self.boundary is not None and self.rsp_cycle < self.boundary <= self.ready_from + 12:
                self.ready_from = self.boundary
            self.rsp = {"sensor": request["sensor"], "read": request["cmd"]["read"], "rdata": [0] * 6}
        for sensor in range(NUM_SENSORS):
            if grant >> sensor & 1:
                assert valid[sensor], f"cycle {self.cycle}: grant to sensor {sensor} without a request"
                self.grants.append((self.cycle, sensor, self.reqs[sensor]["cls"]))
                # The controller drops its request for a cycle; a DATA sensor asks again at once
                # (polling faster than the bus), the MAINT sensor is done.
                self.low_after_grant[sensor] = True
                if sensor == MAINT_SENSOR:
                    self.valid[sensor] = False
                else:
                    self.reqs[sensor] = self.data_request()
        return grant


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def maint_aged_on_saturated_bus(dut):
    """DATA first until a MAINT request has waited 15,625 cycles, then that MAINT request."""
    rng = rng_for("scheduler_maint_aging")
    bus = SaturatedBus(dut, rng)
    dut.rst_ni.value = 0
    dut.sensor_req_valid_i.value = 0
    dut.spi_req_ready_i.value = 0
    dut.spi_rsp_valid_i.value = 0
    dut.apply_req_i.value = 0
    Clock(dut.clk_i, CLK_PERIOD_NS, unit="ns").start()
    for _ in range(3):
        await bus.step(reset=True)
    assert int(dut.num_sensors_o.value) == NUM_SENSORS, "test top built for another sensor count"
    for sensor in range(NUM_SENSORS):
        if sensor != MAINT_SENSOR:
            bus.valid[sensor] = True
    # Let the DATA sensors saturate the bus first, at a random phase.
    for _ in range(rng.randint(50, 120)):
        await bus.step()
    for request_index in range(MAINT_REQUESTS):
        bus.reqs[MAINT_SENSOR] = bus.maint_request()
        bus.valid[MAINT_SENSOR] = True
        raised = bus.cycle + 1  # first cycle in which the MAINT request is valid
        aged = raised + MAINT_AGE_CYCLES
        # Alternately a grant opportunity one cycle before the aging time (DATA still goes
        # first) and one exactly at it (MAINT goes first).
        bus.boundary = aged - 1 if request_index % 2 == 0 else aged
        first_grant_log = len(bus.grants)
        while bus.valid[MAINT_SENSOR]:
            await bus.step()
            assert bus.cycle <= aged + 64, f"MAINT request {request_index} not granted by cycle {bus.cycle}"
        grants = bus.grants[first_grant_log:]
        before = [g for g in grants if g[0] < aged]
        at_or_after = [g for g in grants if g[0] >= aged]
        assert len(before) > 20, f"request {request_index}: only {len(before)} grants while it waited"
        for cycle, sensor, cls in before:
            assert cls == ps.CLASS_DATA and sensor != MAINT_SENSOR, (
                f"request {request_index}: MAINT granted in cycle {cycle}, "
                f"{cycle - raised} cycles after it was raised (aging {MAINT_AGE_CYCLES})"
            )
        assert bus.boundary in [g[0] for g in grants], f"request {request_index}: no grant in cycle {bus.boundary}"
        assert at_or_after, f"request {request_index}: no grant after the aging time"
        cycle, sensor, cls = at_or_after[0]
        assert (sensor, cls) == (MAINT_SENSOR, ps.CLASS_MAINT), (
            f"request {request_index}: first grant after the aging time went to sensor {sensor}, "
            f"class {cls}, in cycle {cycle}"
        )
        dut._log.info(
            f"MAINT request {request_index}: raised in cycle {raised}, granted in cycle {cycle} "
            f"({cycle - raised} cycles later) after {len(before)} DATA grants"
        )
        bus.boundary = None
        # DATA keeps the bus for a while before the next MAINT request.
        for _ in range(rng.randint(1, 40)):
            await bus.step()


def test_scheduler_maint_aging():
    import simrun

    simrun.run(
        toplevel="tb_scheduler",
        test_module="test_scheduler_aging",
        build_name="unit_scheduler_aging",
        seed_name="scheduler_maint_aging",
        extra_sources=[WRAPPER],
        sources=SOURCES,
        parameters={"NUM_SENSORS": NUM_SENSORS},
        plusargs=[f"+num_sensors={NUM_SENSORS}"],
    )
