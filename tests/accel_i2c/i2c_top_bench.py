"""Top-level bench of ivory_accel_i2c_seq (the I2C sequencer's specification): clock, power-up
and reset from a random initial state, one ADXL345 I2C target model per sensor slot on the
shared open-drain bus, their INT lines with asynchronous arrival, the I2C bus monitor, the
AXI4-Lite register master and the AXI4-Stream sink feeding the sequencer model's scoreboard
(tests/accel_seq/model.py: the beat layout and the sensor bookkeeping are the SPI block's,
section 9).

The build's configuration reaches the bench as plusargs (top_plusargs() makes them from the
same dictionary the pytest function builds with), so expected figures never come from the
design. Test files derive their benches from I2cTopBench or use it as it is:

  bench = I2cTopBench(dut, name="...")      # num_sensors: the build's (+num_sensors)
  await bench.start()                       # reset released, models running
  await bench.wait_init()                   # every enabled slot's init table on the bus
  bench.start_stream(...) / stream_until()  # data-ready from the targets at their rate
  rise = await bench.fire_together([...])   # one sample each, INT raised in one instant
  await bench.int_pulse(sensor, cycles)     # a bare INT pulse (no new sample)
  bench.finish()                            # monitor, transfers and scoreboard checks

INT edges reach the pins at a seeded random phase inside the clock cycle after the one they
were asked for (tests/accel_seq/plant.py, RandomArrival); SCL and SDA follow the pads within
the cycle (i2c_bus.py), the line the specification's cycle counts assume.
"""

from __future__ import annotations

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp, AxiStreamBus, AxiStreamSink

import model
from i2c_bus import I2cBus
from i2c_monitor import I2cBusMonitor
from i2c_sigrok import I2cTraceRecorder
from i2c_target import ADDR_ALT_HIGH, ADDR_ALT_LOW, Adxl345I2cTarget
from plant import RandomArrival
from top_bench import RecordingIntLines, accepted_ns

# The design of the I2C top and the wrapper that builds it at other parameters.
HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
FILE_LIST = REPO / "rtl" / "accel_i2c" / "accel_i2c.f"
WRAPPER = HERE / "wrappers" / "tb_accel_i2c_cfg.sv"
# Address-space cap of these tests' builds and simulations (simrun.run's address_space_limit).
TOP_ADDRESS_SPACE_LIMIT = 4 << 30

CLK_NS = model.CLK_PERIOD_NS
CLK_PS = CLK_NS * 1000
# Section 10: the I2C data rate is 800 Hz, 62,500 cycles.
ODR_PERIOD_NS = 1_250_000
ODR_CYCLES = ODR_PERIOD_NS // CLK_NS
OFF_EDGE_NS = 7
RESET_CYCLES = 10
# The clock starts low at the start of the test, so its rising edges are at 10 + 20 k ns;
# rst_ni falls at 1 ns, before the first edge, test_mode_i is high up to 2 ns.
FIRST_EDGE_NS = CLK_NS // 2
RESET_FALL_NS = 1
TEST_MODE_NS = 2

# Register map (the SPI sequencer's specification, section 10, with the I2C sequencer's
# specification, section 6).
REG_ID = 0x000
REG_CONFIG = 0x008
REG_WATCHDOG = 0x00C
REG_APPLY = 0x010
REG_ENABLE = 0x040
REG_BUS_STATUS = 0x030
REG_BUS_CLEAR_COUNT = 0x034
REG_BUS_STUCK_COUNT = 0x038
REG_I2C_TIMING = 0x03C
REG_STRETCH_LIMIT = 0x048
SENSOR_BASE = 0x100
SENSOR_STRIDE = 0x40
SENS_INIT_ENTRY0 = 0x00
SENS_STATUS = 0x24
SENS_FORMAT = 0x28
SENS_SAMPLES = 0x2C
SENS_DEVICE_ADDR = 0x38
SENS_NACK_COUNT = 0x3C
ID_VALUE_I2C = 0x4143_4932  # "ACI2"
STATUS_STATE_MASK = 0x7
STATE_RUN = 2
APPLY_LIMIT_CYCLES = 20_000  # an apply waits at most for one init access on the bus

# Section 7: the I2C init table, in the model's terms.
I2C_INIT_TABLE = (
    model.InitEntry(model.REG_DATA_FORMAT, 0x0F),
    model.InitEntry(model.REG_POWER_CTL, 0x08),
    model.InitEntry(model.REG_BW_RATE, 0x0D),
    model.InitEntry(model.REG_INT_ENABLE, 0x80),
)
INIT_ACCESSES = 2 * len(I2C_INIT_TABLE)

# Section 3: the configuration fields, their plusarg names and defaults.
CFG_DEFAULTS = {
    "num_sensors": 2,
    "scl_low_cycles": 80,
    "scl_high_cycles": 45,
    "glitch_cycles": 8,
    "watchdog_cycles": 125_000,
    "fifo_depth": 16,
    "stretch_limit": 50_000,
}
# Wrapper parameter of each field (tests/accel_i2c/wrappers/tb_accel_i2c_cfg.sv).
WRAPPER_PARAMETERS = {
    "num_sensors": "NUM_SENSORS",
    "scl_low_cycles": "SCL_LOW_CYCLES",
    "scl_high_cycles": "SCL_HIGH_CYCLES",
    "glitch_cycles": "GLITCH_CYCLES",
    "watchdog_cycles": "WATCHDOG_CYCLES",
    "fifo_depth": "FIFO_DEPTH",
    "stretch_limit": "STRETCH_LIMIT",
}
SYNC_STAGES = 2
# Sections 3 and 8: StuckWindowCycles, the stuck-INT window after a read's response. The top
# gives it to the reused units as sclk_div (section 11).
STUCK_WINDOW_CYCLES = 50

AXIL_INPUTS = ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready", "araddr",
               "arprot", "arvalid", "rready")


def now_ns() -> float:
    return get_sim_time("ns")


def build_config(**changes):
    """The configuration of one build: the defaults of section 3 with `changes`."""
    unknown = set(changes) - set(CFG_DEFAULTS)
    if unknown:
        raise ValueError(f"no configuration field {sorted(unknown)}")
    return {**CFG_DEFAULTS, **changes}


def top_plusargs(config):
    return [f"+{name}={value}" for name, value in config.items()]


def wrapper_parameters(config):
    return {WRAPPER_PARAMETERS[name]: value for name, value in config.items()}


def config_from_plusargs():
    """The build's configuration, passed by the pytest function; every field must be there."""
    config = {}
    for name in CFG_DEFAULTS:
        if name not in cocotb.plusargs:
            raise RuntimeError(f"plusarg +{name} missing: the build's configuration is unknown")
        config[name] = int(cocotb.plusargs[name])
    return config


class Timing:
    """Cycle figures of the specification, sections 4.2 to 4.5, for one configuration."""

    def __init__(self, config):
        self.low = config["scl_low_cycles"]  # L
        self.high = config["scl_high_cycles"]  # Hc
        self.period = self.low + self.high + SYNC_STAGES  # P
        self.bus_free = self.low + 3  # t_BUF to the earliest accepting edge

    def write_cycles(self, nbytes):
        return self.high + (19 + 9 * nbytes) * self.period

    def read_cycles(self, nbytes):
        return 2 * self.high + (29 + 9 * nbytes) * self.period

    def init_cycles(self, entries):
        """One sensor's init table with nothing else on the bus (section 10)."""
        # t_BUF to the accepting edge and the scheduler's one hand-off cycle (section 10).
        hand_off = self.bus_free + 1
        return entries * (self.write_cycles(1) + hand_off + self.read_cycles(1) + hand_off)


def default_addresses(num_sensors):
    """DEVICE_ADDR reset values (section 6): 0x53 for even slots, 0x1D for odd."""
    return [ADDR_ALT_LOW if slot % 2 == 0 else ADDR_ALT_HIGH for slot in range(num_sensors)]


def healthy_source(rng):
    """Six random data bytes per sample, never all 0xFF (that pattern is SUSPECT)."""

    def next_sample():
        while True:
            values = [rng.randrange(256) for _ in range(6)]
            if values != [0xFF] * 6:
                return values

    return next_sample


def target_transactions(target):
    """The target's transfers in the sequencer model's transaction form (tests/accel_seq/
    model.py): rw, addr (the register byte), data, start_ns, end_ns, complete, and mb set for a
    multiple-byte access (the I2C part steps its register pointer after every byte of one;
    section 4.1). Only transfers whose device address is this target's count."""
    transactions = []
    for record in target.transfers:
        segments = record["segments"]
        if not segments or segments[0]["address"] != target.address:
            continue
        write = segments[0]
        received = write["received"]
        register = received[0][0] if received else None
        # The block starts every access with address + W and the register byte (section 4.1).
        complete = (
            bool(record["stopped"])
            and not record.get("abandoned")
            and not write["read"]
            and write["acked"]
            and bool(received)
            and all(acked for _, acked in received)
        )
        if len(segments) == 1:
            read = 0
            data = [value for value, _ in received[1:]]
            complete = complete and bool(data)
        else:
            read = 1
            segment = segments[1]
            data = list(segment["sent"])
            acks = segment["master_acks"]
            complete = (
                complete
                and len(segments) == 2
                and segment["address"] == target.address
                and segment["read"]
                and segment["acked"]
                and bool(data)
                and acks == [True] * (len(data) - 1) + [False]
            )
        end_ps = record.get("end_ps")
        transactions.append(
            dict(
                rw=read,
                mb=1 if len(data) > 1 else 0,
                addr=register if register is not None else -1,
                data=data,
                start_ns=record["start_ps"] / 1000,
                end_ns=(end_ps if end_ps is not None else record["start_ps"]) / 1000,
                complete=complete,
                bits=None,
            )
        )
    return transactions


class TopTarget(Adxl345I2cTarget):
    """One slot's ADXL345 with its INT through the bench's asynchronous INT lines."""

    def __init__(self, bench, slot, address, seed):
        super().__init__(
            bench.bus,
            address,
            name=f"adxl_{slot}_0x{address:02x}",
            seed=seed,
            int_set=lambda level: bench.int_lines.set(slot, level),
        )
        self.slot = slot


class I2cTopBench:
    """The block, its targets, bus monitor, stream sink, scoreboard and register master."""

    WAIT_STEP_CYCLES = 20

    def __init__(self, dut, name="top", addresses=None, trace_path=None, table=I2C_INIT_TABLE,
                 async_arrival=True):
        self.dut = dut
        self.name = name
        self.config = config_from_plusargs()
        self.num_sensors = self.config["num_sensors"]
        self.timing = Timing(self.config)
        # The physical part on the bus for each slot; a slot's DEVICE_ADDR must name it.
        if addresses is None:
            addresses = default_addresses(self.num_sensors)
        self.addresses = list(addresses)
        if len(self.addresses) != self.num_sensors:
            raise ValueError(f"{len(self.addresses)} target addresses for {self.num_sensors} slots")
        if len(set(self.addresses)) != len(self.addresses):
            raise ValueError(f"target addresses {self.addresses} are not distinct")
        self.table = tuple(table)
        self.trace_path = trace_path
        self.async_arrival = async_arrival
        self.cfg = model.Config(
            num_sensors=self.num_sensors,
            sclk_div=STUCK_WINDOW_CYCLES,  # only the stuck window uses it (section 11)
            glitch_cycles=self.config["glitch_cycles"],
            watchdog_cycles=self.config["watchdog_cycles"],
            fifo_depth=self.config["fifo_depth"],
        )
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}:{name}")
        self.timebase = None
        self.tready_changes = []
        self.tready_initial = 1
        self.recorder = None
        self.latency_lines = []
        self.allow_nack = False  # transfers that no target acknowledged are a failure

    # ---------------------------------------------------------------------------------------------
    # Start-up
    # ---------------------------------------------------------------------------------------------

    async def start(self):
        """Power-up, the models, and rst_ni released RESET_CYCLES cycles after the first edge."""
        dut = self.dut
        self.first_edge_ns = now_ns() + FIRST_EDGE_NS
        if len(dut.int_i) != self.num_sensors:
            raise AssertionError(
                f"int_i is {len(dut.int_i)} wide, the build has {self.num_sensors} slots"
            )
        # As the SPI bench: the first evaluation sees the clock low, rst_ni high and test mode on,
        # then rst_ni falls before the first rising edge, so every flop is reset by an
        # asynchronous edge before any assertion samples it whatever its random power-up value.
        dut.clk_i.value = Immediate(0)
        dut.rst_ni.value = Immediate(1)
        dut.test_mode_i.value = Immediate(1)
        dut.m_axis_tready.value = Immediate(1)
        dut.int_i.value = Immediate(0)
        dut.i2c_scl_i.value = Immediate(1)
        dut.i2c_sda_i.value = Immediate(1)
        for name in AXIL_INPUTS:
            getattr(dut, f"s_axil_{name}").value = Immediate(0)
        Clock(dut.clk_i, CLK_NS, unit="ns").start(start_high=False)
        await Timer(RESET_FALL_NS, unit="ns")
        dut.rst_ni.value = 0
        await Timer(TEST_MODE_NS - RESET_FALL_NS, unit="ns")
        dut.test_mode_i.value = 0
        arrival = None
        if self.async_arrival:
            arrival = RandomArrival(random.Random(f"{cocotb.RANDOM_SEED}:pin arrival"), CLK_NS,
                                    self.first_edge_ns)
        self.int_lines = RecordingIntLines(dut.int_i, self.num_sensors, arrival=arrival)
        clock_phase_ps = model.to_ps(self.first_edge_ns) % CLK_PS
        self.bus = I2cBus(dut, random.Random(f"{cocotb.RANDOM_SEED}:bus"), clock_phase_ps,
                          prefix="i2c_")
        self.targets = [
            TopTarget(self, slot, address, seed=self.rng.randrange(1 << 30))
            for slot, address in enumerate(self.addresses)
        ]
        self.monitor = I2cBusMonitor(self.bus, dut.rst_ni, name=f"{self.name}: I2C monitor")
        self.axil = AxiLiteMaster(
            AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni, reset_active_level=False
        )
        # Let the asynchronous reset settle the outputs before anything watches them.
        await Timer(CLK_NS, unit="ns")
        self.bus.start()
        self.monitor.start()
        if self.trace_path is not None:
            self.recorder = I2cTraceRecorder(self.trace_path, self.bus)
            self.recorder.start()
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

    def before_release(self):
        """Called with the models running and rst_ni still low."""

    async def _record_tready(self):
        while True:
            await self.dut.m_axis_tready.value_change
            self.tready_changes.append((now_ns(), int(self.dut.m_axis_tready.value)))

    # ---------------------------------------------------------------------------------------------
    # Time and waiting
    # ---------------------------------------------------------------------------------------------

    async def cycles(self, count):
        """A delay of `count` clock periods (the phase to the clock kept)."""
        if count > 0:
            await Timer(count * CLK_NS, unit="ns")

    async def edges(self, count):
        if count > 0:
            await ClockCycles(self.dut.clk_i, count)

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
                raise AssertionError(
                    f"{what}: not seen within {limit_cycles} cycles (at {now_ns():.0f} ns)"
                )
            await self.cycles(step)
            waited += step

    def bus_idle(self):
        """No transfer or bus clear on the wire (as the monitor decodes it)."""
        return self.monitor.state in ("idle", "suspended") and self.bus.levels() == (1, 1)

    def last_transfer_end_ns(self):
        ends = [transfer["end_ps"] for transfer in self.monitor.transfers if transfer["end_ps"]]
        return max(ends) / 1000 if ends else 0.0

    async def wait_bus_quiet(self, quiet_cycles=200, limit_cycles=4 * ODR_CYCLES):
        def quiet():
            since_ns = now_ns() - self.last_transfer_end_ns()
            return self.bus_idle() and since_ns >= quiet_cycles * CLK_NS

        await self.wait_for(quiet, "a quiet bus", limit_cycles, step=10)

    # ---------------------------------------------------------------------------------------------
    # Transfers, per slot
    # ---------------------------------------------------------------------------------------------

    def transactions(self, sensor):
        return target_transactions(self.targets[sensor])

    def init_done(self, sensor):
        return len(self.transactions(sensor)) >= INIT_ACCESSES

    async def wait_init(self, sensors=None, limit_cycles=None):
        sensors = range(self.num_sensors) if sensors is None else sensors
        if limit_cycles is None:
            # Every slot's table one after the other, with room for one more (section 10).
            limit_cycles = (self.num_sensors + 1) * self.timing.init_cycles(len(self.table)) + 5000
        await self.wait_for(
            lambda: all(self.init_done(sensor) for sensor in sensors),
            f"init of sensors {list(sensors)}",
            limit_cycles,
            step=50,
        )

    def init_errors(self, sensor):
        """One slot's init on the wire: every table entry written once with a one-byte write
        and read back once with a one-byte read, in order (sections 6 and 7); the target's
        register writes are the table's and each readback returned the value written."""
        transactions = self.transactions(sensor)
        errors = model.check_init_transactions(sensor, transactions, self.table)
        want = model.init_writes(self.table)
        target = self.targets[sensor]
        if target.writes[: len(want)] != want:
            errors.append(
                f"sensor {sensor}: the target saw writes {target.writes}, expected {want}"
            )
        readbacks = transactions[1:INIT_ACCESSES:2]
        if len(readbacks) != len(self.table):
            errors.append(
                f"sensor {sensor}: {len(readbacks)} readbacks for {len(self.table)} entries"
            )
        for entry, readback in zip(self.table, readbacks):
            if list(readback["data"]) != [entry.data]:
                errors.append(
                    f"sensor {sensor}: readback of 0x{entry.addr:02X} returned {readback['data']},"
                    f" written 0x{entry.data:02X}"
                )
        return errors

    def data_reads(self, sensor):
        return self.transactions(sensor)[INIT_ACCESSES:]

    async def wait_beats(self, count, limit_cycles=4 * ODR_CYCLES):
        await self.wait_for(lambda: len(self.scoreboard.received) >= count, f"{count} beats",
                            limit_cycles)

    # ---------------------------------------------------------------------------------------------
    # Data-ready
    # ---------------------------------------------------------------------------------------------

    def start_stream(self, sensors, period_ns=ODR_PERIOD_NS, phases_ns=None, sources=None):
        """Data-ready on each listed target at period_ns, each from its own phase (a few ns
        past a clock edge; random by default)."""
        for position, sensor in enumerate(sensors):
            if phases_ns is None:
                phase = self.rng.randrange(period_ns // CLK_NS) * CLK_NS + OFF_EDGE_NS
            else:
                phase = phases_ns[position]
            if sources is None:
                source = healthy_source(random.Random(self.rng.random()))
            else:
                source = sources[position]
            self.targets[sensor].start_data_ready(period_ns, phase_ns=phase, sample_source=source)

    def stop_stream(self, sensors=None):
        for sensor in range(self.num_sensors) if sensors is None else sensors:
            self.targets[sensor].stop_data_ready()

    async def stream_until(self, sensors, samples_per_sensor, **stream_args):
        """Run data-ready on the listed targets until each has produced samples_per_sensor."""
        await self.off_edge()
        self.start_stream(sensors, **stream_args)
        running = set(sensors)
        while running:
            await self.cycles(200)
            for sensor in sorted(running):
                if len(self.targets[sensor].samples) >= samples_per_sensor:
                    self.targets[sensor].stop_data_ready()
                    running.discard(sensor)

    def random_sample(self):
        return healthy_source(self.rng)()

    async def fire_together(self, sensors):
        """A new sample in every listed target, INT raised in the same instant between clock
        edges; returns the earliest time a rise reached its pin (all land in one cycle)."""
        samples = {sensor: self.random_sample() for sensor in sensors}
        await self.off_edge()
        arrivals = [self.targets[sensor].load_sample(samples[sensor]) for sensor in sensors]
        return min(arrivals)

    async def int_pulse(self, sensor, cycles_high):
        """INT of `sensor` high for cycles_high clock periods, no new sample: with the
        asynchronous arrival the pin is high at exactly cycles_high rising edges."""
        self.int_lines.set(sensor, 1)
        await Timer(cycles_high * CLK_NS, unit="ns")
        self.int_lines.set(sensor, 0)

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

    async def apply(self, limit_cycles=APPLY_LIMIT_CYCLES):
        """Write APPLY and wait until it reads 0 again (the SPI sequencer's specification,
        section 10); returns the time it was seen done."""
        await self.write_reg(REG_APPLY, 1)
        start = now_ns()
        while await self.read_reg(REG_APPLY) & 1:
            if now_ns() - start > limit_cycles * CLK_NS:
                raise AssertionError(f"APPLY still pending {limit_cycles} cycles after the write")
            await self.cycles(10)
        return now_ns()

    async def set_device_addresses(self, slots):
        """Write each listed slot's DEVICE_ADDR with its target's address, then apply."""
        for slot in slots:
            await self.write_reg(self.sensor_reg(slot, SENS_DEVICE_ADDR), self.addresses[slot])
        return await self.apply()

    async def sensor_state(self, sensor):
        return await self.read_reg(self.sensor_reg(sensor, SENS_STATUS)) & STATUS_STATE_MASK

    # ---------------------------------------------------------------------------------------------
    # Checks
    # ---------------------------------------------------------------------------------------------

    def latency_cycles(self, rise_ns, beat):
        """Cycles from the cycle in which an INT rise reached its pin to the first cycle of the
        beat's tvalid (tready held high: the sink takes the beat at the edge after that)."""
        return self.timebase.cycles_between(rise_ns, beat.time_ns - CLK_NS)

    def bus_problems(self):
        """The monitor's complaints, transfers no target answered, transfers cut short."""
        problems = []
        try:
            self.monitor.check()
        except AssertionError as error:
            problems.append(str(error))
        known = set(self.addresses)
        for transfer in self.monitor.transfers:
            segments = transfer["segments"]
            start = transfer["start_ps"] / 1000
            if transfer["aborted"]:
                problems.append(f"transfer at {start:.0f} ns cut short: {transfer['aborted']}")
                continue
            if not segments or segments[0]["address"] is None:
                problems.append(f"transfer at {start:.0f} ns ended before its device address")
                continue
            address = segments[0]["address"]
            if not self.allow_nack and (address not in known or not segments[0]["address_ack"]):
                problems.append(
                    f"transfer at {start:.0f} ns to device 0x{address:02X}: no target acknowledged"
                )
        if self.monitor.bus_clears and not self.allow_nack:
            problems.append(f"{len(self.monitor.bus_clears)} bus clear(s) on a healthy bus")
        return problems

    def expectation(self, check_watchdog=True):
        return model.expect(
            self.cfg,
            self.timebase,
            self.int_lines.changes,
            {sensor: self.transactions(sensor) for sensor in range(self.num_sensors)},
            now_ns(),
            ready_changes=self.tready_changes,
            ready_initial=self.tready_initial,
            table=self.table,
            check_watchdog=check_watchdog,
        )

    def finish(self, check_watchdog=True):
        """Bus monitor, transfer and scoreboard checks; returns the model's expectation."""
        if self.recorder is not None:
            self.recorder.close()
        problems = self.bus_problems()
        expectation = self.expectation(check_watchdog)
        try:
            self.scoreboard.check(expectation)
        except AssertionError as error:
            problems.append(str(error))
        figures = ", ".join(
            f"{name} {value:.0f} ns" for name, value in sorted(self.monitor.measured.items())
        )
        self.dut._log.info(
            "I2C monitor: %d transfers; extreme figures: %s", len(self.monitor.transfers), figures
        )
        if problems:
            raise AssertionError("\n".join(problems))
        return expectation

    def check_no_loss(self, expectation, per_sensor, sensors=None):
        """Every sample each listed target produced was read once and arrived as one beat, the
        sequence numbers without a gap (tready held high)."""
        errors = []
        received = self.scoreboard.by_sensor()
        for sensor in range(self.num_sensors) if sensors is None else sensors:
            samples = self.targets[sensor].samples
            if len(samples) != per_sensor:
                errors.append(
                    f"sensor {sensor}: the target produced {len(samples)} samples, not {per_sensor}"
                )
            unread = [index for index, sample in enumerate(samples) if sample.read_bytes is None]
            if unread:
                errors.append(f"sensor {sensor}: samples {unread} never read")
            changed = [
                index
                for index, sample in enumerate(samples)
                if sample.read_bytes is not None and list(sample.read_bytes) != list(sample.bytes6)
            ]
            if changed:
                errors.append(f"sensor {sensor}: samples {changed} read with other bytes")
            served = [list(sample.read_bytes or []) for sample in samples]
            if [list(read["data"]) for read in expectation.reads[sensor]] != served:
                errors.append(
                    f"sensor {sensor}: DATA reads on the bus differ from the target's samples"
                )
            # A sample the part loaded at the STOP of a read of it (it came during the burst)
            # drops INT for less than a cycle: no edge sees the drop, the sample has no INT
            # rise of its own and is the re-read's (the SPI sequencer's specification,
            # section 6). Every other sample starts a high run of its own.
            seen_rises = {
                model.to_ps(time_ns)
                for time_ns, level in model.sampled_changes(self.int_lines.changes[sensor],
                                                            self.timebase)
                if level
            }
            own_rises = [
                sample.int_rise_ns
                for sample in samples
                if sample.int_rise_ns is not None and model.to_ps(sample.int_rise_ns) in seen_rises
            ]
            rises = [run.rise_ns for run in expectation.runs[sensor] if run.qualifies]
            if [model.to_ps(rise) for rise in rises] != [model.to_ps(rise) for rise in own_rises]:
                errors.append(
                    f"sensor {sensor}: qualified INT rises differ from the target's samples"
                )
            seqs = [beat.fields["seq"] for beat in received.get(sensor, [])]
            if seqs != [index & 0xFF for index in range(per_sensor)]:
                errors.append(
                    f"sensor {sensor}: sequence {seqs[:8]}... is not 0..{per_sensor - 1}"
                    " without a gap"
                )
            if expectation.dropped(sensor):
                errors.append(f"sensor {sensor}: {len(expectation.dropped(sensor))} beats dropped")
        if errors:
            raise AssertionError("\n".join(errors))
