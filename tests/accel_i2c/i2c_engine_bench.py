"""Bench of the I2C bit engine (tb_i2c_engine): bus, two ADXL345 targets, monitor, edge checker.
Expected values come from the specification (sections 4.1 to 4.8) and the bench's own register
model: the bytes on the wire, the response fields, the lengths of section 4.4 and the edge-exact
bit timing of sections 4.2, 4.3 and 4.5 on the engine's output enables.
"""

from __future__ import annotations

import bisect
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer

import i2c_structs as structs
from i2c_bus import CLK_NS, CLK_PS, I2cBus, now_ps, read_bit
from i2c_monitor import I2cBusMonitor
from i2c_target import (
    ADDR_ALT_HIGH,
    ADDR_ALT_LOW,
    READ_ONLY_REGS,
    REG_COUNT,
    REG_INT_SOURCE,
    Adxl345I2cTarget,
    power_on_registers,
)

CLOCK_PHASE_PS = 1000  # rising edge k at 1 ns + k * 20 ns
ABSENT_ADDR = 0x2A  # no target answers here
SYNC_STAGES = 2  # ivory_accel_pkg::SyncStages
NUM_SENSORS = 2  # the wrapper keeps the default slot count; requests name a slot below it
# Registers with no side effect on reads or writes (THRESH_TAP .. TAP_AXES).
RW_SPAN = (0x1D, 0x2A)
# BUS_STUCK is decided stretch_limit cycles after the release; the spec does not pin the
# count's first cycle, so the bench takes a few cycles either way of synchronizer depth.
STUCK_SLACK_CYCLES = SYNC_STAGES + 2


def config_from_plusargs():
    """The build's bus timing, passed by the pytest function as plusargs."""
    args = cocotb.plusargs
    try:
        low = int(args["scl_low"])
        high = int(args["scl_high"])
        limit = int(args["stretch_limit"])
    except KeyError as error:
        raise RuntimeError(f"plusarg {error} missing: the build's timing is unknown") from error
    return {"low": low, "high": high, "stretch_limit": limit}


def edge_at_or_after(time_ps):
    """Index of the first rising clock edge at or after time_ps."""
    return -((CLOCK_PHASE_PS - time_ps) // CLK_PS)


def edge_before(time_ps):
    """Index of the last rising clock edge at or before time_ps."""
    return (time_ps - CLOCK_PHASE_PS) // CLK_PS


class Timing:
    """Cycle figures of the specification for one configuration."""

    def __init__(self, low, high, stretch_limit):
        self.low = low  # L
        self.high = high  # Hc
        self.stretch_limit = stretch_limit
        self.quarter = low // 4  # Q
        self.latest_change = low // 2  # SDA change at the latest, counted from the SCL pull
        self.period = low + high + SYNC_STAGES  # P
        self.bus_free = low + 3  # earliest accepting edge after the STOP's edge

    def write_cycles(self, nbytes, nack_at=None):
        """Section 4.4: S + (19 + 9n) P; nack_at: 'address' or the index of the byte after the
        address (0 register, 1.. data) that was not acknowledged."""
        if nack_at == "address":
            clocks = 9
        elif nack_at is not None:
            clocks = 9 * (nack_at + 2)
        else:
            clocks = 18 + 9 * nbytes
        return self.high + (clocks + 1) * self.period

    def read_cycles(self, nbytes, nack_at=None):
        """Section 4.4: 2 Hc + (29 + 9n) P; nack_at: 'address', 'register' or 'read_address'."""
        if nack_at == "address":
            return self.high + 10 * self.period
        if nack_at == "register":
            return self.high + 19 * self.period
        if nack_at == "read_address":
            return 2 * self.high + 29 * self.period
        return 2 * self.high + (29 + 9 * nbytes) * self.period


class EdgeChecker:
    """Edge-exact timing of the engine's outputs (sections 4.2, 4.3, 4.5), from the output
    enables as they change at rising edges and the SCL pin's rise times.

    - SCL low phase: release - pull = L.
    - high phase: the next pull (or the SDA change of Sr / STOP) comes Hc + 1 edges after
      the first edge at which the SCL pin is high (Hc cycles of the synchronizer output).
    - SDA changes while the master pulls SCL: Q + 1 edges after the first edge at which the
      SCL pin is low (Q cycles of the synchronizer output), or pull + floor(L / 2) if that
      is earlier.
    - START at idle: at the accepting edge; SCL pull Hc edges after START and after Sr.
    - bus clear: once SDA reads high, a START Hc + 1 edges after SCL read high (no SCL pull
      between) and a STOP Hc edges after that START.
    """

    def __init__(self, bench):
        self.bench = bench
        self.timing = bench.timing
        self.violations = []
        self.enabled = True
        self.reset_state()

    def reset_state(self):
        self.active = False  # between START and STOP
        self.scl_pulled = False
        self.sda_pulled = False
        self.last_pull = None
        self.last_release = None
        self.last_sda_low_edge = None  # START or Sr
        self.pending_start_hold = False
        self.stuck_response = False
        self.clearing = False  # from a bus_clear_o pulse to the bus clear's STOP
        self.clear_start_edge = None

    def _bad(self, edge, text):
        self.violations.append(f"edge {edge}: {text}")

    def seen_high_edge(self, release_edge):
        rise_ps = self.bench.scl_rise_after(release_edge)
        if rise_ps is None:
            return None
        return edge_at_or_after(rise_ps)

    def seen_low_edge(self, pull_edge):
        fall_ps = self.bench.scl_fall_after(pull_edge)
        if fall_ps is None:
            return None
        return edge_at_or_after(fall_ps)

    def bus_clear_started(self):
        self.clearing = True
        self.clear_start_edge = None

    def response(self, rsp):
        """A response ends the transfer: the next clock is not tied to the last release."""
        self.active = False
        self.last_release = None
        self.pending_start_hold = False
        self.clearing = False
        self.clear_start_edge = None

    def step(self, edge, scl_oe, sda_oe, rsp=None):
        timing = self.timing
        self.stuck_response = rsp is not None and rsp["err"] == structs.ERR_BUS_STUCK
        scl_changed = scl_oe != self.scl_pulled
        sda_changed = sda_oe != self.sda_pulled
        if not self.enabled:
            self.scl_pulled, self.sda_pulled = scl_oe, sda_oe
            return
        if scl_changed and sda_changed:
            self._bad(edge, "SCL and SDA enables changed at the same edge")
        if sda_changed:
            self._sda_change(edge, sda_oe, scl_oe)
        if scl_changed:
            if scl_oe:
                self._scl_pull(edge)
            else:
                if self.last_pull is not None and edge - self.last_pull != timing.low:
                    low = edge - self.last_pull
                    self._bad(edge, f"SCL low phase {low} cycles, not L = {timing.low}")
                self.last_release = edge
        self.scl_pulled, self.sda_pulled = scl_oe, sda_oe
        if rsp is not None:
            self.response(rsp)

    def _after_high_phase(self, edge, what):
        timing = self.timing
        if self.last_release is None:
            return
        seen = self.seen_high_edge(self.last_release)
        if seen is None:
            self._bad(edge, f"{what} with SCL never seen high after the release")
            return
        if edge - seen != timing.high + 1:
            self._bad(
                edge,
                f"{what} {edge - seen} edges after SCL read high at the pin (edge {seen}), not "
                f"Hc + 1 = {timing.high + 1}",
            )

    def _scl_pull(self, edge):
        timing = self.timing
        if self.clear_start_edge is not None:
            self._bad(edge, "SCL pulled between the bus clear's START and its STOP")
        if self.pending_start_hold:
            if edge - self.last_sda_low_edge != timing.high:
                self._bad(
                    edge,
                    f"t_HD;STA {edge - self.last_sda_low_edge} cycles, not Hc = {timing.high}",
                )
            self.pending_start_hold = False
        else:
            self._after_high_phase(edge, "SCL pull")
        self.last_pull = edge

    def _sda_change(self, edge, sda_oe, scl_oe):
        timing = self.timing
        bench = self.bench
        if self.scl_pulled:
            if self.last_pull is None:
                self._bad(edge, "SDA enable changed in a low phase with no SCL pull seen")
                return
            latest = self.last_pull + timing.latest_change
            seen = self.seen_low_edge(self.last_pull)
            expected = latest if seen is None else min(seen + timing.quarter + 1, latest)
            if edge != expected:
                self._bad(
                    edge,
                    f"SDA enable changed {edge - self.last_pull} edges after the SCL pull; SCL "
                    f"read low at the pin at edge {seen}, so the change belongs at edge "
                    f"{expected} (Q + 1 = {timing.quarter + 1} after it, at the latest pull + "
                    f"{timing.latest_change})",
                )
            return
        # SCL released by the master: START, Sr, STOP, or giving up a held bus.
        if bench.scl_pin_at_edge(edge) == 0:
            if sda_oe or not self.stuck_response:
                self._bad(edge, "SDA enable changed while SCL was released but still low")
            self.active = False
            return
        if self.clearing:
            if sda_oe and self.clear_start_edge is None:
                self._after_high_phase(edge, "bus clear's START")
                self.clear_start_edge = edge
            elif not sda_oe and self.clear_start_edge is not None:
                if edge - self.clear_start_edge != timing.high:
                    self._bad(
                        edge,
                        f"bus clear's STOP {edge - self.clear_start_edge} cycles after its "
                        f"START, not Hc = {timing.high}",
                    )
                self.clearing = False
                self.clear_start_edge = None
                self.last_release = None
            else:
                self._bad(edge, "SDA enable changed with SCL released in a bus clear")
            return
        if sda_oe:
            if self.active:
                self._after_high_phase(edge, "repeated START")
            else:
                accepted = bench.last_accept_edge
                if accepted is None or accepted > edge:
                    self._bad(edge, f"START at edge {edge} with no request accepted")
                elif accepted != edge and bench.bus_free_at(accepted):
                    self._bad(
                        edge,
                        f"START at edge {edge}; the request was accepted at edge {accepted} "
                        "with the bus free, where the START belongs",
                    )
                elif accepted == edge and bench.bus_free_at(accepted) is False:
                    self._bad(edge, f"START at edge {edge} with the bus not free")
            self.active = True
            self.last_sda_low_edge = edge
            self.pending_start_hold = True
        else:
            self._after_high_phase(edge, "STOP")
            self.active = False


class EngineBench:
    """The engine, two ADXL345 targets (0x53 and 0x1D), the bus, the monitor and the model."""

    def __init__(self, dut, name, exact=True, rise_ns=None, fall_ns=None):
        self.dut = dut
        self.name = name
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}:{name}")
        cfg = config_from_plusargs()
        self.timing = Timing(cfg["low"], cfg["high"], cfg["stretch_limit"])
        self.exact = exact
        if exact:
            rise_ns = fall_ns = 19.999  # follows the pad within the cycle
        self.bus = I2cBus(
            dut,
            self.rng,
            CLOCK_PHASE_PS,
            rise_ns=300 if rise_ns is None else rise_ns,
            fall_ns=100 if fall_ns is None else fall_ns,
        )
        self.targets = [
            Adxl345I2cTarget(
                self.bus, ADDR_ALT_LOW, "adxl_0x53", seed=self.rng.randrange(1 << 30)
            ),
            Adxl345I2cTarget(
                self.bus, ADDR_ALT_HIGH, "adxl_0x1d", seed=self.rng.randrange(1 << 30)
            ),
        ]
        self.model = {target.address: power_on_registers() for target in self.targets}
        self.monitor = I2cBusMonitor(self.bus, dut.rst_ni, name=f"{name}: monitor")
        self.checker = EdgeChecker(self)
        self.scl_changes: list[tuple[int, int]] = [(0, 1)]
        self.sda_changes: list[tuple[int, int]] = [(0, 1)]
        self.bus.listen(self._record_wire)
        self.responses: list[tuple[int, dict]] = []
        self.rsp_event = Event()
        self.accepts: list[int] = []
        self.last_accept_edge = None
        self.bus_clear_edges: list[int] = []
        self.scl_release_edges: list[int] = []
        self.ready_edges: list[tuple[int, int]] = []
        self.reset_release_edge = None
        self.in_reset = True
        self.problems: list[str] = []
        self.issued = 0
        self.cut_requests = 0  # accepted, then cut by reset: no response

    # ------------------------------------------------------------------------------------------
    # Start-up and sampling

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        dut.req_valid_i.value = 0
        dut.req_i.value = 0
        # Every test's clock has its rising edges at 1 ns + k * 20 ns of simulated time, so an
        # edge index is a function of the time alone.
        await Timer((CLOCK_PHASE_PS - now_ps()) % CLK_PS or CLK_PS, unit="ps")
        Clock(dut.clk_i, CLK_NS, unit="ns").start()
        assert len(dut.req_i) == structs.REQ_WIDTH, (
            f"req_i is {len(dut.req_i)} bits; the specification's i2c_req_t is {structs.REQ_WIDTH}"
        )
        assert len(dut.rsp_o) == structs.RSP_WIDTH, (
            f"rsp_o is {len(dut.rsp_o)} bits; the specification's i2c_rsp_t is {structs.RSP_WIDTH}"
        )
        await Timer(3 * CLK_NS + CLK_NS // 2, unit="ns")
        await ReadOnly()
        self._check_released("during reset")
        await FallingEdge(dut.clk_i)
        self.bus.start()
        self.monitor.start()
        cocotb.start_soon(self._sample())
        await Timer(CLK_NS * self.rng.randrange(2, 6), unit="ns")
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.in_reset = False
        self.reset_release_edge = edge_before(now_ps()) + 1

    def _check_released(self, when):
        scl = read_bit(self.dut.scl_oe_o)
        sda = read_bit(self.dut.sda_oe_o)
        assert scl == 0 and sda == 0, f"{when}: scl_oe_o={scl} sda_oe_o={sda}, both must be 0"

    def _record_wire(self, line, level, time_ps):
        (self.scl_changes if line == "scl" else self.sda_changes).append((time_ps, level))

    def _pin_at(self, changes, time_ps):
        index = bisect.bisect_right(changes, (time_ps, 2)) - 1
        return changes[index][1]

    def scl_pin_at_edge(self, edge):
        return self._pin_at(self.scl_changes, CLOCK_PHASE_PS + edge * CLK_PS)

    def scl_rise_after(self, edge):
        """Time of the first SCL pin rise after rising edge `edge`, or None."""
        edge_ps = CLOCK_PHASE_PS + edge * CLK_PS
        if self._pin_at(self.scl_changes, edge_ps) == 1:
            return edge_ps
        index = bisect.bisect_right(self.scl_changes, (edge_ps, 2))
        for time_ps, level in self.scl_changes[index:]:
            if level == 1:
                return time_ps
        return None

    def scl_fall_after(self, edge):
        """Time of the first SCL pin fall after rising edge `edge` (the edge's own time when
        the pin is already low there), or None."""
        edge_ps = CLOCK_PHASE_PS + edge * CLK_PS
        if self._pin_at(self.scl_changes, edge_ps) == 0:
            return edge_ps
        index = bisect.bisect_right(self.scl_changes, (edge_ps, 2))
        for time_ps, level in self.scl_changes[index:]:
            if level == 0:
                return time_ps
        return None

    def scl_seen_high_since(self, release_edge, edge):
        rise = None if release_edge is None else self.scl_rise_after(release_edge)
        return rise is not None and edge_at_or_after(rise) < edge

    def pin_at_edge(self, line, edge):
        changes = self.scl_changes if line == "scl" else self.sda_changes
        return self._pin_at(changes, CLOCK_PHASE_PS + edge * CLK_PS)

    def _check_levels(self, edge):
        """scl_level_o / sda_level_o: the pins through the synchronizer, so the pin as it
        was at one of the last SYNC_STAGES + 1 edges."""
        if self.reset_release_edge is not None and edge <= self.reset_release_edge + SYNC_STAGES:
            return  # the synchronizer still shows its reset value
        for line, handle in (("scl", self.dut.scl_level_o), ("sda", self.dut.sda_level_o)):
            value = read_bit(handle)
            earlier = {self.pin_at_edge(line, edge - back) for back in range(1, SYNC_STAGES + 2)}
            if value not in earlier:
                self.problems.append(
                    f"edge {edge}: {line}_level_o = {value}, the pin was {sorted(earlier)} at "
                    f"the last {SYNC_STAGES + 1} edges"
                )

    def bus_free_at(self, edge):
        """True when both pins were high at every edge of the last L + 4 before `edge` (the
        engine sees the bus free), False when either was low in the last L - 2 (it cannot),
        None in between."""
        low = self.timing.low
        recent = [
            self.pin_at_edge("scl", earlier) and self.pin_at_edge("sda", earlier)
            for earlier in range(edge - low - 4, edge)
        ]
        if all(recent):
            return True
        if not all(recent[-(low - 2):]):
            return False
        return None

    async def _sample(self):
        """Snapshot in the middle of every cycle: outputs as the last rising edge left them,
        inputs as the next rising edge will take them."""
        dut = self.dut
        last_ready = None
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            edge = edge_before(now_ps())
            if self.in_reset:
                self._check_released(f"edge {edge}, reset low")
                self.checker.reset_state()
                self.checker.scl_pulled = False
                self.checker.sda_pulled = False
                last_ready = None
                continue
            values = {
                name: read_bit(getattr(dut, name))
                for name in (
                    "scl_oe_o",
                    "sda_oe_o",
                    "req_ready_o",
                    "rsp_valid_o",
                    "bus_clear_o",
                    "req_valid_i",
                )
            }
            unknown = [name for name, value in values.items() if value is None]
            if unknown:
                self.problems.append(f"edge {edge}: {unknown} not 0 or 1 after reset")
                continue
            if values["scl_oe_o"] == 0 and self.checker.scl_pulled:
                self.scl_release_edges.append(edge)
            self._check_levels(edge)
            rsp = None
            if values["rsp_valid_o"]:
                if not dut.rsp_o.value.is_resolvable:
                    self.problems.append(f"edge {edge}: rsp_o {dut.rsp_o.value} with rsp_valid_o")
                    continue
                rsp = structs.unpack_response(dut.rsp_o.value)
            self.checker.step(edge, values["scl_oe_o"] == 1, values["sda_oe_o"] == 1, rsp)
            if values["req_ready_o"] != last_ready:
                self.ready_edges.append((edge, values["req_ready_o"]))
                last_ready = values["req_ready_o"]
            if values["req_valid_i"] and values["req_ready_o"]:
                self.last_accept_edge = edge + 1
                self.accepts.append(edge + 1)
            if values["bus_clear_o"]:
                self.bus_clear_edges.append(edge)
                # The pulse comes with the first clear clock's SCL pull, at the same edge.
                self.checker.bus_clear_started()
            if rsp is not None:
                self.responses.append((edge, rsp))
                self.rsp_event.set()

    # ------------------------------------------------------------------------------------------
    # Requests

    def target_at(self, dev_addr):
        for target in self.targets:
            if target.address == dev_addr:
                return target
        return None

    async def present(
        self, dev_addr, read, addr, nbytes, wdata=(), sensor=None, hold=False, now=False
    ):
        """Present one request from the next falling edge (now: from this one) until it is
        accepted; returns the accepting edge and the sensor index, at the falling edge after
        that edge. hold: leave req_valid_i high; the caller presents the next request at
        once, with now=True, so the engine never sees the accepted one again."""
        dut = self.dut
        sensor = self.rng.randrange(NUM_SENSORS) if sensor is None else sensor
        if not now:
            await FallingEdge(dut.clk_i)
        dut.req_i.value = structs.pack_request(sensor, dev_addr, read, addr, nbytes, wdata)
        dut.req_valid_i.value = 1
        while True:
            await ReadOnly()
            ready = read_bit(dut.req_ready_o) == 1
            await RisingEdge(dut.clk_i)
            accept_edge = edge_before(now_ps())
            await FallingEdge(dut.clk_i)
            if ready:
                break
        if not hold:
            dut.req_valid_i.value = 0
        self.issued += 1
        return accept_edge, sensor

    async def wait_response(self, after_count, max_cycles):
        for _ in range(max_cycles):
            if len(self.responses) > after_count:
                return self.responses[after_count]
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"{self.name}: no response within {max_cycles} cycles")

    def expected(self, dev_addr, read, addr, nbytes, wdata, apply=True):
        """Response fields and wire frame the specification asks for, from the faults set on
        the targets and the bench's register model; apply: enter a write's acknowledged
        bytes into the model."""
        target = self.target_at(dev_addr)
        ack = 0
        rdata = [0] * structs.MAX_BYTES
        frame = []
        nack_at = None
        err = structs.ERR_NONE
        present = target is not None and not target.nack_address
        write_segment = {"address": dev_addr, "read": False, "address_ack": present, "bytes": []}
        frame.append(write_segment)
        if not present:
            return {"ack": 0, "err": structs.ERR_ADDR_NACK, "rdata": rdata}, frame, "address"
        ack |= 1
        register_acked = target.nack_byte != 0
        write_segment["bytes"].append((addr, register_acked))
        if not register_acked:
            return {"ack": ack, "err": structs.ERR_DATA_NACK, "rdata": rdata}, frame, (
                "register" if read else 0
            )
        ack |= 2
        registers = self.model[dev_addr]
        if not read:
            for index, value in enumerate(wdata):
                acked = target.nack_byte != index + 1
                write_segment["bytes"].append((value, acked))
                if not acked:
                    err = structs.ERR_DATA_NACK
                    nack_at = index + 1
                    break
                ack |= 1 << (index + 2)
                register = (addr + index) % REG_COUNT
                if apply and register not in READ_ONLY_REGS:
                    registers[register] = value
            return {"ack": ack, "err": err, "rdata": rdata}, frame, nack_at
        read_acked = not target.nack_read_address
        read_segment = {"address": dev_addr, "read": True, "address_ack": read_acked, "bytes": []}
        frame.append(read_segment)
        if not read_acked:
            return {"ack": ack, "err": structs.ERR_ADDR_NACK, "rdata": rdata}, frame, "read_address"
        ack |= 4
        for index in range(nbytes):
            register = (addr + index) % REG_COUNT
            if target.all_ones:
                value = 0xFF
            else:
                value = registers[register] ^ target.corrupt.get(register, 0)
            rdata[index] = value
            read_segment["bytes"].append((value, index < nbytes - 1))
        return {"ack": ack, "err": err, "rdata": rdata}, frame, None

    async def transfer(
        self,
        dev_addr,
        read,
        addr,
        nbytes,
        wdata=None,
        idle_cycles=0,
        check_length=None,
        override=None,
        sensor=None,
        bus_clears=0,
    ):
        """One request, its response and every check on it.

        check_length: compare the accepting-edge-to-response count with section 4.4 (default:
        in exact mode); "bound": at least that count and at most 16 cycles more per clock
        (a 300 ns rise is 15 cycles). override: response fields the caller expects instead
        of the plain transfer's (a bus stuck); the frame and length are then not checked.
        bus_clears: bus_clear_o pulses expected between the accepting edge and the response.
        """
        if wdata is None:
            wdata = [self.rng.randrange(256) for _ in range(nbytes)] if not read else []
        for _ in range(idle_cycles):
            await FallingEdge(self.dut.clk_i)
        expect, frame, nack_at = self.expected(
            dev_addr, read, addr, nbytes, wdata, apply=not override
        )
        if override:
            expect.update(override)
        transfers_before = len(self.monitor.transfers)
        responses_before = len(self.responses)
        accept_edge, sensor = await self.present(dev_addr, read, addr, nbytes, wdata, sensor)
        limit = 4 * self.timing.read_cycles(structs.MAX_BYTES) + self.timing.stretch_limit * 3
        response_edge, rsp = await self.wait_response(responses_before, limit)
        if rsp["err"] == structs.ERR_BUS_STUCK:
            for target in self.targets:
                target.close_record()
        await self.settle()
        self.check_response(rsp, sensor, read, expect)
        pulses = [
            pulse for pulse in self.bus_clear_edges if accept_edge <= pulse <= response_edge
        ]
        assert len(pulses) == bus_clears, (
            f"{len(pulses)} bus_clear_o pulse(s) during the request, expected {bus_clears}"
        )
        if not override:
            self.check_frame(transfers_before, frame)
        plain = not override and not bus_clears
        mode = (self.exact if check_length is None else check_length) if plain else False
        cycles = (
            self.timing.read_cycles(nbytes, nack_at)
            if read
            else self.timing.write_cycles(nbytes, nack_at)
        )
        measured = response_edge - accept_edge
        what = self.describe(dev_addr, read, addr, nbytes)
        if mode == "bound":
            clocks = (cycles - self.timing.high) // self.timing.period + 1
            assert cycles <= measured <= cycles + 16 * clocks, (
                f"{what}: {measured} cycles from the accepting edge to the response; section "
                f"4.4 gives {cycles} with lines that follow the pad, and a 300 ns rise adds at "
                f"most 16 per clock"
            )
        elif mode:
            assert measured == cycles, (
                f"{what}: {measured} cycles from the accepting edge to the response, the "
                f"specification's section 4.4 gives {cycles}"
            )
        self.check_running()
        return {
            "rsp": rsp,
            "accept_edge": accept_edge,
            "response_edge": response_edge,
            "cycles": measured,
            "nominal": cycles,
        }

    async def settle(self):
        """Let the STOP reach the wire and the targets see it."""
        await Timer(2 * self.timing.high * CLK_NS, unit="ns")

    @staticmethod
    def describe(dev_addr, read, addr, nbytes):
        kind = "read" if read else "write"
        return f"{kind} of {nbytes} byte(s) at 0x{addr:02X}, device 0x{dev_addr:02X}"

    def check_response(self, rsp, sensor, read, expect):
        """expect: err, ack and rdata (every byte), or rdata_known {index: value} for the
        bytes that must have a value (a transfer cut by a bus stuck)."""
        assert rsp["sensor"] == sensor, f"response sensor {rsp['sensor']}, request {sensor}"
        assert rsp["read"] == int(read), f"response read {rsp['read']}, request {int(read)}"
        assert rsp["err"] == expect["err"], (
            f"response err {structs.ERR_NAMES[rsp['err']]}, expected "
            f"{structs.ERR_NAMES[expect['err']]}"
        )
        assert rsp["ack"] == expect["ack"], (
            f"response ack {rsp['ack']:08b}, expected {expect['ack']:08b}"
        )
        known = expect.get("rdata_known")
        if known is None:
            known = dict(enumerate(expect["rdata"]))
        for index, value in known.items():
            assert rsp["rdata"][index] == value, (
                f"response rdata {[hex(byte) for byte in rsp['rdata']]}: byte {index} is not "
                f"0x{value:02X}"
            )

    def check_frame(self, transfers_before, frame):
        transfers = [
            transfer
            for transfer in self.monitor.transfers[transfers_before:]
            if not transfer["aborted"]
        ]
        assert len(transfers) == 1, (
            f"monitor decoded {len(transfers)} transfers for one request: {transfers}"
        )
        transfer = transfers[0]
        assert transfer["stopped"], "transfer not ended by a STOP"
        decoded = [
            {key: segment[key] for key in ("address", "read", "address_ack", "bytes")}
            for segment in transfer["segments"]
        ]
        assert decoded == frame, f"on the wire {decoded}, the specification asks for {frame}"

    def check_running(self):
        self.monitor.check(f"{self.name}, after transfer {self.issued}")
        assert not self.checker.violations, (
            f"{self.name}: edge timing:\n  " + "\n  ".join(self.checker.violations[:12])
        )
        assert not self.problems, f"{self.name}: " + "; ".join(self.problems[:12])

    async def finish(self):
        await Timer(5 * self.timing.period * CLK_NS, unit="ns")
        self.check_running()
        assert self.issued > 0, f"{self.name}: no request was issued"
        # Exactly one response per accepted request, none for those cut by reset.
        assert len(self.responses) + self.cut_requests == len(self.accepts), (
            f"{len(self.accepts)} requests accepted, {self.cut_requests} cut by reset, "
            f"{len(self.responses)} responses"
        )
        # The targets' register files equal the bench's model (INT_SOURCE aside: the model
        # does not follow DATA_READY, which a cut read leaves set).
        for target in self.targets:
            differ = [
                f"0x{register:02X}: target 0x{value:02X}, model 0x{model:02X}"
                for register, (value, model) in enumerate(
                    zip(target.regs, self.model[target.address])
                )
                if value != model and register != REG_INT_SOURCE
            ]
            assert not differ, f"target 0x{target.address:02X} registers differ: {differ}"

    # ------------------------------------------------------------------------------------------
    # Reset

    async def reset_now(self, hold_cycles=None):
        """Pull rst_ni low now (anywhere in a cycle), check both enables fall at once, hold it
        and release it at a falling edge."""
        dut = self.dut
        dut.rst_ni.value = 0
        self.in_reset = True
        self.cut_requests = len(self.accepts) - len(self.responses)
        self.monitor.reset_asserted()
        for target in self.targets:
            target.close_record()
        await ReadOnly()
        self._check_released(f"{self.name}: in the step reset fell")
        await Timer(1, unit="ps")
        hold = self.rng.randint(2, 6) if hold_cycles is None else hold_cycles
        for _ in range(hold):
            await FallingEdge(dut.clk_i)
        responses = len(self.responses)
        dut.rst_ni.value = 1
        dut.req_valid_i.value = 0
        self.in_reset = False
        self.reset_release_edge = edge_before(now_ps()) + 1
        assert len(self.responses) == responses
        self.checker.reset_state()

    def ready_edge_after(self, edge):
        for ready_edge, value in self.ready_edges:
            if ready_edge >= edge and value == 1:
                return ready_edge
        return None


def watchdog(cycles):
    """A cocotb test that fails once `cycles` clock cycles have passed."""
    return cocotb.test(timeout_time=cycles * CLK_NS, timeout_unit="ns")


def random_wdata(rng, nbytes):
    return [rng.randrange(256) for _ in range(nbytes)]


def rw_address(rng, nbytes):
    return rng.randint(RW_SPAN[0], RW_SPAN[1] + 1 - nbytes)

