"""Unit tests of the register block ivory_csr (block specification, sections 9, 10 and 13).

A passive monitor checks every AXI4-Lite handshake and every cycle against the register model
(csr_model.py): channel rules, responses, read data, sensor_cfg_o, restart_o, apply_req_o and
irq_o. Test top: wrappers/tb_csr_cfg.sv, built at the default configuration and for eight sensors.
"""

from __future__ import annotations

import random
import zlib
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Lock, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

import csr_model
import pkg_structs
from csr_model import (
    RESP_OKAY,
    RESP_SLVERR,
    RESTART_EITHER,
    RESTART_YES,
    CsrConfig,
    CsrModel,
    SensorInputs,
    sensor_reg_addr,
)

TESTS_DIR = Path(__file__).resolve().parent
REPO_ROOT = TESTS_DIR.parents[1]
SOURCES = [
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_accel_pkg.sv",
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_csr.sv",
]
WRAPPER = TESTS_DIR / "wrappers" / "tb_csr_cfg.sv"

CLK_NS = 20
WORD_MASK = 0xFFFF_FFFF
# The configurations the wrapper is built with (checked against the wrapper's outputs), named
# to the simulation by +csr_config=<name>. "default" is built with the wrapper's default
# parameters; every other one sets them from its entry here (build_parameters).
CONFIGS = {
    "default": CsrConfig(num_sensors=4, sclk_div=12, glitch_cycles=8, watchdog_cycles=31250, fifo_depth=16),
    "n8": CsrConfig(num_sensors=8, sclk_div=8, glitch_cycles=3, watchdog_cycles=100000, fifo_depth=32),
    # The ends of section 3's ranges: CONFIG shows SCLK_DIV 254 and GLITCH_CYCLES 255 whole.
    "limits": CsrConfig(num_sensors=2, sclk_div=254, glitch_cycles=255, watchdog_cycles=1, fifo_depth=2),
}
HANDSHAKE_LIMIT = 64  # cycles a valid may wait for ready before the test fails
REINIT_SLACK = 2  # cycles after the B handshake in which a REINIT pulse may still appear
MAX_REPORTED = 30
EVENT_NAMES = ("sample", "stale", "stuck", "failed", "init_done")


def us(cycles: int) -> float:
    """Watchdog time in us for a number of clock cycles."""
    return cycles * CLK_NS / 1000


def hexs(value) -> str:
    return "None" if value is None else f"0x{value:08X}"


class Sample:
    """Pin values of one cycle, taken in the ReadOnly phase."""

    __slots__ = (
        "rst", "awvalid", "awready", "awaddr", "awprot", "wvalid", "wready", "wdata", "wstrb",
        "bvalid", "bready", "bresp", "arvalid", "arready", "araddr", "rvalid", "rready", "rdata",
        "rresp", "cfg", "restart", "apply_req", "ack", "status", "events", "suspect",
        "suspect_sensor", "drop", "drop_sensor", "fifo_level", "time", "irq",
    )


def _int(handle):
    """Integer value of a handle, None when any bit is not 0 or 1 (string parse: fast)."""
    try:
        return int(str(handle.value), 2)
    except ValueError:
        return None


class CsrBench:
    """Clock, reset, input drivers, a raw AXI4-Lite master and the checking monitor."""

    def __init__(self, dut, seed_name: str):
        self.dut = dut
        self.name = str(cocotb.plusargs.get("csr_config", ""))
        if self.name not in CONFIGS:
            raise AssertionError(f"no configuration known by the name {self.name!r} (+csr_config)")
        self.cfg = CONFIGS[self.name]
        self.n = self.cfg.num_sensors
        self.model = CsrModel(self.cfg)
        self.rng = random.Random(zlib.crc32(seed_name.encode()))
        self.seed_name = seed_name
        self.cycle = 0
        self.errors: list[str] = []
        self.checking = False
        self.in_reset = False
        self.time_base = self.rng.randrange(1 << 32)
        self.status = [SensorInputs() for _ in range(self.n)]
        self.prev: Sample | None = None
        # Outstanding channel state as the monitor sees it.
        self.aw = None
        self.w = None
        self.ar = None
        self.spec: CsrModel | None = None  # the model with the outstanding write applied
        self.windows: list[dict] = []  # expected restart pulses
        self.irq_prev_allowed: set = set()
        self.apply_prev = False
        # Free mode: the test follows apply itself (same-cycle table write and apply_ack).
        self.free_apply = False
        self.acks: list[int] = []  # cycles in which sensor_cfg_o may take a new value
        self.restart_log: list[tuple[int, int]] = []  # (cycle, restart_o) for nonzero values
        self.cfg_log: list[tuple[int, int]] = []  # (cycle, sensor_cfg_o) at every change
        self.writes: list[dict] = []
        self.reads: list[dict] = []
        self.hs_log: list[tuple[str, int]] = []  # (channel, cycle of the handshake edge)
        self.event_log: list[tuple[int, Sample]] = []  # (edge the inputs act at, sample) for events
        self.irq_log: list[tuple[int, int]] = []  # (cycle, irq_o) at every change
        self.check_irq = True
        self.write_lock = Lock()
        self.read_lock = Lock()
        self.event_decode: dict[int, list] = {}

    # ------------------------------------------------------------------------------------------
    # Start, reset, cycles
    # ------------------------------------------------------------------------------------------

    async def start(self, reset_cycles: int = 4):
        dut = self.dut
        got = (
            int(dut.cfg_num_sensors_o.value), int(dut.cfg_sclk_div_o.value), int(dut.cfg_glitch_cycles_o.value),
            int(dut.cfg_watchdog_cycles_o.value), int(dut.cfg_fifo_depth_o.value),
        )
        want = (self.cfg.num_sensors, self.cfg.sclk_div, self.cfg.glitch_cycles, self.cfg.watchdog_cycles,
                self.cfg.fifo_depth)
        assert got == want, f"{self.name} is built with {got}, the test models {want}"
        cfg_w = pkg_structs.width("sensor_cfg_t")
        assert len(dut.sensor_cfg_o) == self.n * cfg_w, "sensor_cfg_t width differs from pkg_structs"
        assert len(dut.sensor_status_i) == self.n * pkg_structs.width("sensor_status_t")
        assert len(dut.sensor_event_i) == self.n * pkg_structs.width("sensor_event_t")
        dut.rst_ni.value = 0
        self.idle_inputs()
        Clock(dut.clk_i, CLK_NS, unit="ns").start()
        cocotb.start_soon(self._tick())
        await Timer(3 * CLK_NS + 7, unit="ns")
        await ClockCycles(dut.clk_i, reset_cycles)
        await Timer(5, unit="ns")  # release between edges
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)

    def idle_inputs(self):
        dut = self.dut
        for prefix in ("aw", "w", "ar"):
            getattr(dut, f"s_axil_{prefix}valid").value = 0
        dut.s_axil_awaddr.value = self.rng.randrange(4096)
        dut.s_axil_araddr.value = self.rng.randrange(4096)
        dut.s_axil_awprot.value = 0
        dut.s_axil_arprot.value = 0
        dut.s_axil_wdata.value = self.rng.randrange(1 << 32)
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_bready.value = 0
        dut.s_axil_rready.value = 0
        dut.apply_ack_i.value = 0
        dut.sensor_event_i.value = 0
        dut.suspect_i.value = 0
        dut.suspect_sensor_i.value = 0
        dut.drop_i.value = 0
        dut.drop_sensor_i.value = 0
        dut.fifo_level_i.value = 0
        dut.time_i.value = self.time_base
        self.drive_status()

    async def reset(self, cycles: int = 3, offset_ns: float = 7):
        """Assert rst_ni between clock edges for a few cycles, release between edges."""
        await RisingEdge(self.dut.clk_i)
        await Timer(offset_ns, unit="ns")
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, cycles)
        await Timer(9, unit="ns")
        self.dut.rst_ni.value = 1
        await ClockCycles(self.dut.clk_i, 2)

    async def cycles(self, count: int):
        await ClockCycles(self.dut.clk_i, count)

    async def quiet(self, count: int = 4):
        """Wait until no access is outstanding, then count more cycles."""
        for _ in range(HANDSHAKE_LIMIT * 4):
            if self.aw is None and self.w is None and self.ar is None:
                break
            await RisingEdge(self.dut.clk_i)
        await ClockCycles(self.dut.clk_i, count)

    def error(self, text: str):
        if len(self.errors) < 400:
            self.errors.append(f"cycle {self.cycle}: {text}")

    async def finish(self, min_reads: int = 1, min_writes: int = 0):
        await self.quiet(6)
        problems = list(self.errors)
        compared_reads = sum(1 for read in self.reads if read["compared"])
        if compared_reads < min_reads:
            problems.append(f"only {compared_reads} reads compared with the model, expected {min_reads}")
        if len(self.writes) < min_writes:
            problems.append(f"only {len(self.writes)} writes compared with the model, expected {min_writes}")
        if problems:
            shown = problems[:MAX_REPORTED]
            more = len(problems) - len(shown)
            raise AssertionError(
                f"{self.seed_name}: {len(problems)} error(s):\n  " + "\n  ".join(shown)
                + (f"\n  ... and {more} more" if more else "")
            )
        self.dut._log.info("%s: %d reads and %d writes compared with the model", self.seed_name,
                           compared_reads, len(self.writes))

    # ------------------------------------------------------------------------------------------
    # Status inputs
    # ------------------------------------------------------------------------------------------

    def drive_status(self):
        self.dut.sensor_status_i.value = pkg_structs.pack_array(
            "sensor_status_t",
            [dict(state=s.state, attempts=s.attempts, format=s.format) for s in self.status],
        )

    async def set_status(self, sensor: int, state: int | None = None, attempts: int | None = None,
                         fmt: int | None = None):
        await RisingEdge(self.dut.clk_i)
        entry = self.status[sensor]
        if state is not None:
            entry.state = state
        if attempts is not None:
            entry.attempts = attempts
        if fmt is not None:
            entry.format = fmt
        self.drive_status()

    async def pulse(self, events: dict | None = None, suspect: int | None = None, drop: int | None = None,
                    cycles: int = 1):
        """Drive event inputs for `cycles` cycles starting at the next edge, then clear them."""
        dut = self.dut
        await RisingEdge(dut.clk_i)
        if events:
            dut.sensor_event_i.value = pkg_structs.pack_array(
                "sensor_event_t", [events.get(s, {}) for s in range(self.n)]
            )
        if suspect is not None:
            dut.suspect_i.value = 1
            dut.suspect_sensor_i.value = suspect
        if drop is not None:
            dut.drop_i.value = 1
            dut.drop_sensor_i.value = drop
        await ClockCycles(dut.clk_i, cycles)
        dut.sensor_event_i.value = 0
        dut.suspect_i.value = 0
        dut.drop_i.value = 0
        # Sensor indexes are don't-care without their valid.
        dut.suspect_sensor_i.value = self.rng.randrange(8)
        dut.drop_sensor_i.value = self.rng.randrange(8)

    async def set_fifo_level(self, level: int):
        await RisingEdge(self.dut.clk_i)
        self.dut.fifo_level_i.value = level

    async def wait_apply_req(self):
        for _ in range(HANDSHAKE_LIMIT):
            await ReadOnly()
            if self.dut.apply_req_o.value == 1:
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError("apply_req_o did not rise after APPLY was written")

    async def ack_apply(self, delay: int = 0):
        """Pulse apply_ack_i for one cycle once apply_req_o is high (the scheduler's rule)."""
        await self.wait_apply_req()
        await RisingEdge(self.dut.clk_i)
        for _ in range(delay):
            await RisingEdge(self.dut.clk_i)
        await self.ack_now()

    async def ack_now(self):
        """Drive apply_ack_i for the cycle after the next edge (caller keeps to the rule)."""
        self.dut.apply_ack_i.value = 1
        await RisingEdge(self.dut.clk_i)
        self.dut.apply_ack_i.value = 0

    # ------------------------------------------------------------------------------------------
    # Raw AXI4-Lite master
    # ------------------------------------------------------------------------------------------

    async def _handshake(self, ready_name: str, what: str) -> int:
        ready = getattr(self.dut, ready_name)
        for _ in range(HANDSHAKE_LIMIT):
            await ReadOnly()
            if ready.value == 1:
                await RisingEdge(self.dut.clk_i)
                return self.cycle
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"{what}: no handshake within {HANDSHAKE_LIMIT} cycles")

    async def _wait_high(self, name: str, what: str):
        signal = getattr(self.dut, name)
        for _ in range(HANDSHAKE_LIMIT):
            await ReadOnly()
            if signal.value == 1:
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"{what}: {name} not high within {HANDSHAKE_LIMIT} cycles")

    async def send_aw(self, addr: int, delay: int = 0, prot: int = 0):
        dut = self.dut
        await ClockCycles(dut.clk_i, 1 + delay)
        dut.s_axil_awaddr.value = addr
        dut.s_axil_awprot.value = prot
        dut.s_axil_awvalid.value = 1
        await self._handshake("s_axil_awready", f"AW 0x{addr:03X}")
        dut.s_axil_awvalid.value = 0
        dut.s_axil_awaddr.value = self.rng.randrange(4096)

    async def send_w(self, data: int, strb: int = 0xF, delay: int = 0):
        dut = self.dut
        await ClockCycles(dut.clk_i, 1 + delay)
        dut.s_axil_wdata.value = data
        dut.s_axil_wstrb.value = strb
        dut.s_axil_wvalid.value = 1
        await self._handshake("s_axil_wready", "W")
        dut.s_axil_wvalid.value = 0
        dut.s_axil_wdata.value = self.rng.randrange(1 << 32)
        dut.s_axil_wstrb.value = self.rng.randrange(16)

    async def recv_b(self, delay: int = 0) -> int:
        """bready high at once (delay 0) or only `delay` cycles after bvalid rose."""
        dut = self.dut
        await RisingEdge(dut.clk_i)
        if delay == 0:
            dut.s_axil_bready.value = 1
        await self._wait_high("s_axil_bvalid", "B")
        if delay:
            await ClockCycles(dut.clk_i, delay)
            dut.s_axil_bready.value = 1
            await ReadOnly()
        resp = int(dut.s_axil_bresp.value)
        await RisingEdge(dut.clk_i)
        dut.s_axil_bready.value = 0
        return resp

    async def write(self, addr: int, data: int, strb: int = 0xF, aw_delay: int = 0, w_delay: int = 0,
                    b_delay: int = 0, prot: int = 0) -> int:
        """One write on the raw channels; returns BRESP (the monitor compares it too)."""
        async with self.write_lock:
            aw_task = cocotb.start_soon(self.send_aw(addr, aw_delay, prot))
            w_task = cocotb.start_soon(self.send_w(data, strb, w_delay))
            resp = await self.recv_b(b_delay)
            await aw_task
            await w_task
            return resp

    async def read(self, addr: int, ar_delay: int = 0, r_delay: int = 0, prot: int = 0) -> tuple[int, int]:
        """One read on the raw channels; returns (RRESP, RDATA)."""
        dut = self.dut
        async with self.read_lock:
            await ClockCycles(dut.clk_i, 1 + ar_delay)
            dut.s_axil_araddr.value = addr
            dut.s_axil_arprot.value = prot
            dut.s_axil_arvalid.value = 1
            if r_delay == 0:
                dut.s_axil_rready.value = 1
            await self._handshake("s_axil_arready", f"AR 0x{addr:03X}")
            dut.s_axil_arvalid.value = 0
            dut.s_axil_araddr.value = self.rng.randrange(4096)
            await self._wait_high("s_axil_rvalid", f"R 0x{addr:03X}")
            if r_delay:
                await ClockCycles(dut.clk_i, r_delay)
                dut.s_axil_rready.value = 1
                await ReadOnly()
            result = (int(dut.s_axil_rresp.value), int(dut.s_axil_rdata.value))
            await RisingEdge(dut.clk_i)
            dut.s_axil_rready.value = 0
            return result

    async def write_apply(self):
        assert await self.write(csr_model.REG_APPLY, 1) == RESP_OKAY

    # ------------------------------------------------------------------------------------------
    # Monitor
    # ------------------------------------------------------------------------------------------

    def _sample(self) -> Sample:
        dut = self.dut
        s = Sample()
        s.rst = _int(dut.rst_ni)
        s.awvalid = _int(dut.s_axil_awvalid)
        s.awready = _int(dut.s_axil_awready)
        s.awaddr = _int(dut.s_axil_awaddr)
        s.awprot = _int(dut.s_axil_awprot)
        s.wvalid = _int(dut.s_axil_wvalid)
        s.wready = _int(dut.s_axil_wready)
        s.wdata = _int(dut.s_axil_wdata)
        s.wstrb = _int(dut.s_axil_wstrb)
        s.bvalid = _int(dut.s_axil_bvalid)
        s.bready = _int(dut.s_axil_bready)
        s.bresp = _int(dut.s_axil_bresp)
        s.arvalid = _int(dut.s_axil_arvalid)
        s.arready = _int(dut.s_axil_arready)
        s.araddr = _int(dut.s_axil_araddr)
        s.rvalid = _int(dut.s_axil_rvalid)
        s.rready = _int(dut.s_axil_rready)
        s.rdata = _int(dut.s_axil_rdata)
        s.rresp = _int(dut.s_axil_rresp)
        s.cfg = _int(dut.sensor_cfg_o)
        s.restart = _int(dut.restart_o)
        s.apply_req = _int(dut.apply_req_o)
        s.ack = _int(dut.apply_ack_i)
        s.status = _int(dut.sensor_status_i)
        s.events = _int(dut.sensor_event_i)
        s.suspect = _int(dut.suspect_i)
        s.suspect_sensor = _int(dut.suspect_sensor_i)
        s.drop = _int(dut.drop_i)
        s.drop_sensor = _int(dut.drop_sensor_i)
        s.fifo_level = _int(dut.fifo_level_i)
        s.time = _int(dut.time_i)
        s.irq = _int(dut.irq_o)
        return s

    async def _tick(self):
        dut = self.dut
        previous = None
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            dut.time_i.value = (self.time_base + self.cycle) & WORD_MASK
            if self.checking and previous is not None and previous.rst == 1:
                self._edge(previous)
            await ReadOnly()
            sample = self._sample()
            try:
                self._observe(sample)
            except Exception as exc:  # a monitor crash must fail the test, not stop checking
                self.error(f"monitor: {exc!r}")
            previous = sample

    def _decode_events(self, value: int) -> list:
        if value not in self.event_decode:
            self.event_decode[value] = pkg_structs.unpack_array("sensor_event_t", value, self.n)
        return self.event_decode[value]

    def _edge(self, s: Sample):
        """Clock edge after the cycle sampled in s: apply, then the status inputs."""
        if s.ack == 1:
            self.acks.append(self.cycle)
            if not self.free_apply:
                restarts = self.model.apply()
                for sensor, outcome in enumerate(restarts):
                    if outcome is RESTART_YES or outcome is RESTART_EITHER:
                        self.windows.append(dict(sensor=sensor, earliest=self.cycle, latest=self.cycle,
                                                 required=outcome is RESTART_YES, kind="apply"))
        if s.events or s.suspect or s.drop:
            self.event_log.append((self.cycle, s))
        events = self._decode_events(s.events or 0)
        suspect = s.suspect_sensor if s.suspect == 1 else None
        drop = s.drop_sensor if s.drop == 1 else None
        self.model.edge(events, suspect, drop, s.fifo_level or 0)

    def _observe(self, s: Sample):
        if s.rst != 1:
            self._observe_reset(s)
            return
        if not self.checking:
            return
        if self.in_reset:
            self.in_reset = False
            self.prev = None
        status = [SensorInputs(**{k: v for k, v in f.items()})
                  for f in pkg_structs.unpack_array("sensor_status_t", s.status, self.n)]
        self.model.sample_levels(status, s.fifo_level, s.time)
        self._check_channels(s)
        self._check_outputs(s)
        self._handshakes(s)
        self.prev = s

    def _observe_reset(self, s: Sample):
        self.checking = True
        self.in_reset = True
        self.model.reset()
        self.aw = self.w = self.ar = self.spec = None
        self.windows = []
        self.irq_prev_allowed = {0}
        self.apply_prev = False
        self.prev = None
        expect = dict(bvalid=0, rvalid=0, restart=0, apply_req=0, irq=0)
        for name, want in expect.items():
            got = getattr(s, name)
            if got != want:
                self.error(f"in reset: {name} = {got}, expected {want}")
        if s.cfg != self.model.active_value():
            self.error(f"in reset: sensor_cfg_o {hexs(s.cfg)} is not the reset configuration")

    def _check_channels(self, s: Sample):
        p = self.prev
        for name in ("awready", "wready", "bvalid", "arready", "rvalid", "irq", "apply_req", "restart", "cfg"):
            if getattr(s, name) is None:
                self.error(f"{name} is X after reset")
        if p is not None:
            if p.bvalid == 1 and p.bready != 1:
                if s.bvalid != 1:
                    self.error("bvalid fell without bready")
                elif s.bresp != p.bresp:
                    self.error(f"bresp changed under backpressure {p.bresp} -> {s.bresp}")
            if p.rvalid == 1 and p.rready != 1:
                if s.rvalid != 1:
                    self.error("rvalid fell without rready")
                elif (s.rdata, s.rresp) != (p.rdata, p.rresp):
                    self.error(f"R payload changed under backpressure {hexs(p.rdata)}/{p.rresp} ->"
                               f" {hexs(s.rdata)}/{s.rresp}")
        if s.bvalid == 1 and (self.aw is None or self.w is None):
            self.error(f"bvalid without an accepted AW and W (aw={self.aw} w={self.w})")
        if s.rvalid == 1 and self.ar is None:
            self.error("rvalid without an accepted AR")

    def _check_outputs(self, s: Sample):
        model = self.model
        if not self.free_apply:
            if s.cfg != model.active_value():
                self.error(self._cfg_diff(s.cfg, model.active_value()))
        if self.cfg_log == [] or self.cfg_log[-1][1] != s.cfg:
            self.cfg_log.append((self.cycle, s.cfg))
        # restart_o against the expected windows
        if s.restart:
            self.restart_log.append((self.cycle, s.restart))
        if not self.free_apply:
            for sensor in range(self.n):
                if (s.restart or 0) >> sensor & 1:
                    match = None
                    for window in self.windows:
                        if window["sensor"] == sensor and window["earliest"] <= self.cycle and (
                                window["latest"] is None or self.cycle <= window["latest"]):
                            match = window
                            break
                    if match is None:
                        self.error(f"restart_o[{sensor}] pulses with no apply or REINIT asking for it")
                    else:
                        self.windows.remove(match)
            kept = []
            for window in self.windows:
                if window["latest"] is not None and window["latest"] <= self.cycle:
                    if window["required"]:
                        self.error(f"restart_o[{window['sensor']}] missing ({window['kind']},"
                                   f" cycles {window['earliest']}..{window['latest']})")
                else:
                    kept.append(window)
            self.windows = kept
            # apply_req_o: rises with the APPLY write (one cycle late allowed), falls in the
            # cycle after apply_ack.
            allowed = {int(model.apply_pending)}
            if self.spec is not None:
                allowed.add(int(self.spec.apply_pending))
            if model.apply_pending and not self.apply_prev:
                allowed.add(0)
            if s.apply_req not in allowed:
                self.error(f"apply_req_o = {s.apply_req}, model pending = {model.apply_pending}")
            self.apply_prev = model.apply_pending
        if not self.irq_log or self.irq_log[-1][1] != s.irq:
            self.irq_log.append((self.cycle, s.irq))
        # irq_o: a flop, so one cycle behind the status bits is allowed.
        allowed_irq = {model.irq}
        if self.spec is not None:
            allowed_irq.add(self.spec.irq)
        if self.check_irq and s.irq not in allowed_irq and s.irq not in self.irq_prev_allowed:
            self.error(f"irq_o = {s.irq}, IRQ_STATUS 0x{model.irq_status:02X} IRQ_ENABLE 0x{model.irq_enable:02X}")
        self.irq_prev_allowed = allowed_irq

    def _cfg_diff(self, got, want) -> str:
        if got is None:
            return "sensor_cfg_o is X"
        got_list = pkg_structs.unpack_array("sensor_cfg_t", got, self.n)
        want_list = pkg_structs.unpack_array("sensor_cfg_t", want, self.n)
        for sensor, (g, w) in enumerate(zip(got_list, want_list)):
            if g != w:
                fields = [k for k in g if g[k] != w[k]]
                return f"sensor_cfg_o[{sensor}] differs from the active model in {fields}: {g} expected {w}"
        return "sensor_cfg_o differs"

    def _read_candidate(self, addr: int, extra_time: int | None = None):
        values = {self.model.read(addr)}
        if self.spec is not None:
            # A write in flight may already have taken effect.
            values.add(self.spec.read(addr))
        reg = self.model.decode(addr)
        if extra_time is not None and reg is not None and reg.offset == csr_model.REG_TIMEBASE:
            values.add((RESP_OKAY, extra_time & WORD_MASK))
        return values

    def _handshakes(self, s: Sample):
        # Responses first: a new address may be taken at the edge that completes the last one.
        if self.ar is not None and not self.ar["rvalid_seen"]:
            if s.rvalid == 1:
                self.ar["rvalid_seen"] = True
                got = (s.rresp, s.rdata)
                record = dict(addr=self.ar["addr"], resp=s.rresp, data=s.rdata, cycle=self.cycle,
                              ar_cycle=self.ar["cycle"], compared=True)
                if got not in self.ar["candidates"]:
                    want = " or ".join(f"{r}/{hexs(d)}" for r, d in sorted(self.ar["candidates"]))
                    reg = self.model.decode(self.ar["addr"])
                    self.error(f"read 0x{self.ar['addr']:03X} ({reg.name if reg else 'hole'}) returned"
                               f" {s.rresp}/{hexs(s.rdata)}, model {want}")
                self.reads.append(record)
            else:
                self.ar["candidates"] |= self._read_candidate(self.ar["addr"])
        if s.bvalid == 1 and s.bready == 1 and self.aw is not None and self.w is not None:
            addr, data, strb = self.aw["addr"], self.w["data"], self.w["strb"]
            want = self.model.write(addr, data, strb)
            if s.bresp != want:
                reg = self.model.decode(addr)
                self.error(f"write 0x{addr:03X} ({reg.name if reg else 'hole'}) answered {s.bresp}, model {want}")
            for window in self.windows:
                if window["kind"] == "reinit" and window["latest"] is None:
                    window["latest"] = self.cycle + 1 + REINIT_SLACK
            self.writes.append(dict(addr=addr, data=data, strb=strb, resp=s.bresp, aw_cycle=self.aw["cycle"],
                                    w_cycle=self.w["cycle"], b_cycle=self.cycle + 1))
            self.hs_log.append(("B", self.cycle + 1))
            self.aw = self.w = self.spec = None
        if s.rvalid == 1 and s.rready == 1 and self.ar is not None:
            self.hs_log.append(("R", self.cycle + 1))
            self.ar = None
        both_before = self.aw is not None and self.w is not None
        if s.awvalid == 1 and s.awready == 1:
            if self.aw is not None:
                self.error("AW accepted while a write is outstanding")
            self.aw = dict(addr=s.awaddr, cycle=self.cycle + 1)
            self.hs_log.append(("AW", self.cycle + 1))
        if s.wvalid == 1 and s.wready == 1:
            if self.w is not None:
                self.error("W accepted while a write is outstanding")
            self.w = dict(data=s.wdata, strb=s.wstrb, cycle=self.cycle + 1)
            self.hs_log.append(("W", self.cycle + 1))
        if not both_before and self.aw is not None and self.w is not None:
            addr, data, strb = self.aw["addr"], self.w["data"], self.w["strb"]
            self.spec = self.model.clone()
            self.spec.write(addr, data, strb)
            mask = self.model.reinit_mask(addr, data, strb)
            for sensor in range(self.n):
                if mask >> sensor & 1:
                    self.windows.append(dict(sensor=sensor, earliest=self.cycle + 1, latest=None, required=True,
                                             kind="reinit"))
        if s.arvalid == 1 and s.arready == 1:
            if self.ar is not None:
                self.error("AR accepted while a read is outstanding")
            previous_time = self.prev.time if self.prev is not None else None
            self.ar = dict(addr=s.araddr, cycle=self.cycle + 1, rvalid_seen=False,
                           candidates=self._read_candidate(s.araddr, previous_time))
            self.hs_log.append(("AR", self.cycle + 1))


# ----------------------------------------------------------------------------------------------
# Access helpers
# ----------------------------------------------------------------------------------------------


def axil_master(bench: CsrBench) -> AxiLiteMaster:
    dut = bench.dut
    return AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni, reset_active_level=False)


def mapped(bench: CsrBench) -> list:
    return sorted(bench.model.regs.values(), key=lambda reg: reg.offset)


def interesting_word(rng: random.Random) -> int:
    return rng.choice([0, WORD_MASK, 0x5555_5555, 0xAAAA_AAAA, rng.randrange(1 << 32), rng.randrange(1 << 32)])


async def master_read(master: AxiLiteMaster, addr: int) -> tuple[int, int]:
    result = await master.read(addr, 4)
    return int(result.resp), int.from_bytes(result.data, "little")


async def master_write(master: AxiLiteMaster, addr: int, value: int) -> int:
    result = await master.write(addr, value.to_bytes(4, "little"))
    return int(result.resp)


# ----------------------------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=us(20_000), timeout_unit="us")
async def reset_values_and_access_types(dut):
    """Every register's reset value, then its access type, through cocotbext-axi."""
    bench = CsrBench(dut, "csr_reset_values")
    await bench.start()
    master = axil_master(bench)
    regs = mapped(bench)
    for reg in regs:
        resp, value = await master_read(master, reg.offset)
        assert resp == RESP_OKAY, f"{reg.name}: reset read answered {resp}"
        if reg.reset is not None:
            # Reset values compared with the register table of the specification (the model).
            assert (resp, value) == bench.model.read(reg.offset), f"{reg.name}: 0x{value:08X}"
    assert bench.model.read(csr_model.REG_ID)[1] == 0x41435351
    # VERSION and the reset init table as section 10 prints them, typed in, against the model.
    assert bench.model.read(csr_model.REG_VERSION)[1] == 0x0001_0001
    for sensor in range(bench.n):
        for entry, word in enumerate((0x8031_EF4F, 0x802D_3F08, 0x802C_1FFF, 0x802E_FF80, 0, 0, 0, 0)):
            addr = sensor_reg_addr(sensor, csr_model.SENS_INIT_ENTRY0 + 4 * entry)
            assert bench.model.read(addr) == (RESP_OKAY, word), f"model S{sensor}.INIT_ENTRY{entry}"
    for reg in regs:
        for value in (WORD_MASK, 0, interesting_word(bench.rng)):
            resp = await master_write(master, reg.offset, value)
            assert resp == RESP_OKAY, f"{reg.name}: write answered {resp}"
            await master_read(master, reg.offset)
            if reg.offset == csr_model.REG_APPLY and value & 1:
                assert dut.apply_req_o.value == 1, "APPLY written: apply_req_o must be high"
                _, pending = await master_read(master, csr_model.REG_APPLY)
                assert pending == 1, "APPLY reads 1 while pending"
                await bench.ack_apply()
                await bench.cycles(2)
                _, pending = await master_read(master, csr_model.REG_APPLY)
                assert pending == 0, "APPLY reads 0 once applied"
                _, irq_status = await master_read(master, csr_model.REG_IRQ_STATUS)
                assert irq_status >> csr_model.IRQ_APPLY_DONE & 1, "APPLY_DONE not set"
    # REINIT reads 0 and every RO register ignored the writes: compare the whole map again.
    for reg in regs:
        await master_read(master, reg.offset)
    await bench.finish(min_reads=3 * len(regs), min_writes=3 * len(regs))


@cocotb.test(timeout_time=us(40_000), timeout_unit="us")
async def byte_strobes(dut):
    """All sixteen WSTRB patterns on every writable register, raw and through cocotbext-axi."""
    bench = CsrBench(dut, "csr_byte_strobes")
    await bench.start()
    writable = [reg for reg in mapped(bench) if reg.access in (csr_model.RW, csr_model.RWS)]
    for reg in writable:
        for strb in range(16):
            await bench.write(reg.offset, interesting_word(bench.rng), strb)
            await bench.read(reg.offset)
    # W1C and W1S honour strobes as well: IRQ_STATUS bits and APPLY live in byte 0.
    await bench.quiet()
    await bench.pulse(events={0: dict(stale=1, stuck=1, failed=1)}, suspect=0, drop=0)
    await bench.quiet()
    await bench.write(csr_model.REG_IRQ_STATUS, WORD_MASK, 0b1110)
    await bench.read(csr_model.REG_IRQ_STATUS)
    await bench.write(csr_model.REG_APPLY, 1, 0b1110)
    await bench.read(csr_model.REG_APPLY)
    await bench.write(csr_model.REG_IRQ_STATUS, WORD_MASK, 0b0001)
    await bench.read(csr_model.REG_IRQ_STATUS)
    await bench.quiet()
    # cocotbext-axi writes of 1 to 4 bytes at every lane (unaligned address, partial strobe).
    master = axil_master(bench)
    for reg in writable:
        for lane in range(4):
            length = bench.rng.randrange(1, 5 - lane)
            await master.write(reg.offset + lane, bytes(bench.rng.randrange(256) for _ in range(length)))
            await master_read(master, reg.offset)
    await bench.finish(min_reads=16 * len(writable), min_writes=16 * len(writable))


@cocotb.test(timeout_time=us(20_000), timeout_unit="us")
async def write_channel_orders(dut):
    """AW before W, W before AW and both together; B only after both."""
    bench = CsrBench(dut, "csr_channel_orders")
    await bench.start()
    targets = [csr_model.REG_IRQ_ENABLE, csr_model.REG_MODE, sensor_reg_addr(bench.n - 1, 0x04),
               sensor_reg_addr(0, csr_model.SENS_POLL_PERIOD), 0x0FC]
    orders = [(0, 0)] + [(0, gap) for gap in (1, 2, 5, 9)] + [(gap, 0) for gap in (1, 2, 5, 9)]
    for addr in targets:
        for aw_delay, w_delay in orders:
            first = len(bench.hs_log)
            await bench.write(addr, bench.rng.randrange(1 << 32), 0xF, aw_delay, w_delay,
                              b_delay=bench.rng.randrange(3))
            log = {name: cycle for name, cycle in bench.hs_log[first:]}
            assert set(log) >= {"AW", "W", "B"}, f"handshakes {log}"
            if aw_delay > w_delay:
                # W must be taken alone, without waiting for AW.
                assert log["W"] <= log["AW"] - (aw_delay - w_delay) + 2, f"W not accepted before AW: {log}"
            if w_delay > aw_delay:
                assert log["AW"] <= log["W"] - (w_delay - aw_delay) + 2, f"AW not accepted before W: {log}"
            assert log["B"] > max(log["AW"], log["W"]), f"B before both: {log}"
            await bench.read(addr)
    await bench.finish(min_reads=len(targets) * len(orders), min_writes=len(targets) * len(orders))


@cocotb.test(timeout_time=us(20_000), timeout_unit="us")
async def response_backpressure(dut):
    """bready and rready held low: B and R stay valid and stable; no second access is taken."""
    bench = CsrBench(dut, "csr_backpressure")
    await bench.start()
    addr_a = csr_model.REG_IRQ_ENABLE
    addr_b = sensor_reg_addr(1, 0x08)
    for delay in (1, 2, 3, 7, 16, 25):
        await bench.write(addr_a, bench.rng.randrange(1 << 32), b_delay=delay)
        await bench.read(addr_a, r_delay=delay)
        await bench.read(0x1F0, r_delay=delay)  # SLVERR held as well
        await bench.write(0x1F0, 0, b_delay=delay)
    # A second write offered while B is held: it must wait for the B handshake.
    dut = bench.dut
    for delay in (4, 12):
        first_task = cocotb.start_soon(bench.write(addr_a, 0x15, b_delay=delay))
        await bench._wait_high("s_axil_bvalid", "first B")
        await RisingEdge(dut.clk_i)
        mark = len(bench.hs_log)
        second_aw = cocotb.start_soon(bench.send_aw(addr_b, 0))
        second_w = cocotb.start_soon(bench.send_w(0x80FF1234, 0xF, 0))
        await first_task
        await second_aw
        await second_w
        await bench.recv_b(0)
        log = bench.hs_log[mark:]
        b_first = [cycle for name, cycle in log if name == "B"][0]
        later = [(name, cycle) for name, cycle in log if name in ("AW", "W")]
        assert len(later) == 2 and all(cycle >= b_first for _, cycle in later), (
            f"second write taken before the first B: {later}, B at {b_first}")
        await bench.read(addr_b)
    # Same for reads: an AR offered while R is held waits.
    for delay in (5, 11):
        first_task = cocotb.start_soon(bench.read(addr_b, r_delay=delay))
        await bench._wait_high("s_axil_rvalid", "first R")
        await RisingEdge(dut.clk_i)
        dut.s_axil_araddr.value = csr_model.REG_ID
        dut.s_axil_arvalid.value = 1
        await first_task
        await bench._handshake("s_axil_arready", "second AR")
        dut.s_axil_arvalid.value = 0
        dut.s_axil_rready.value = 1
        await bench._wait_high("s_axil_rvalid", "second R")
        await RisingEdge(dut.clk_i)
        dut.s_axil_rready.value = 0
    await bench.finish(min_reads=16, min_writes=14)


@cocotb.test(timeout_time=us(20_000), timeout_unit="us")
async def back_to_back(dut):
    """Accesses with no idle cycle between them, and a write and a read in flight together."""
    bench = CsrBench(dut, "csr_back_to_back")
    await bench.start()
    targets = [reg.offset for reg in mapped(bench) if reg.access in (csr_model.RW, csr_model.RWS)]
    # A write and a read of different registers overlapping in every phase.
    for index, addr in enumerate(targets):
        other = targets[(index + 7) % len(targets)]
        write_task = cocotb.start_soon(
            bench.write(addr, bench.rng.randrange(1 << 32), aw_delay=bench.rng.randrange(3),
                        w_delay=bench.rng.randrange(3), b_delay=bench.rng.randrange(3)))
        read_task = cocotb.start_soon(bench.read(other, bench.rng.randrange(3), bench.rng.randrange(3)))
        await write_task
        await read_task
    await bench.quiet()
    # cocotbext-axi queues everything: AW/W and AR follow each other without gaps.
    master = axil_master(bench)
    events = []
    for addr in targets:
        events.append(master.init_write(addr, bench.rng.randrange(1 << 32).to_bytes(4, "little")))
    for event in events:
        await event.wait()
    events = [master.init_read(addr, 4) for addr in targets]
    for event in events:
        await event.wait()
    writes = [master.init_write(addr, bench.rng.randrange(1 << 32).to_bytes(4, "little")) for addr in targets]
    reads = [master.init_read(targets[(i + 3) % len(targets)], 4) for i in range(len(targets))]
    for event in writes + reads:
        await event.wait()
    await bench.quiet()
    for addr in targets:
        await master_read(master, addr)
    await bench.finish(min_reads=3 * len(targets), min_writes=2 * len(targets))


@cocotb.test(timeout_time=us(60_000), timeout_unit="us")
async def slverr_whole_space(dut):
    """All 1024 word addresses read and every hole written; out-of-range sensors answer SLVERR."""
    bench = CsrBench(dut, "csr_slverr_space")
    await bench.start()
    model = bench.model
    for word in range(csr_model.WORD_COUNT):
        await bench.read(4 * word | bench.rng.randrange(4))
    holes = model.holes()
    for addr in holes:
        resp = await bench.write(addr | bench.rng.randrange(4), WORD_MASK)
        assert resp == RESP_SLVERR, f"hole 0x{addr:03X} write answered {resp}"
    for addr in model.out_of_range_sensor_addrs():
        assert await bench.read(addr) == (RESP_SLVERR, 0), f"sensor register 0x{addr:03X} of a missing sensor"
        assert await bench.write(addr, 0x80FF314F) == RESP_SLVERR
    # Writes to holes changed nothing.
    for reg in mapped(bench):
        await bench.read(reg.offset)
    seen = {record["addr"] & ~3 for record in bench.reads}
    assert len(seen) == csr_model.WORD_COUNT, f"only {len(seen)} word addresses read"
    await bench.finish(min_reads=csr_model.WORD_COUNT, min_writes=len(holes))


@cocotb.test(timeout_time=us(40_000), timeout_unit="us")
async def shadow_and_apply(dut):
    """Shadow writes leave sensor_cfg_o alone until apply_ack; restarts for written tables only."""
    bench = CsrBench(dut, "csr_shadow_apply")
    await bench.start()
    n = bench.n
    model = bench.model
    rng = bench.rng
    await bench.write(csr_model.REG_IRQ_ENABLE, 1 << csr_model.IRQ_APPLY_DONE)
    # 1: tables of sensors 0 and n-1 written, MODE and POLL_PERIOD of sensor 1 changed.
    await bench.write(sensor_reg_addr(0, 0x00), csr_model.entry_word(1, 0x31, 0x4B))
    await bench.write(sensor_reg_addr(n - 1, 0x10), csr_model.entry_word(1, 0x1E, 0x05, 0x0F))
    await bench.write(csr_model.REG_MODE, 0b10)
    await bench.write(sensor_reg_addr(1, csr_model.SENS_POLL_PERIOD), 777)
    await bench.cycles(30)  # sensor_cfg_o checked against the (unchanged) active model every cycle
    await bench.write_apply()
    await bench.cycles(5)
    await bench.read(csr_model.REG_APPLY)
    await bench.ack_apply(delay=rng.randrange(10))
    await bench.cycles(3)
    assert dut.irq_o.value == 1, "APPLY_DONE with IRQ_ENABLE set raises irq_o"
    await bench.read(csr_model.REG_APPLY)
    await bench.read(csr_model.REG_IRQ_STATUS)
    await bench.write(csr_model.REG_IRQ_STATUS, 1 << csr_model.IRQ_APPLY_DONE)
    # 2: apply with nothing written: no restart.
    await bench.write_apply()
    await bench.ack_apply()
    # 3: the same value written again still counts as a table write.
    await bench.write(sensor_reg_addr(1, 0x0C), model.shadow[1].table[3])
    await bench.write_apply()
    await bench.ack_apply(delay=3)
    # 4: disable sensor 2 (no restart), then enable it again (restart).
    await bench.write(csr_model.REG_ENABLE, model.cfg.sensor_mask & ~0b100)
    await bench.write_apply()
    await bench.ack_apply()
    await bench.write(csr_model.REG_ENABLE, model.cfg.sensor_mask)
    await bench.write_apply()
    await bench.ack_apply(delay=1)
    # 5: APPLY written twice before the ack: one apply.
    await bench.write(sensor_reg_addr(n - 1, 0x1C), csr_model.entry_word(1, 0x38, 0x00))
    await bench.write_apply()
    await bench.write_apply()
    await bench.ack_apply(delay=2)
    await bench.cycles(4)
    await bench.read(csr_model.REG_APPLY)
    # 6: a table written for a sensor that the same apply disables.
    await bench.write(sensor_reg_addr(0, 0x04), csr_model.entry_word(1, 0x2D, 0x00))
    await bench.write(csr_model.REG_ENABLE, model.cfg.sensor_mask & ~1)
    await bench.write_apply()
    await bench.ack_apply()
    await bench.write(csr_model.REG_ENABLE, model.cfg.sensor_mask)
    await bench.write_apply()
    await bench.ack_apply()
    # 7: many random shadow writes, then apply.
    for _ in range(3):
        for _ in range(12):
            sensor = rng.randrange(n)
            offset = rng.choice([4 * rng.randrange(8), csr_model.SENS_POLL_PERIOD])
            await bench.write(sensor_reg_addr(sensor, offset), rng.randrange(1 << 32))
        await bench.write(csr_model.REG_ENABLE, rng.randrange(1 << n))
        await bench.write(csr_model.REG_MODE, rng.randrange(1 << n))
        await bench.cycles(rng.randrange(20))
        await bench.write_apply()
        await bench.ack_apply(delay=rng.randrange(6))
        await bench.cycles(3)
    applies = len(bench.acks)
    assert applies >= 11, f"only {applies} applies"
    restarts = [(cycle, value) for cycle, value in bench.restart_log]
    assert restarts, "no restart_o pulse seen at all"
    await bench.finish(min_reads=3, min_writes=20)


@cocotb.test(timeout_time=us(40_000), timeout_unit="us")
async def table_write_meets_apply_ack(dut):
    """A table write landing in the apply_ack cycle is not lost: it restarts the sensor at the
    apply that first shows it, at the latest the next one."""
    bench = CsrBench(dut, "csr_write_at_ack")
    await bench.start()
    model = bench.model
    n = bench.n
    entry_offset = 0x08
    for index, lead in enumerate(range(-3, 9)):
        sensor = index % n
        addr = sensor_reg_addr(sensor, entry_offset)
        old_value = model.active[sensor].table[2]
        new_value = csr_model.entry_word(1, 0x2C, (old_value + 1 + index) & 0xFF)
        await bench.write_apply()
        await bench.wait_apply_req()
        bench.free_apply = True
        await RisingEdge(dut.clk_i)
        base = 12
        # The table write is offered `lead` cycles before the cycle in which apply_ack is high.
        write_task = cocotb.start_soon(bench.write(addr, new_value, aw_delay=base - lead, w_delay=base - lead))
        await ClockCycles(dut.clk_i, base + 1)
        await bench.ack_now()
        first_ack = bench.cycle
        await write_task
        await bench.cycles(4)
        await bench.write_apply()
        await bench.ack_apply()
        await bench.cycles(4)
        acks = [cycle for cycle in bench.acks if cycle >= first_ack - 2]
        assert len(acks) == 2, f"expected two applies, saw {acks}"
        first, second = acks
        cfg_w = pkg_structs.width("sensor_cfg_t")

        def entry_at(cycle):
            value = [v for c, v in bench.cfg_log if c <= cycle][-1]
            fields = pkg_structs.unpack("sensor_cfg_t", value >> (sensor * cfg_w) & ((1 << cfg_w) - 1))
            return fields["init_table"][2]

        old_fields = csr_model.entry_fields(old_value)
        new_fields = csr_model.entry_fields(new_value)
        changes = [cycle for cycle, _ in bench.cfg_log if cycle > first - 3]
        assert all(cycle in (first, second) for cycle in changes), (
            f"sensor_cfg_o changed at {changes}, applies took effect at {first} and {second}")
        assert entry_at(first - 1) == old_fields, f"lead {lead}: shadow reached the active copy before the apply"
        at_first = entry_at(first)
        assert at_first in (old_fields, new_fields), f"lead {lead}: entry after the first apply {at_first}"
        assert entry_at(second) == new_fields, f"lead {lead}: the write never reached the active copy"
        shows = first if at_first == new_fields else second
        pulses = [cycle for cycle, value in bench.restart_log if cycle >= first - 2 and value >> sensor & 1]
        others = [(cycle, value) for cycle, value in bench.restart_log
                  if cycle >= first - 2 and value & ~(1 << sensor)]
        assert shows in pulses, (
            f"lead {lead}: table shows the write from the apply at {shows}, restart_o[{sensor}] pulsed at {pulses}")
        assert set(pulses) <= {first, second}, f"lead {lead}: restart pulses at {pulses}"
        assert not others, f"lead {lead}: other sensors restarted {others}"
        # Both applies done: the model's active copy is the shadow again.
        model.apply()
        bench.free_apply = False
        await bench.cycles(2)
    await bench.finish(min_reads=0, min_writes=30)


@cocotb.test(timeout_time=us(20_000), timeout_unit="us")
async def reinit_pulses(dut):
    """REINIT pulses restart_o for one cycle per written one, reads 0, ignores bits >= N."""
    bench = CsrBench(dut, "csr_reinit")
    await bench.start()
    n = bench.n
    masks = [1, 1 << (n - 1), (1 << n) - 1, 0, 0xFFFF_FFFF, 0x5A5A_5A5A, 1 << n]
    masks += [bench.rng.randrange(1 << 32) for _ in range(8)]
    for mask in masks:
        for strb in (0xF, 0x1, 0xE):
            await bench.write(csr_model.REG_REINIT, mask, strb, b_delay=bench.rng.randrange(4))
            await bench.cycles(REINIT_SLACK + 2)
            await bench.read(csr_model.REG_REINIT)
    expected = sum(bin(mask & ((1 << n) - 1)).count("1") * 2 for mask in masks)  # strobes 0xF and 0x1
    pulses = sum(bin(value).count("1") for _, value in bench.restart_log)
    assert pulses == expected, f"{pulses} restart pulses, expected {expected}"
    await bench.finish(min_reads=len(masks) * 3, min_writes=len(masks) * 3)


@cocotb.test(timeout_time=us(40_000), timeout_unit="us")
async def status_inputs(dut):
    """Sticky bits, W1C with the event winning, counters, STATE/ATTEMPTS/FORMAT, IRQ and irq_o."""
    bench = CsrBench(dut, "csr_status_inputs")
    await bench.start()
    n = bench.n
    rng = bench.rng
    status_addr = [sensor_reg_addr(s, csr_model.SENS_STATUS) for s in range(n)]

    async def read_all():
        await bench.quiet(2)
        for sensor in range(n):
            for offset in (csr_model.SENS_STATUS, csr_model.SENS_FORMAT, csr_model.SENS_SAMPLES,
                           csr_model.SENS_DROPS, csr_model.SENS_WATCHDOG_EVENTS):
                await bench.read(sensor_reg_addr(sensor, offset))
        for addr in (csr_model.REG_IRQ_STATUS, csr_model.REG_DROP_COUNT, csr_model.REG_FIFO_STATUS):
            await bench.read(addr)

    # Levels passed through.
    for sensor in range(n):
        await bench.set_status(sensor, state=rng.choice(range(5)), attempts=rng.randrange(8),
                               fmt=rng.randrange(256))
    await read_all()
    # Each event kind on each sensor, then W1C.
    for kind in ("stale", "stuck", "failed", "sample"):
        for sensor in range(n):
            await bench.pulse(events={sensor: {kind: 1}}, cycles=1 + sensor % 3)
            await bench.quiet(1)
    for sensor in range(n):
        await bench.pulse(suspect=sensor)
        await bench.pulse(drop=sensor, cycles=sensor + 1)
    await bench.pulse(events={s: dict(init_done=1) for s in range(n)})
    await read_all()
    await bench.write(csr_model.REG_IRQ_ENABLE, csr_model.IRQ_MASK)
    await bench.cycles(2)
    assert dut.irq_o.value == 1
    for sensor in range(n):
        await bench.write(status_addr[sensor], 1 << (4 + sensor % 4))  # one sticky bit
        await bench.read(status_addr[sensor])
        await bench.write(status_addr[sensor], WORD_MASK)  # RO fields ignored, all sticky cleared
        await bench.read(status_addr[sensor])
    for bit in range(6):
        await bench.write(csr_model.REG_IRQ_STATUS, 1 << bit)
        await bench.read(csr_model.REG_IRQ_STATUS)
    await bench.cycles(2)
    assert dut.irq_o.value == 0, "every IRQ_STATUS bit cleared: irq_o low"
    # Events held across clearing writes set the bits again; counters count every cycle.
    hold = cocotb.start_soon(bench.pulse(events={0: dict(stale=1, sample=1)}, suspect=n - 1, drop=0, cycles=30))
    await bench.cycles(2)
    await bench.write(status_addr[n - 1], WORD_MASK)
    await bench.write(csr_model.REG_IRQ_STATUS, WORD_MASK)
    await hold
    await read_all()
    # IRQ_ENABLE selects: each source alone.
    await bench.write(csr_model.REG_IRQ_STATUS, WORD_MASK)
    for bit, stimulus in enumerate([dict(events={0: dict(failed=1)}), dict(events={1 % n: dict(stale=1)}),
                                    dict(events={0: dict(stuck=1)}), dict(drop=1 % n), dict(suspect=0)]):
        await bench.write(csr_model.REG_IRQ_ENABLE, csr_model.IRQ_MASK & ~(1 << bit))
        await bench.pulse(**stimulus)
        await bench.cycles(3)
        assert dut.irq_o.value == 0, f"IRQ bit {bit} not enabled but irq_o high"
        await bench.write(csr_model.REG_IRQ_ENABLE, 1 << bit)
        await bench.cycles(3)
        assert dut.irq_o.value == 1, f"IRQ bit {bit} enabled and set but irq_o low"
        await bench.write(csr_model.REG_IRQ_STATUS, 1 << bit)
        await bench.cycles(3)
        assert dut.irq_o.value == 0
    # Random event storm with counters.
    for _ in range(200):
        events = {s: {k: int(rng.random() < 0.3) for k in EVENT_NAMES} for s in range(n)}
        await bench.pulse(events=events, suspect=rng.choice([None, rng.randrange(n)]),
                          drop=rng.choice([None, rng.randrange(n)]), cycles=rng.randrange(1, 4))
    await read_all()
    await bench.finish(min_reads=40, min_writes=20)


@cocotb.test(timeout_time=us(20_000), timeout_unit="us")
async def event_wins_over_clear(dut):
    """A sticky bit whose event comes in the very cycle its W1C write takes effect stays set.

    The cycle a write takes effect belongs to the design, so it is measured first: irq_o
    follows IRQ_STATUS with a fixed delay (found from an event), and the fall of irq_o after a
    clearing write then gives the edge of that write. A one-cycle event is then swept across
    that edge with the same handshake timing; every outcome must be "cleared" for an event
    before the edge and "set" for one at or after it. SENSOR_STATUS writes take the same
    write path, so the sweep uses the edge measured on IRQ_STATUS for them as well.
    """
    bench = CsrBench(dut, "csr_event_wins")
    await bench.start()
    model = bench.model
    drop_bit = 1 << csr_model.IRQ_DROP
    status_addr = sensor_reg_addr(0, csr_model.SENS_STATUS)
    await bench.write(csr_model.REG_IRQ_ENABLE, drop_bit)
    await bench.quiet(3)

    # irq_o delay behind IRQ_STATUS.
    await bench.pulse(drop=0)
    await bench.cycles(4)
    event_edge = bench.event_log[-1][0]
    rise = [cycle for cycle, value in bench.irq_log if value == 1 and cycle >= event_edge][0]
    lag = rise - event_edge
    assert lag in (0, 1), f"irq_o rises {lag} cycles after IRQ_STATUS is set"

    async def clear_with_event(addr, bit_value, event, offset):
        """W1C write and a one-cycle event `offset` cycles after the write's first cycle."""
        await RisingEdge(dut.clk_i)
        mark = len(bench.writes)
        write_task = cocotb.start_soon(bench.write(addr, bit_value, 0xF, 1, 1, 0))
        event_task = None
        if offset is not None:
            async def later():
                await ClockCycles(dut.clk_i, offset)
                await bench.pulse(**event)
            event_task = cocotb.start_soon(later())
        await write_task
        if event_task is not None:
            await event_task
        await bench.quiet(4)
        record = bench.writes[mark]
        return max(record["aw_cycle"], record["w_cycle"]), record["b_cycle"]

    # Edge at which a clearing write takes effect, relative to its last address/data handshake.
    bench.check_irq = False
    handshake, b_edge = await clear_with_event(csr_model.REG_IRQ_STATUS, drop_bit, None, None)
    fall = [cycle for cycle, value in bench.irq_log if value == 0 and cycle >= handshake][0]
    commit = fall - lag
    assert handshake <= commit <= b_edge, f"write takes effect at edge {commit}, handshake {handshake}, B {b_edge}"
    delay = commit - handshake
    results = []
    for register in ("irq_status", "sensor_status"):
        for offset in range(0, 9):
            if register == "irq_status":
                await bench.pulse(drop=0)
                addr, value, event = csr_model.REG_IRQ_STATUS, drop_bit, dict(drop=0)
            else:
                await bench.pulse(events={0: dict(stale=1)})
                addr, value, event = status_addr, 1 << csr_model.STATUS_STALE, dict(events={0: dict(stale=1)})
            await bench.quiet(2)
            first_event = len(bench.event_log)
            handshake, _ = await clear_with_event(addr, value, event, offset)
            event_edge = bench.event_log[first_event][0]
            commit = handshake + delay
            want_set = event_edge >= commit
            # The model takes the write at its B handshake; put it in the state the rule gives.
            if register == "irq_status":
                model.irq_status = (model.irq_status & ~drop_bit) | (drop_bit if want_set else 0)
            else:
                model.sticky[0] = (model.sticky[0] & ~value) | (value if want_set else 0)
            _, got = await bench.read(addr)
            is_set = bool(got & value)
            results.append((register, event_edge - commit, is_set))
            assert is_set == want_set, (
                f"{register}: event at edge {event_edge}, write takes effect at edge {commit}: bit "
                f"{'set' if is_set else 'cleared'}, the event must {'win' if want_set else 'lose'}")
    assert any(distance == 0 for _, distance, _ in results), f"no event met the write's edge: {results}"
    bench.check_irq = True
    await bench.write(csr_model.REG_IRQ_STATUS, WORD_MASK)
    await bench.finish(min_reads=18, min_writes=20)


@cocotb.test(timeout_time=us(20_000), timeout_unit="us")
async def fifo_status_levels(dut):
    """FIFO_STATUS: the level as it is and the high-water mark since reset."""
    bench = CsrBench(dut, "csr_fifo_status")
    await bench.start()
    depth = bench.cfg.fifo_depth
    levels = [0, 1, 2, 3, 2, depth // 2, depth - 1, depth, 0, 5, depth // 3] + [
        bench.rng.randrange(depth + 1) for _ in range(12)]
    for level in levels:
        await bench.set_fifo_level(level)
        await bench.cycles(3)
        await bench.read(csr_model.REG_FIFO_STATUS)
    # Reset clears the mark; a level of one cycle between reads counts.
    await bench.set_fifo_level(1)
    await bench.cycles(3)
    await bench.reset()
    await bench.read(csr_model.REG_FIFO_STATUS)
    assert bench.model.high_water == 1, "model: the mark restarts from the level after reset"
    for level in (3, 9 % (depth + 1), 1):
        await bench.set_fifo_level(level)
        await bench.cycles(1)
    await bench.cycles(3)
    await bench.read(csr_model.REG_FIFO_STATUS)
    await bench.finish(min_reads=len(levels) + 2)


@cocotb.test(timeout_time=us(20_000), timeout_unit="us")
async def reset_in_transactions(dut):
    """rst_ni asserted between edges with AW only, W only, B held, R held, apply pending."""
    bench = CsrBench(dut, "csr_reset_mid_access")
    await bench.start()
    dut = bench.dut
    target = sensor_reg_addr(0, 0x00)
    scenarios = ["aw_only", "w_only", "b_held", "r_held", "apply_pending", "both_same_cycle"]
    for round_index in range(2):
        for scenario in scenarios:
            tasks = []
            if scenario == "apply_pending":
                await bench.write(target, 0x8011_2233)
                await bench.write_apply()
            elif scenario == "aw_only":
                await RisingEdge(dut.clk_i)
                dut.s_axil_awaddr.value = target
                dut.s_axil_awvalid.value = 1
            elif scenario == "w_only":
                await RisingEdge(dut.clk_i)
                dut.s_axil_wdata.value = 0x8044_5566
                dut.s_axil_wstrb.value = 0xF
                dut.s_axil_wvalid.value = 1
            elif scenario == "both_same_cycle":
                await RisingEdge(dut.clk_i)
                dut.s_axil_awaddr.value = target
                dut.s_axil_awvalid.value = 1
                dut.s_axil_wdata.value = 0x8077_8899
                dut.s_axil_wvalid.value = 1
            elif scenario == "b_held":
                tasks.append(cocotb.start_soon(bench.write(target, 0x80AA_BBCC, b_delay=50)))
            elif scenario == "r_held":
                tasks.append(cocotb.start_soon(bench.read(target, r_delay=50)))
            await bench.cycles(3 + round_index * 2)
            offset = 3 + bench.rng.randrange(14)
            await Timer(offset, unit="ns")
            dut.rst_ni.value = 0
            for task in tasks:
                task.cancel()
            bench.idle_inputs()
            bench.write_lock = Lock()
            bench.read_lock = Lock()
            await bench.cycles(3)
            await Timer(11, unit="ns")
            dut.rst_ni.value = 1
            await bench.cycles(5)
            assert dut.s_axil_bvalid.value == 0 and dut.s_axil_rvalid.value == 0, f"{scenario}: response after reset"
            # The interrupted write took no effect; the block works normally again.
            await bench.read(target)
            await bench.read(csr_model.REG_APPLY)
            await bench.write(target, 0x80FF_0102)
            await bench.read(target)
    await bench.finish(min_reads=4 * len(scenarios), min_writes=len(scenarios))


@cocotb.test(timeout_time=us(80_000), timeout_unit="us")
async def random_register_sequence(dut):
    """A long random sequence of accesses, handshake timings, events and applies on a fixed seed."""
    bench = CsrBench(dut, "csr_random_sequence")
    await bench.start()
    rng = bench.rng
    model = bench.model
    n = bench.n
    regs = [reg.offset for reg in mapped(bench)]
    holes = model.holes()

    def random_addr():
        pick = rng.random()
        if pick < 0.75:
            base = rng.choice(regs)
        elif pick < 0.85 and model.out_of_range_sensor_addrs():
            base = rng.choice(model.out_of_range_sensor_addrs())
        else:
            base = rng.choice(holes)
        return base | (rng.randrange(4) if rng.random() < 0.2 else 0)

    def random_data(addr):
        reg = model.decode(addr)
        if reg is not None and reg.offset == csr_model.REG_REINIT:
            return rng.randrange(1 << 32) if rng.random() < 0.3 else 0
        if reg is not None and reg.offset == csr_model.REG_ENABLE and rng.random() < 0.6:
            return model.cfg.sensor_mask
        return interesting_word(rng)

    steps = 700
    for step in range(steps):
        kind = rng.choices(["write", "read", "both", "event", "status", "apply", "fifo"],
                           [30, 30, 8, 12, 5, 8, 3])[0]
        if kind == "write":
            addr = random_addr()
            await bench.write(addr, random_data(addr), rng.choice([0xF] * 6 + list(range(16))),
                              rng.randrange(3), rng.randrange(3), rng.randrange(3), prot=rng.randrange(8))
        elif kind == "read":
            await bench.read(random_addr(), rng.randrange(3), rng.randrange(3), prot=rng.randrange(8))
        elif kind == "both":
            waddr = random_addr()
            raddr = random_addr()
            if model.decode(waddr) is not None and model.decode(raddr) is not None and (
                    waddr & ~3) == (raddr & ~3):
                raddr = csr_model.REG_ID
            write_task = cocotb.start_soon(bench.write(waddr, random_data(waddr), 0xF, rng.randrange(3),
                                                       rng.randrange(3), rng.randrange(3)))
            # Reads of registers that a write touches beyond its own word: APPLY and IRQ_STATUS.
            if model.decode(raddr) is not None and model.decode(raddr).offset in (
                    csr_model.REG_APPLY, csr_model.REG_IRQ_STATUS):
                raddr = csr_model.REG_VERSION
            read_task = cocotb.start_soon(bench.read(raddr, rng.randrange(3), rng.randrange(3)))
            await write_task
            await read_task
        elif kind == "event":
            await bench.quiet(REINIT_SLACK + 1)
            events = {s: {k: int(rng.random() < 0.2) for k in EVENT_NAMES} for s in range(n)}
            await bench.pulse(events=events, suspect=rng.choice([None, rng.randrange(n)]),
                              drop=rng.choice([None, rng.randrange(n)]), cycles=rng.randrange(1, 3))
            await bench.cycles(1)
        elif kind == "status":
            await bench.quiet(1)
            await bench.set_status(rng.randrange(n), state=rng.randrange(5), attempts=rng.randrange(8),
                                   fmt=rng.randrange(256))
            await bench.cycles(1)
        elif kind == "fifo":
            await bench.quiet(1)
            await bench.set_fifo_level(rng.randrange(bench.cfg.fifo_depth + 1))
            await bench.cycles(2)
        elif kind == "apply":
            await bench.quiet(REINIT_SLACK + 1)
            if dut.apply_req_o.value != 1:
                await bench.write_apply()
                await bench.quiet(REINIT_SLACK + 1)
            await bench.ack_apply(delay=rng.randrange(4))
            await bench.cycles(2)
    for reg in mapped(bench):
        await bench.read(reg.offset)
    assert len(bench.acks) > 20, f"only {len(bench.acks)} applies in the sequence"
    await bench.finish(min_reads=300, min_writes=200)


# ----------------------------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------------------------


def build_parameters(cfg: CsrConfig) -> dict:
    """The wrapper's parameters for a configuration."""
    return {
        "NUM_SENSORS": cfg.num_sensors,
        "SCLK_DIV": cfg.sclk_div,
        "GLITCH_CYCLES": cfg.glitch_cycles,
        "WATCHDOG_CYCLES": cfg.watchdog_cycles,
        "FIFO_DEPTH": cfg.fifo_depth,
    }


def test_csr_default():
    """Every cocotb test on the default configuration (four sensors)."""
    import simrun

    simrun.run(
        toplevel="tb_csr_cfg",
        test_module="test_csr",
        build_name="csr_default",
        seed_name="csr_default_config",
        sources=SOURCES,
        extra_sources=[WRAPPER],
        plusargs=["+csr_config=default"],
    )


def test_csr_n8():
    """Eight sensors and non-default figures: map, holes, apply and the random sequence."""
    import simrun

    simrun.run(
        toplevel="tb_csr_cfg",
        test_module="test_csr",
        build_name="csr_n8",
        seed_name="csr_eight_sensors",
        sources=SOURCES,
        extra_sources=[WRAPPER],
        parameters=build_parameters(CONFIGS["n8"]),
        plusargs=["+csr_config=n8"],
        testcase=[
            "reset_values_and_access_types",
            "slverr_whole_space",
            "shadow_and_apply",
            "reinit_pulses",
            "random_register_sequence",
        ],
    )


def test_csr_range_limits():
    """CONFIG and WATCHDOG at the ends of the configuration ranges, and the map around them."""
    import simrun

    simrun.run(
        toplevel="tb_csr_cfg",
        test_module="test_csr",
        build_name="csr_limits",
        seed_name="csr_range_limits",
        sources=SOURCES,
        extra_sources=[WRAPPER],
        parameters=build_parameters(CONFIGS["limits"]),
        plusargs=["+csr_config=limits"],
        testcase=[
            "reset_values_and_access_types",
            "slverr_whole_space",
        ],
    )
