"""Start-up and helpers of the ivory_temp3w top-level benches.

Temp3wBench drives the block's pins: power-up and reset, the clock, a free-running timebase_i,
the DS1626 model on RST, CLK and DQ, the bus monitor, an AXI4-Stream sink with optional random
backpressure, and the AXI4-Lite register master.
"""

from __future__ import annotations

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_time_from_sim_steps
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp, AxiStreamBus, AxiStreamSink

import temp3w_model as model
from temp3w_monitor import Temp3wBusMonitor
from temp3w_plant import DqLine, Ds1626, now_ns

CLK_NS = model.CLK_NS
# Pin changes the bench makes land this far after a rising clock edge, never on one.
OFF_EDGE_NS = 7
RESET_CYCLES = 10
FIRST_EDGE_NS = CLK_NS // 2
AXIL_INPUTS = ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready", "araddr", "arprot", "arvalid",
               "rready")


class TimeBase:
    """Drives timebase_i: the value in the cycle that starts at a rising edge is start + edges."""

    def __init__(self, handle, clk, first_edge_ns, start_value):
        self.handle = handle
        self.clk = clk
        self.first_edge_ns = first_edge_ns
        self.start_value = start_value & 0xFFFFFFFF

    def value_at(self, time_ns):
        """timebase_i in the clock cycle that contains time_ns (an edge starts its cycle)."""
        edges = int((time_ns - self.first_edge_ns + 1e-6) // CLK_NS)
        return (self.start_value + edges) & 0xFFFFFFFF

    def edge_of_cycle(self, value, not_before_ns=0.0):
        """Time of the first rising edge at or after not_before_ns whose cycle holds value."""
        base = self.value_at(max(not_before_ns, self.first_edge_ns))
        start_edges = int((max(not_before_ns, self.first_edge_ns) - self.first_edge_ns + 1e-6) // CLK_NS)
        return self.first_edge_ns + (start_edges + ((value - base) & 0xFFFFFFFF)) * CLK_NS

    async def run(self):
        # Before the first edge the value of cycle -1.
        self.handle.value = Immediate((self.start_value - 1) & 0xFFFFFFFF)
        value = self.start_value
        while True:
            await RisingEdge(self.clk)
            self.handle.value = value
            value = (value + 1) & 0xFFFFFFFF


class Temp3wBench:
    def __init__(self, dut, cfg: model.Cfg, temperature_source=None, part_config=None, part_th=None, part_tl=None,
                 timebase_start=None):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.temperature_source = temperature_source or self.random_temperature
        self.part_config = model.FACTORY_CONFIG if part_config is None else part_config
        self.part_th = model.FACTORY_TH if part_th is None else part_th
        self.part_tl = model.FACTORY_TL if part_tl is None else part_tl
        # Near the 2^32 wrap unless told otherwise, so the due-time compare crosses it.
        self.timebase_start = (0xFFFFFFFF - self.rng.randrange(20 * cfg.sample_cycles)) if timebase_start is None \
            else timebase_start
        self.resets: list[tuple[float, float]] = []  # (assert, release) times of rst_ni

    def random_temperature(self):
        """A legal 12-bit reading inside -55 .. +125 degC that is not all ones."""
        while True:
            value = self.rng.randint(model.TEMP_MIN, model.TEMP_MAX) & 0xFFF
            if value != 0xFFF:
                return value

    async def start(self):
        dut = self.dut
        cfg = self.cfg
        self.first_edge_ns = now_ns() + FIRST_EDGE_NS
        # The first evaluation sees the clock low, rst_ni high and test mode on, so the internal
        # reset is high whatever the synchronizer's random power-up value; rst_ni then falls
        # before the first rising edge and test mode goes off while it is low.
        dut.clk_i.value = Immediate(0)
        dut.rst_ni.value = Immediate(1)
        dut.test_mode_i.value = Immediate(1)
        dut.m_axis_tready.value = Immediate(1)
        dut.t3w_dq_i.value = Immediate(1)
        for name in AXIL_INPUTS:
            getattr(dut, f"s_axil_{name}").value = Immediate(0)
        self.timebase = TimeBase(dut.timebase_i, dut.clk_i, self.first_edge_ns, self.timebase_start)
        cocotb.start_soon(self.timebase.run())
        Clock(dut.clk_i, CLK_NS, unit="ns").start(start_high=False)
        await Timer(1, unit="ns")
        dut.rst_ni.value = 0
        reset_at = now_ns()
        await Timer(1, unit="ns")
        dut.test_mode_i.value = 0
        self.line = DqLine(dut.t3w_dq_o, dut.t3w_dq_oe_o, dut.t3w_dq_i)
        await Timer(CLK_NS, unit="ns")
        self.line.start()
        self.part = Ds1626(
            dut.t3w_rst_o,
            dut.t3w_clk_o,
            self.line,
            self.temperature_source,
            eeprom_write_ns=cfg.eeprom_write_ns,
            conversion_ns=cfg.conversion_ns,
            config=self.part_config,
            th=self.part_th,
            tl=self.part_tl,
            log=dut._log,
            seed=self.rng.randrange(1 << 30),
        )
        self.part.start()
        self.monitor = Temp3wBusMonitor(
            dut.t3w_rst_o,
            dut.t3w_clk_o,
            dut.t3w_dq_o,
            dut.t3w_dq_oe_o,
            self.line,
            reset_n=dut.rst_ni,
            eeprom_write_ns=cfg.eeprom_write_ns,
            half_cycles=cfg.half,
            boot_wait_ns=cfg.eeprom_wait_cycles * CLK_NS,
        )
        self.monitor.parts.append(self.part)
        self.monitor.start()
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk_i)
        self.sink.log.setLevel(logging.WARNING)
        self.axil.write_if.log.setLevel(logging.WARNING)
        self.axil.read_if.log.setLevel(logging.WARNING)
        self.frames = []
        cocotb.start_soon(self._collect())
        self.alarm_changes: list[tuple[float, int, int]] = []
        cocotb.start_soon(self._record_alarms())
        release = self.first_edge_ns + RESET_CYCLES * CLK_NS + OFF_EDGE_NS
        await Timer(release - now_ns(), unit="ns")
        dut.rst_ni.value = 1
        self.resets.append((reset_at, now_ns()))

    async def _collect(self):
        while True:
            frame = await self.sink.recv()
            accepted = get_time_from_sim_steps(frame.sim_time_start, unit="ns")
            self.frames.append((accepted, int.from_bytes(bytes(frame.tdata), "little")))

    async def _record_alarms(self):
        dut = self.dut
        while True:
            await cocotb.triggers.First(dut.over_temp_o.value_change, dut.under_temp_o.value_change)
            self.alarm_changes.append((now_ns(), int(dut.over_temp_o.value), int(dut.under_temp_o.value)))

    # -----------------------------------------------------------------------------------------

    async def cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)

    async def reset(self, hold_cycles=3):
        """Assert rst_ni between edges for hold_cycles cycles, then release it between edges."""
        phase = (now_ns() - self.first_edge_ns) % CLK_NS
        await Timer((OFF_EDGE_NS - phase) % CLK_NS or CLK_NS, unit="ns")
        self.dut.rst_ni.value = 0
        start = now_ns()
        await Timer(hold_cycles * CLK_NS, unit="ns")
        self.dut.rst_ni.value = 1
        self.resets.append((start, now_ns()))

    async def read(self, address):
        result = await self.axil.read(address, 4)
        if result.resp != AxiResp.OKAY:
            raise AssertionError(f"read {address:#05x}: response {result.resp}")
        return int.from_bytes(result.data, "little")

    async def read_resp(self, address):
        result = await self.axil.read(address, 4)
        return int.from_bytes(result.data, "little"), result.resp

    async def write(self, address, value):
        result = await self.axil.write(address, value.to_bytes(4, "little"))
        if result.resp != AxiResp.OKAY:
            raise AssertionError(f"write {address:#05x}: response {result.resp}")
        return result

    async def write_resp(self, address, value):
        result = await self.axil.write(address, value.to_bytes(4, "little"))
        return result.resp

    def random_backpressure(self, duty=0.5, max_run=40):
        """Drive tready randomly (runs of 1..max_run cycles), seeded from the bench."""
        rng = random.Random(self.rng.random())

        async def drive():
            while True:
                self.hold_tready(rng.random() >= duty)
                await ClockCycles(self.dut.clk_i, rng.randint(1, max_run))

        return cocotb.start_soon(drive())

    def hold_tready(self, low):
        """tready low (the sink pauses) or high."""
        self.sink.pause = bool(low)

    async def wait_for(self, condition, timeout_cycles, step_cycles=50, what="condition"):
        waited = 0
        while not condition():
            if waited >= timeout_cycles:
                raise AssertionError(f"{what} not reached within {timeout_cycles} cycles")
            await self.cycles(step_cycles)
            waited += step_cycles

    def idle_after_reading(self):
        """RST low and the last transfer a configuration read after a reading."""
        transfers = self.monitor.transfers
        return (int(self.dut.t3w_rst_o.value) == 0 and len(transfers) >= 2 and transfers[-1].end_ns is not None
                and transfers[-1].command == model.CMD_READ_CONFIG and transfers[-2].command == model.CMD_READ_TEMP)

    async def apply_in_idle(self, settings: model.Settings, timeout_cycles=None):
        """Write the shadows of settings, then APPLY right after a reading's configuration read
        (the bus idle until the next due time). Returns the time the APPLY write completed."""
        await self.write_settings(settings)
        await self.wait_for(self.idle_after_reading, timeout_cycles or 4 * self.cfg.sample_cycles, step_cycles=3,
                            what="an idle bus after a reading")
        await self.write(model.REG_CONTROL, model.CTRL_APPLY)
        return now_ns()

    async def write_settings(self, settings: model.Settings):
        await self.write(model.REG_CONFIG, settings.config)
        await self.write(model.REG_TH, settings.th)
        await self.write(model.REG_TL, settings.tl)
        await self.write(model.REG_HIGH_LIMIT, settings.high_limit & 0xFFFF)
        await self.write(model.REG_LOW_LIMIT, settings.low_limit & 0xFFFF)
        await self.write(model.REG_HYSTERESIS, settings.hysteresis)

    def set_temperature(self, code):
        """The part's temperature register from now on (as if every conversion measured code)."""
        self.part.temperature = code & 0xFFF
        self.temperature_source = lambda: code & 0xFFF
        self.part.temperature_source = self.temperature_source

    async def script_readings(self, codes, timeout_cycles):
        """The next len(codes) readings return codes, in order (set after each reading ends)."""
        done = len(self.readings())
        await self.wait_for(lambda: len(self.readings()) > done, timeout_cycles, step_cycles=5, what="a reading")
        for code in codes:
            done = len(self.readings())
            self.set_temperature(code)
            await self.wait_for(lambda d=done: len(self.readings()) > d, 3 * self.cfg.sample_cycles, step_cycles=5,
                                what="a scripted reading")
        await self.cycles(100 * self.cfg.half)

    def readings(self):
        return self.monitor.completed(model.CMD_READ_TEMP)

    def expectation(self, applies=(), reinits=(), clears=()):
        """Run the controller model over what the bus and the sink saw."""
        return model.predict(
            self.cfg,
            self.monitor.transfers,
            self.resets,
            self.timebase,
            self.first_edge_ns,
            now_ns(),
            applies=applies,
            reinits=reinits,
            clears=clears,
            frames=self.frames,
        )
