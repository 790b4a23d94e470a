"""Common start-up and helpers of the top-level benches of ivory_accel_seq.

TopBench drives the block's pins: power-up and reset, the clock, the sensors' plant models on
nCS, SCLK, SDIO and INT, the SPI bus monitor, the AXI4-Stream sink feeding the model's
scoreboard and the AXI4-Lite register master. The top-level test files derive their benches
from it and add their own stimulus, expectation and checks.

INT and SDIO are asynchronous to clk_i (specification sections 4.3 and 5): by default every INT
edge reaches the pin at a seeded random phase inside the clock cycle after the one in which it
was asked for, and every read bit of a plant a seeded random delay inside t_SDO after its falling
SCLK edge, never on a rising clock edge. The INT changes are recorded as they reach the pin, so
the model stamps each rise with the time base of the cycle it landed in.
"""

from __future__ import annotations

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_time_from_sim_steps
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp, AxiStreamBus, AxiStreamSink

import model
from plant import Adxl345Plant, IntLines, RandomArrival, SdioBus
from spi_monitor import SpiBusMonitor

CLK_NS = model.CLK_PERIOD_NS
NUM_SENSORS = 4  # the configuration default
ODR_PERIOD_NS = 312_500  # 3200 Hz output data rate
ODR_CYCLES = ODR_PERIOD_NS // CLK_NS
# The bench's own waits end this far after a rising clock edge, never on one. With the
# asynchronous arrival (TopBench's default) INT changes asked for then reach the pin one cycle
# later at a random phase, and the plants' read data a random delay inside t_SDO after the
# falling SCLK edge.
OFF_EDGE_NS = 7
RESET_CYCLES = 10
# Counted from the start of a test (time 0 when the simulation runs one test): the clock starts
# low, so its rising edges are at 10 + 20 k ns; rst_ni falls at 1 ns, before the first edge, and
# test_mode_i is high up to 2 ns, rst_ni already low.
FIRST_EDGE_NS = CLK_NS // 2
RESET_FALL_NS = 1
TEST_MODE_NS = 2

# Register map (specification section 10): the per-sensor register blocks.
SENSOR_BASE = 0x100
SENSOR_STRIDE = 0x40

AXIL_INPUTS = ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready", "araddr", "arprot", "arvalid",
               "rready")


def now_ns() -> float:
    return get_sim_time("ns")


def accepted_ns(frame) -> float:
    """The clock edge at which the sink took a frame (tvalid and tready high)."""
    return get_time_from_sim_steps(frame.sim_time_start, unit="ns")


def healthy_source(rng):
    """Six random data bytes per sample, never all 0xFF (that pattern means floating SDIO)."""

    def next_sample():
        while True:
            values = [rng.randrange(256) for _ in range(6)]
            if values != [0xFF] * 6:
                return values

    return next_sample


class RecordingIntLines(IntLines):
    """IntLines that also keeps every level change per line as it reached the pin, for the model."""

    def __init__(self, handle, width, arrival=None):
        self.changes = {index: [] for index in range(width)}
        super().__init__(handle, width, arrival=arrival)

    def landed(self, index, level, time_ns):
        self.changes[index].append((time_ns, level))


class TopBench:
    """The block with its plants, bus monitor, stream sink and scoreboard, and the register master."""

    # Default poll interval of wait_for() and of wait_read_end(), in cycles.
    WAIT_STEP_CYCLES = 20
    READ_END_STEP_CYCLES = 2
    # True: wait_for() steps by time, one simulator callback per step instead of one per rising
    # edge (long waits at low data rates); the phase to the clock is kept.
    WAIT_BY_TIME = False

    def __init__(self, dut, num_sensors=NUM_SENSORS, async_arrival=True):
        self.dut = dut
        self.num_sensors = num_sensors
        # INT edges at random phases and plant read data at random delays inside t_SDO, drawn
        # from a generator of their own (seeded from the run's seed) so that the bench's other
        # draws stay as they were. async_arrival=False puts every change on the pin at once.
        self.async_arrival = async_arrival
        self.arrival = None
        self.cfg = model.Config(num_sensors=num_sensors)
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.timebase = None
        self.tready_changes = []
        self.tready_initial = 0
        self.snapshots = {sensor: {} for sensor in range(num_sensors)}
        self.stream_start = {}

    # ---------------------------------------------------------------------------------------------
    # Start-up
    # ---------------------------------------------------------------------------------------------

    async def start(self):
        """Power-up, the bench's models, and rst_ni released RESET_CYCLES cycles after the first edge."""
        dut = self.dut
        self.first_edge_ns = now_ns() + FIRST_EDGE_NS
        # The nCS vector is as wide as the top is built for: the bench drives that many sensors.
        if len(dut.spi_ncs_o) != self.num_sensors:
            raise AssertionError(f"spi_ncs_o is {len(dut.spi_ncs_o)} wide, the bench drives {self.num_sensors} sensors")
        # The first evaluation sees the clock low, rst_ni high and test mode on (written at once,
        # not in the first ReadWrite phase: a random clk_i of 1 would be a rising edge at time 0),
        # so the internal reset is high whatever the synchronizer's random power-up value. rst_ni
        # then falls before the first rising clock edge and the internal reset falls with it:
        # every flop is reset by an asynchronous edge before any assertion samples it. Test mode
        # goes off while rst_ni is low, the synchronizer being reset by then.
        dut.clk_i.value = Immediate(0)
        dut.rst_ni.value = Immediate(1)
        dut.test_mode_i.value = Immediate(1)
        dut.m_axis_tready.value = Immediate(1)
        for name in AXIL_INPUTS:
            getattr(dut, f"s_axil_{name}").value = Immediate(0)
        Clock(dut.clk_i, CLK_NS, unit="ns").start(start_high=False)
        await Timer(RESET_FALL_NS, unit="ns")
        dut.rst_ni.value = 0
        await Timer(TEST_MODE_NS - RESET_FALL_NS, unit="ns")
        dut.test_mode_i.value = 0
        if self.async_arrival:
            self.arrival = RandomArrival(random.Random(f"{cocotb.RANDOM_SEED}:pin arrival"), CLK_NS,
                                         self.first_edge_ns)
        self.int_lines = RecordingIntLines(dut.int_i, self.num_sensors, arrival=self.arrival)
        self.sdio = SdioBus(dut.spi_sdio_o, dut.spi_sdio_oe_o, dut.spi_sdio_i, output_delay=self.arrival)
        self.axil = AxiLiteMaster(
            AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni, reset_active_level=False
        )
        # Let the asynchronous reset settle the outputs before anything watches them.
        await Timer(CLK_NS, unit="ns")
        self.sdio.start()
        self.plants = [self.make_plant(index) for index in range(self.num_sensors)]
        for plant in self.plants:
            plant.start()
        self.monitor = SpiBusMonitor(
            dut.spi_sclk_o,
            dut.spi_ncs_o,
            self.num_sensors,
            dut.spi_sdio_o,
            dut.spi_sdio_oe_o,
            self.sdio,
            clk_period_ns=CLK_NS,
            sclk_div=self.cfg.sclk_div,
            rst_n=dut.rst_ni,
        )
        self.monitor.start()
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk_i)
        self.tready_initial = int(dut.m_axis_tready.value)
        cocotb.start_soon(self._record_tready())
        self.scoreboard = model.Scoreboard(self.num_sensors, log=dut._log)
        cocotb.start_soon(self.scoreboard.collect(self.sink, accepted_ns))
        self.before_release()
        # Released between edges, so that the time base's zero is unambiguous.
        await Timer(self.first_edge_ns + RESET_CYCLES * CLK_NS + OFF_EDGE_NS - now_ns(), unit="ns")
        dut.rst_ni.value = 1
        self.reset_release_ns = now_ns()
        self.timebase = model.TimeBase(self.reset_release_ns, CLK_NS, self.first_edge_ns)

    def make_plant(self, index):
        return Adxl345Plant(index, self.dut.spi_sclk_o, self.dut.spi_ncs_o, self.sdio, self.int_lines)

    def before_release(self):
        """Called with the models running and rst_ni still low."""

    def start_healthy_sources(self):
        """One healthy sample source per sensor, each seeded from the bench's random."""
        self.sources = [healthy_source(random.Random(self.rng.random())) for _ in range(self.num_sensors)]

    def watch_ncs(self):
        """Keep the plant's data registers at every nCS fall in snapshots[sensor][time]."""
        cocotb.start_soon(self._watch_ncs())

    async def _watch_ncs(self):
        previous = (1 << self.num_sensors) - 1
        while True:
            await self.dut.spi_ncs_o.value_change
            value = self.dut.spi_ncs_o.value
            if not value.is_resolvable:
                continue
            level = int(value)
            fell = previous & ~level
            for sensor in range(self.num_sensors):
                if fell >> sensor & 1:
                    regs = self.plants[sensor].regs[model.REG_DATAX0 : model.REG_DATAX0 + 6]
                    self.snapshots[sensor][now_ns()] = list(regs)
            previous = level

    async def _record_tready(self):
        while True:
            await self.dut.m_axis_tready.value_change
            self.tready_changes.append((now_ns(), int(self.dut.m_axis_tready.value)))

    def bus_problems(self, check_aborts=True):
        """The SPI bus monitor's complaint and, with check_aborts, the plants' aborted transfers."""
        problems = []
        try:
            self.monitor.check()
        except AssertionError as error:
            problems.append(f"SPI bus monitor: {error}")
        if check_aborts:
            for plant in self.plants:
                if plant.aborted:
                    problems.append(f"sensor {plant.index}: {plant.aborted} aborted transfer(s)")
        return problems

    # ---------------------------------------------------------------------------------------------
    # Time and waiting
    # ---------------------------------------------------------------------------------------------

    async def cycles(self, count):
        """Wait for `count` rising clock edges."""
        if count > 0:
            await ClockCycles(self.dut.clk_i, count)

    async def delay(self, count):
        """Wait `count` clock periods of time, keeping the phase to the clock."""
        if count > 0:
            await Timer(count * CLK_NS, unit="ns")

    async def off_edge(self):
        """Wait for the next rising edge and a few ns more."""
        await RisingEdge(self.dut.clk_i)
        await Timer(OFF_EDGE_NS, unit="ns")

    async def wait_for(self, condition, what, limit_cycles, step=None):
        """Wait until condition() holds, checked every `step` cycles; fail after limit_cycles."""
        step = self.WAIT_STEP_CYCLES if step is None else step
        waited = 0
        while not condition():
            if waited >= limit_cycles:
                raise AssertionError(f"{what}: not seen within {limit_cycles} cycles (at {now_ns():.0f} ns)")
            if self.WAIT_BY_TIME:
                await self.delay(step)
            else:
                await ClockCycles(self.dut.clk_i, step)
            waited += step

    def bus_idle(self):
        return not any(plant.selected for plant in self.plants)

    def last_transfer_end_ns(self):
        ends = [plant.transactions[-1]["end_ns"] for plant in self.plants if plant.transactions]
        return max(ends) if ends else 0.0

    async def wait_bus_quiet(self, quiet_cycles=200, limit_cycles=4 * ODR_CYCLES):
        def quiet():
            return self.bus_idle() and now_ns() - self.last_transfer_end_ns() >= quiet_cycles * CLK_NS

        await self.wait_for(quiet, "a quiet bus", limit_cycles, step=10)

    async def wait_read_end(self, sensor, limit_cycles=3 * ODR_CYCLES):
        """Wait for the end of this sensor's next DATA read; returns the transaction."""
        count = len(self.data_reads(sensor))
        await self.wait_for(
            lambda: len(self.data_reads(sensor)) > count,
            f"a DATA read of sensor {sensor}",
            limit_cycles,
            step=self.READ_END_STEP_CYCLES,
        )
        return self.data_reads(sensor)[-1]

    async def wait_ncs_level(self, sensor, level, limit_cycles=None, what=None):
        """Wait (on nCS edges) until nCS of `sensor` is at `level`; returns the time. With
        limit_cycles, fail when it is not there within that many cycles."""
        start = now_ns()
        ncs = self.dut.spi_ncs_o
        while (int(ncs.value) >> sensor & 1) != level:
            if limit_cycles is not None and now_ns() - start > limit_cycles * CLK_NS:
                raise AssertionError(what or f"nCS of sensor {sensor} not {level} within {limit_cycles} cycles")
            await ncs.value_change
        return now_ns()

    # ---------------------------------------------------------------------------------------------
    # Streaming
    # ---------------------------------------------------------------------------------------------

    async def start_stream(self, sensors, phase_range=(1, ODR_CYCLES)):
        """Start 3200 Hz data-ready on each listed plant, each at its own phase past a clock edge."""
        await self.off_edge()
        for sensor in sensors:
            phase = self.rng.randrange(*phase_range) * CLK_NS
            self.stream_start[sensor] = now_ns() + phase
            self.plants[sensor].start_data_ready(ODR_PERIOD_NS, phase_ns=phase, sample_source=self.sources[sensor])

    def stop_stream(self, sensors=None):
        for sensor in range(self.num_sensors) if sensors is None else sensors:
            self.plants[sensor].stop_data_ready()
            self.stream_start.pop(sensor, None)

    def next_data_ready_ns(self, sensor):
        start = self.stream_start.get(sensor)
        if start is None:
            return float("inf")
        if now_ns() <= start:
            return start
        periods = int((now_ns() - start) // ODR_PERIOD_NS) + 1
        return start + periods * ODR_PERIOD_NS

    # ---------------------------------------------------------------------------------------------
    # Registers
    # ---------------------------------------------------------------------------------------------

    @staticmethod
    def sensor_reg(sensor, offset):
        return SENSOR_BASE + SENSOR_STRIDE * sensor + offset

    async def read_reg(self, addr):
        """A 32-bit register read; the response must be OKAY."""
        response = await self.axil.read(addr, 4)
        if response.resp != AxiResp.OKAY:
            raise AssertionError(f"read of 0x{addr:03X} answered {response.resp!r}")
        return int.from_bytes(response.data, "little")

    async def write_reg(self, addr, value):
        """A 32-bit register write; the response must be OKAY. Returns the time of the answer."""
        response = await self.axil.write(addr, int(value).to_bytes(4, "little"))
        if response.resp != AxiResp.OKAY:
            raise AssertionError(f"write of 0x{addr:03X} answered {response.resp!r}")
        return now_ns()
