"""Unit tests of the register block ivory_csr in I2C mode (the I2C sequencer's specification,
section 6, with the SPI sequencer's specification, section 10, for everything the I2C map keeps).

The SPI register-block bench (tests/accel_seq/test_csr.py) checks every AXI4-Lite handshake
and every cycle against a register model; here it runs on the I2C register model
(i2c_csr_model.py) with the I2C-only inputs and outputs added: the sensors' NACK events, the
engine's bus-clear and bus-stuck pulses, the synchronized bus levels and the active device
addresses. Test top: wrappers/tb_i2c_csr.sv, built at the default configuration and for eight
sensors with other timing figures.
"""

from __future__ import annotations

import random
import shutil
import subprocess
import zlib
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Lock, RisingEdge, Timer

import csr_model
import i2c_csr_model
import pkg_structs
from csr_model import RESP_OKAY, RESP_SLVERR, SensorInputs, sensor_reg_addr
from i2c_csr_model import I2cCsrConfig, I2cCsrModel
from test_csr import CLK_NS, CsrBench, Sample, _int, hexs, interesting_word, us

TESTS_DIR = Path(__file__).resolve().parent
REPO_ROOT = TESTS_DIR.parents[1]
SOURCES = [
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_accel_pkg.sv",
    REPO_ROOT / "rtl" / "accel_i2c" / "ivory_accel_i2c_pkg.sv",
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_csr.sv",
]
WRAPPER = TESTS_DIR / "wrappers" / "tb_i2c_csr.sv"

WORD_MASK = 0xFFFF_FFFF
CONFIGS = {
    "default": I2cCsrConfig(),
    # Eight sensors; I2C_TIMING shows the low 8 bits of SCL_HIGH_CYCLES 300 (0x2C).
    "n8": I2cCsrConfig(num_sensors=8, scl_low_cycles=115, scl_high_cycles=300, glitch_cycles=200,
                       watchdog_cycles=250_000, fifo_depth=32, stretch_limit=16),
    # The ends of section 3's ranges with two sensors.
    "limits": I2cCsrConfig(num_sensors=2, scl_low_cycles=80, scl_high_cycles=45, glitch_cycles=1,
                           watchdog_cycles=1, fifo_depth=2, stretch_limit=0xFFFF_FFFF),
    # GLITCH_CYCLES at the top of section 3's range (1 .. 255, the CONFIG field's width).
    "wide_glitch": I2cCsrConfig(num_sensors=2, glitch_cycles=255),
    # One sensor (section 3: 1 .. 8).
    "one": I2cCsrConfig(num_sensors=1),
}
EVENT_NAMES_I2C = ("nack", "sample", "stale", "stuck", "failed", "init_done")
STICKY_STATUS_BITS = (csr_model.STATUS_STALE, csr_model.STATUS_STUCK, csr_model.STATUS_FAILED,
                      csr_model.STATUS_SUSPECT, i2c_csr_model.STATUS_NACK)
REINIT_SLACK = 2


class I2cSample(Sample):
    """Pin values of one cycle, with the I2C-only ports."""

    __slots__ = ("bus_clear", "bus_stuck", "scl_level", "sda_level", "dev_addr")


class I2cCsrBench(CsrBench):
    """CsrBench on the I2C register model and the I2C wrapper's extra ports."""

    def __init__(self, dut, seed_name: str):  # noqa: the SPI bench's fields, set for I2C
        self.dut = dut
        self.name = str(cocotb.plusargs.get("i2c_csr_config", ""))
        if self.name not in CONFIGS:
            raise AssertionError(f"no configuration known by the name {self.name!r} (+i2c_csr_config)")
        self.cfg = CONFIGS[self.name]
        self.n = self.cfg.num_sensors
        self.model = I2cCsrModel(self.cfg)
        self.rng = random.Random(zlib.crc32(seed_name.encode()))
        self.seed_name = seed_name
        self.cycle = 0
        self.errors = []
        self.checking = False
        self.in_reset = False
        self.time_base = self.rng.randrange(1 << 32)
        self.status = [SensorInputs() for _ in range(self.n)]
        self.prev = None
        self.aw = None
        self.w = None
        self.ar = None
        self.spec = None
        self.windows = []
        self.irq_prev_allowed = set()
        self.apply_prev = False
        self.free_apply = False
        self.acks = []
        self.restart_log = []
        self.cfg_log = []
        self.writes = []
        self.reads = []
        self.hs_log = []
        self.event_log = []
        self.irq_log = []
        self.check_irq = True
        self.write_lock = Lock()
        self.read_lock = Lock()
        self.event_decode = {}
        # I2C additions.
        self.scl_level = 1
        self.sda_level = 1
        self.dev_addr_log = []  # (cycle, dev_addr_o) at every change
        self.bus_event_log = []  # (edge, "clear" | "stuck")

    # ------------------------------------------------------------------------------------------

    async def start(self, reset_cycles: int = 4):
        dut = self.dut
        got = {name: int(getattr(dut, f"cfg_{name}_o").value) for name in (
            "num_sensors", "scl_low_cycles", "scl_high_cycles", "glitch_cycles", "watchdog_cycles",
            "fifo_depth", "stretch_limit")}
        want = {name: getattr(self.cfg, name) for name in got}
        assert got == want, f"{self.name} is built with {got}, the test models {want}"
        assert len(dut.sensor_cfg_o) == self.n * pkg_structs.width("sensor_cfg_t"), (
            "sensor_cfg_o is not N x sensor_cfg_t")
        assert len(dut.dev_addr_o) == self.n * 7, "dev_addr_o is not N x 7 bits"
        assert len(dut.sensor_status_i) == self.n * pkg_structs.width("sensor_status_t")
        assert len(dut.sensor_event_i) == self.n * pkg_structs.width("i2c_sensor_event_t"), (
            "sensor_event_i is not N x i2c_sensor_event_t")
        # The SPI bench's start-up without its SPI configuration check.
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
        super().idle_inputs()
        self.dut.bus_clear_i.value = 0
        self.dut.bus_stuck_i.value = 0
        self.drive_levels()

    def drive_levels(self):
        self.dut.scl_level_i.value = self.scl_level
        self.dut.sda_level_i.value = self.sda_level

    async def set_levels(self, scl: int, sda: int):
        await RisingEdge(self.dut.clk_i)
        self.scl_level = scl
        self.sda_level = sda
        self.drive_levels()

    async def pulse(self, events: dict | None = None, suspect: int | None = None, drop: int | None = None,
                    cycles: int = 1, bus_clear: bool = False, bus_stuck: bool = False):
        """Drive event inputs for `cycles` cycles starting at the next edge, then clear them."""
        dut = self.dut
        await RisingEdge(dut.clk_i)
        if events:
            dut.sensor_event_i.value = pkg_structs.pack_array(
                "i2c_sensor_event_t", [events.get(s, {}) for s in range(self.n)])
        if suspect is not None:
            dut.suspect_i.value = 1
            dut.suspect_sensor_i.value = suspect
        if drop is not None:
            dut.drop_i.value = 1
            dut.drop_sensor_i.value = drop
        if bus_clear:
            dut.bus_clear_i.value = 1
        if bus_stuck:
            dut.bus_stuck_i.value = 1
        await ClockCycles(dut.clk_i, cycles)
        dut.sensor_event_i.value = 0
        dut.suspect_i.value = 0
        dut.drop_i.value = 0
        dut.bus_clear_i.value = 0
        dut.bus_stuck_i.value = 0
        dut.suspect_sensor_i.value = self.rng.randrange(8)
        dut.drop_sensor_i.value = self.rng.randrange(8)

    # ------------------------------------------------------------------------------------------
    # Monitor additions

    def _sample(self) -> I2cSample:
        base = super()._sample()
        s = I2cSample()
        for name in Sample.__slots__:
            setattr(s, name, getattr(base, name))
        dut = self.dut
        s.bus_clear = _int(dut.bus_clear_i)
        s.bus_stuck = _int(dut.bus_stuck_i)
        s.scl_level = _int(dut.scl_level_i)
        s.sda_level = _int(dut.sda_level_i)
        s.dev_addr = _int(dut.dev_addr_o)
        return s

    def _decode_events(self, value: int) -> list:
        if value not in self.event_decode:
            self.event_decode[value] = pkg_structs.unpack_array("i2c_sensor_event_t", value, self.n)
        return self.event_decode[value]

    def _edge(self, s: I2cSample):
        """As the SPI bench's, with the bus pulses: the model's edge takes them together."""
        if s.ack == 1:
            self.acks.append(self.cycle)
            if not self.free_apply:
                restarts = self.model.apply()
                for sensor, outcome in enumerate(restarts):
                    if outcome is csr_model.RESTART_YES or outcome is csr_model.RESTART_EITHER:
                        self.windows.append(dict(sensor=sensor, earliest=self.cycle, latest=self.cycle,
                                                 required=outcome is csr_model.RESTART_YES, kind="apply"))
        if s.events or s.suspect or s.drop or s.bus_clear or s.bus_stuck:
            self.event_log.append((self.cycle, s))
        if s.bus_clear == 1:
            self.bus_event_log.append((self.cycle, "clear"))
        if s.bus_stuck == 1:
            self.bus_event_log.append((self.cycle, "stuck"))
        events = self._decode_events(s.events or 0)
        suspect = s.suspect_sensor if s.suspect == 1 else None
        drop = s.drop_sensor if s.drop == 1 else None
        self.model.edge(events, suspect, drop, s.fifo_level or 0, bus_clear=s.bus_clear == 1,
                        bus_stuck=s.bus_stuck == 1)

    def _observe(self, s: I2cSample):
        if s.rst == 1 and self.checking:
            self.model.sample_bus_levels(s.scl_level or 0, s.sda_level or 0)
        super()._observe(s)

    def _observe_reset(self, s: I2cSample):
        super()._observe_reset(s)
        if s.dev_addr != self.model.dev_addr_value():
            self.error(f"in reset: dev_addr_o {hexs(s.dev_addr)} is not the reset addresses"
                       f" {hexs(self.model.dev_addr_value())}")

    def _check_outputs(self, s: I2cSample):
        super()._check_outputs(s)
        if not self.dev_addr_log or self.dev_addr_log[-1][1] != s.dev_addr:
            self.dev_addr_log.append((self.cycle, s.dev_addr))
        if not self.free_apply and s.dev_addr != self.model.dev_addr_value():
            self.error(f"dev_addr_o {self._addr_text(s.dev_addr)}, active model"
                       f" {self._addr_text(self.model.dev_addr_value())}")

    async def read_either(self, addr: int, set_bit) -> int:
        """A read of which the model cannot foresee one bit: set_bit(model, value) puts that bit
        in either state; the read must match one of the two, and the model takes that one."""
        with_one = self.model.clone()
        set_bit(with_one, True)
        set_bit(self.model, False)
        self.spec = with_one
        _, got = await self.read(addr)
        self.spec = None
        is_set = got == with_one.read(addr)[1] and got != self.model.read(addr)[1]
        set_bit(self.model, is_set)
        return got

    def _addr_text(self, value) -> str:
        if value is None:
            return "X"
        return "[" + ", ".join(f"0x{value >> (7 * k) & 0x7F:02X}" for k in range(self.n)) + "]"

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


class SpiCfgModel(I2cCsrModel):
    """The I2C model with sensor_cfg_o in the SPI struct: the wrapper's dev_addr_o carries the
    device addresses (section 11: output dev_addr_o[N])."""

    def active_value(self) -> int:
        if self._active_value is None:
            self._active_value = self.active_value_spi()
        return self._active_value


def make_bench(dut, seed_name: str) -> I2cCsrBench:
    bench = I2cCsrBench(dut, seed_name)
    bench.model = SpiCfgModel(bench.cfg)
    return bench


# ----------------------------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------------------------


def mapped(bench) -> list:
    return sorted(bench.model.regs.values(), key=lambda reg: reg.offset)


def dev_addr_reg(sensor: int) -> int:
    return sensor_reg_addr(sensor, i2c_csr_model.SENS_DEVICE_ADDR)


def nack_count_reg(sensor: int) -> int:
    return sensor_reg_addr(sensor, i2c_csr_model.SENS_NACK_COUNT)


def status_reg(sensor: int) -> int:
    return sensor_reg_addr(sensor, csr_model.SENS_STATUS)


async def read_bus_registers(bench):
    await bench.quiet(2)
    for addr in (csr_model.REG_IRQ_STATUS, i2c_csr_model.REG_BUS_STATUS, i2c_csr_model.REG_BUS_CLEAR_COUNT,
                 i2c_csr_model.REG_BUS_STUCK_COUNT):
        await bench.read(addr)
    for sensor in range(bench.n):
        await bench.read(status_reg(sensor))
        await bench.read(nack_count_reg(sensor))


# ----------------------------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=us(40_000), timeout_unit="us")
async def reset_values_and_access_types(dut):
    """Every register's reset value against section 6's tables, then writes of all-ones, zero
    and a random word to each: RO ignored, RW and RW(s) read back their fields only."""
    bench = make_bench(dut, "i2c_csr_reset_values")
    await bench.start()
    model = bench.model
    cfg = bench.cfg
    # The figures section 6 prints, typed in, against the model (which the reads are checked on).
    printed = {
        csr_model.REG_ID: 0x4143_4932,
        csr_model.REG_CONFIG: cfg.num_sensors | cfg.fifo_depth << 8 | (cfg.glitch_cycles & 0xFF) << 24,
        csr_model.REG_WATCHDOG: cfg.watchdog_cycles,
        i2c_csr_model.REG_I2C_TIMING: (cfg.scl_low_cycles & 0xFF) | (cfg.scl_high_cycles & 0xFF) << 8,
        i2c_csr_model.REG_STRETCH_LIMIT: cfg.stretch_limit,
        i2c_csr_model.REG_BUS_STATUS: 0x300,  # lines high (the bench drives them idle), not stuck
        i2c_csr_model.REG_BUS_CLEAR_COUNT: 0,
        i2c_csr_model.REG_BUS_STUCK_COUNT: 0,
        csr_model.REG_ENABLE: 0x03 if cfg.num_sensors >= 2 else 0x01,  # slots 0 and 1 only
    }
    for sensor in range(bench.n):
        printed[dev_addr_reg(sensor)] = 0x53 if sensor % 2 == 0 else 0x1D
        printed[nack_count_reg(sensor)] = 0
        printed[sensor_reg_addr(sensor, csr_model.SENS_POLL_PERIOD)] = 62_500
        for entry, word in enumerate((0x8031_FF0F, 0x802D_FF08, 0x802C_FF0D, 0x802E_FF80, 0, 0, 0, 0)):
            printed[sensor_reg_addr(sensor, 4 * entry)] = word
    for addr, value in printed.items():
        assert model.read(addr) == (RESP_OKAY, value), f"model 0x{addr:03X}: {model.read(addr)} not 0x{value:08X}"
    regs = mapped(bench)
    for reg in regs:
        resp, value = await bench.read(reg.offset)
        assert resp == RESP_OKAY, f"{reg.name}: reset read answered {resp}"
        if reg.offset in printed:
            assert value == printed[reg.offset], f"{reg.name}: reset 0x{value:08X}, section 6 0x{printed[reg.offset]:08X}"
    assert dut.dev_addr_o.value == model.dev_addr_value(), "dev_addr_o after reset"
    for reg in regs:
        for value in (WORD_MASK, 0, interesting_word(bench.rng)):
            if reg.offset == csr_model.REG_APPLY:
                continue  # APPLY below, with its acknowledge
            await bench.write(reg.offset, value)
            await bench.read(reg.offset)
    # APPLY of all the writes: DEVICE_ADDR reaches dev_addr_o only at the acknowledge.
    await bench.write_apply()
    _, pending = await bench.read(csr_model.REG_APPLY)
    assert pending == 1, "APPLY reads 1 while pending"
    await bench.ack_apply()
    await bench.cycles(3)
    _, pending = await bench.read(csr_model.REG_APPLY)
    assert pending == 0, "APPLY reads 0 once applied"
    for reg in regs:
        await bench.read(reg.offset)
    await bench.finish(min_reads=4 * len(regs), min_writes=3 * (len(regs) - 1))


@cocotb.test(timeout_time=us(60_000), timeout_unit="us")
async def slverr_whole_space(dut):
    """All 1024 word addresses read and every hole written: SLVERR exactly where neither map
    has a register (per-sensor registers of slots at or above N included), zero read data."""
    bench = make_bench(dut, "i2c_csr_slverr_space")
    await bench.start()
    model = bench.model
    holes = model.holes()
    # The offsets the I2C map adds are not holes; the SPI map's holes between them stay holes.
    for addr in (0x030, 0x034, 0x038, 0x03C, 0x048):
        assert addr not in holes
    for addr in (0x01C, 0x04C, 0x0FC):
        assert addr in holes, f"0x{addr:03X} is mapped in neither map"
    for word in range(csr_model.WORD_COUNT):
        await bench.read(4 * word | bench.rng.randrange(4))
    for addr in holes:
        resp = await bench.write(addr | bench.rng.randrange(4), WORD_MASK)
        assert resp == RESP_SLVERR, f"hole 0x{addr:03X} write answered {resp}"
    for addr in model.out_of_range_sensor_addrs():
        assert await bench.read(addr) == (RESP_SLVERR, 0), f"sensor register 0x{addr:03X} of a missing slot"
    for reg in mapped(bench):
        await bench.read(reg.offset)
    await bench.finish(min_reads=csr_model.WORD_COUNT, min_writes=len(holes))


@cocotb.test(timeout_time=us(40_000), timeout_unit="us")
async def byte_strobes(dut):
    """All sixteen WSTRB patterns on DEVICE_ADDR, IRQ_ENABLE and a POLL_PERIOD; W1C strobes on
    BUS_STATUS and the NACK bit."""
    bench = make_bench(dut, "i2c_csr_byte_strobes")
    await bench.start()
    targets = [dev_addr_reg(s) for s in range(bench.n)] + [
        csr_model.REG_IRQ_ENABLE, sensor_reg_addr(bench.n - 1, csr_model.SENS_POLL_PERIOD)]
    for addr in targets:
        for strb in range(16):
            await bench.write(addr, interesting_word(bench.rng), strb)
            await bench.read(addr)
    # Sticky bits in two lanes: STATUS.NACK [11] and IRQ BUS_STUCK [8] in byte 1, BUS_STATUS
    # BUS_STUCK [0] and IRQ NACK/BUS_CLEAR [7:6] in byte 0. A clear without its lane keeps the bit.
    for lanes in ((0b1110, 0b1101), (0b0001, 0b0010)):
        await bench.quiet()
        await bench.pulse(events={0: dict(nack=1, stale=1)}, bus_stuck=True, bus_clear=True)
        await bench.quiet()
        for strb in lanes:
            await bench.write(i2c_csr_model.REG_BUS_STATUS, WORD_MASK, strb)
            await bench.read(i2c_csr_model.REG_BUS_STATUS)
            await bench.write(status_reg(0), WORD_MASK, strb)
            await bench.read(status_reg(0))
            await bench.write(csr_model.REG_IRQ_STATUS, WORD_MASK, strb)
            await bench.read(csr_model.REG_IRQ_STATUS)
    await bench.finish(min_reads=16 * len(targets), min_writes=16 * len(targets))


@cocotb.test(timeout_time=us(60_000), timeout_unit="us")
async def device_addr_shadow_and_apply(dut):
    """DEVICE_ADDR is a shadow: dev_addr_o holds the active addresses until apply_ack, the
    register reads the written value, and the apply restarts exactly the sensors whose
    DEVICE_ADDR (or table) was written since the last apply; rewriting the same value counts."""
    bench = make_bench(dut, "i2c_csr_device_addr")
    await bench.start()
    n = bench.n
    model = bench.model
    rng = bench.rng
    await bench.write(csr_model.REG_IRQ_ENABLE, 1 << csr_model.IRQ_APPLY_DONE)

    def restarts_at(cycle):
        return [value for c, value in bench.restart_log if c == cycle]

    async def apply_and_check(expected_restart_mask, label):
        """expected_restart_mask: the sensors whose address or table was written; those the
        apply leaves disabled may restart or not (csr_model: RESTART_EITHER), the others must."""
        required = expected_restart_mask & model.enable_shadow
        mark = len(bench.acks)
        log_mark = len(bench.dev_addr_log)
        await bench.write_apply()
        await bench.cycles(rng.randrange(1, 8))
        await bench.ack_apply(delay=rng.randrange(5))
        await bench.cycles(REINIT_SLACK + 2)
        assert len(bench.acks) == mark + 1, f"{label}: no apply seen"
        ack = bench.acks[-1]
        pulses = [value for c, value in bench.restart_log if ack - 1 <= c <= ack + 2]
        got = 0
        for value in pulses:
            got |= value
        assert got & required == required and got & ~expected_restart_mask == 0, (
            f"{label}: restart_o {got:0{n}b} around the apply at {ack}, expected {required:0{n}b}"
            f" (and at most {expected_restart_mask:0{n}b})")
        changes = [c for c, _ in bench.dev_addr_log[log_mark:]]
        assert all(c in (ack, ack + 1) for c in changes), f"{label}: dev_addr_o changed at {changes}, apply at {ack}"
        return ack

    # 1: a new address for sensor 0, held for many cycles: dev_addr_o keeps the reset value.
    new_addr = 0x2A
    await bench.write(dev_addr_reg(0), new_addr)
    _, value = await bench.read(dev_addr_reg(0))
    assert value == new_addr, f"DEVICE_ADDR reads 0x{value:02X} after writing 0x{new_addr:02X}"
    await bench.cycles(40)
    assert int(dut.dev_addr_o.value) & 0x7F == 0x53, "dev_addr_o[0] changed before the apply"
    await apply_and_check(0b1, "new address for sensor 0")
    assert int(dut.dev_addr_o.value) & 0x7F == new_addr, "dev_addr_o[0] after the apply"
    # 2: nothing written: no restart, addresses kept.
    await apply_and_check(0, "empty apply")
    # 3: the same value again is a write.
    await bench.write(dev_addr_reg(0), new_addr)
    await apply_and_check(0b1, "same address rewritten")
    # 4: bits above [6:0] are dropped; the last slot changes.
    await bench.write(dev_addr_reg(n - 1), 0xFFFF_FF80 | 0x11)
    _, value = await bench.read(dev_addr_reg(n - 1))
    assert value == 0x11, f"DEVICE_ADDR keeps only [6:0], read 0x{value:08X}"
    await apply_and_check(1 << (n - 1), "last slot, upper bits set")
    # 5: two writes to one slot before the apply: the last counts, one restart.
    if n > 1:
        await bench.write(dev_addr_reg(1), 0x33)
        await bench.write(dev_addr_reg(1), 0x34)
        await apply_and_check(0b10, "two writes to slot 1")
    # 6: a DEVICE_ADDR write and a table write of another sensor in one apply.
    if n > 2:
        await bench.write(dev_addr_reg(2), 0x40)
        await bench.write(sensor_reg_addr(0, 0x04), csr_model.entry_word(1, 0x2D, 0x08))
        await apply_and_check(0b101, "address of 2, table of 0")
    # 7: every slot a random address, applied in random groups.
    for _ in range(4):
        mask = rng.randrange(1, 1 << n)
        for sensor in range(n):
            if mask >> sensor & 1:
                await bench.write(dev_addr_reg(sensor), rng.randrange(128))
        await bench.cycles(rng.randrange(10))
        await apply_and_check(mask, f"random group {mask:0{n}b}")
    # 8: the address of a sensor that the same apply disables: restart allowed, not required.
    await bench.write(dev_addr_reg(0), 0x53)
    await bench.write(csr_model.REG_ENABLE, model.cfg.sensor_mask & ~1)
    await bench.write_apply()
    await bench.ack_apply()
    await bench.cycles(4)
    await bench.write(csr_model.REG_ENABLE, model.cfg.sensor_mask)
    await apply_and_check(0b1, "sensor 0 enabled again")
    for sensor in range(n):
        await bench.read(dev_addr_reg(sensor))
    await bench.finish(min_reads=n + 2, min_writes=10)


@cocotb.test(timeout_time=us(40_000), timeout_unit="us")
async def device_addr_write_meets_apply_ack(dut):
    """A DEVICE_ADDR write landing around the apply_ack cycle is not lost (section 6, "DEVICE_ADDR
    written"): it reaches dev_addr_o at the apply that first shows it, at the latest the next
    one, and that apply restarts the sensor; a write in the ack cycle itself stays marked for
    the next apply."""
    bench = make_bench(dut, "i2c_csr_addr_at_ack")
    await bench.start()
    model = bench.model
    n = bench.n
    for index, lead in enumerate(range(-3, 9)):
        sensor = index % n
        addr = dev_addr_reg(sensor)
        old_value = model.dev_addr_active[sensor]
        new_value = (old_value + 1 + index) & 0x7F
        await bench.write_apply()
        await bench.wait_apply_req()
        bench.free_apply = True
        await RisingEdge(dut.clk_i)
        base = 12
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

        def addr_at(cycle):
            value = [v for c, v in bench.dev_addr_log if c <= cycle][-1]
            return value >> (7 * sensor) & 0x7F

        changes = [cycle for cycle, _ in bench.dev_addr_log if cycle > first - 3]
        assert all(cycle in (first, second) for cycle in changes), (
            f"lead {lead}: dev_addr_o changed at {changes}, applies took effect at {first} and {second}")
        assert addr_at(first - 1) == old_value, f"lead {lead}: the shadow reached dev_addr_o before the apply"
        at_first = addr_at(first)
        assert at_first in (old_value, new_value), f"lead {lead}: address 0x{at_first:02X} after the first apply"
        assert addr_at(second) == new_value, f"lead {lead}: the write never reached dev_addr_o"
        shows = first if at_first == new_value else second
        pulses = [cycle for cycle, value in bench.restart_log if cycle >= first - 2 and value >> sensor & 1]
        others = [(cycle, value) for cycle, value in bench.restart_log
                  if cycle >= first - 2 and value & ~(1 << sensor)]
        assert shows in pulses, (
            f"lead {lead}: dev_addr_o shows the write from the apply at {shows}, restart_o[{sensor}] pulsed at"
            f" {pulses}")
        assert set(pulses) <= {first, second}, f"lead {lead}: restart pulses at {pulses}"
        assert not others, f"lead {lead}: other sensors restarted {others}"
        # Both applies done: the model's active copy is the shadow again.
        model.apply()
        bench.free_apply = False
        await bench.cycles(2)
    await bench.finish(min_reads=0, min_writes=30)


@cocotb.test(timeout_time=us(60_000), timeout_unit="us")
async def nack_and_bus_events(dut):
    """NACK events count per sensor and set STATUS.NACK and IRQ NACK; bus-clear pulses count
    and set IRQ BUS_CLEAR; bus-stuck pulses count and set BUS_STATUS.BUS_STUCK and IRQ
    BUS_STUCK; each IRQ bit drives irq_o only with its enable; W1C clears each sticky bit alone;
    BUS_STATUS shows the live levels."""
    bench = make_bench(dut, "i2c_csr_nack_bus")
    await bench.start()
    n = bench.n
    rng = bench.rng
    # NACK events, a different count per sensor, some held for several cycles (each cycle one).
    for sensor in range(n):
        for _ in range(sensor + 1):
            await bench.pulse(events={sensor: dict(nack=1)}, cycles=rng.randrange(1, 4))
            await bench.cycles(rng.randrange(3))
    await read_bus_registers(bench)
    assert all(bench.model.nack_count[s] > 0 for s in range(n))
    # Bus clears and bus-stuck responses.
    for _ in range(5):
        await bench.pulse(bus_clear=True)
        await bench.cycles(rng.randrange(4))
    for _ in range(3):
        await bench.pulse(bus_stuck=True, cycles=rng.randrange(1, 3))
        await bench.cycles(rng.randrange(4))
    await bench.pulse(bus_clear=True, bus_stuck=True, events={s: dict(nack=1) for s in range(n)})
    await read_bus_registers(bench)
    assert bench.model.bus_clear_count >= 6 and bench.model.bus_stuck_count >= 4
    # Live levels in BUS_STATUS [8] SCL and [9] SDA.
    for scl, sda in ((0, 1), (1, 0), (0, 0), (1, 1)):
        await bench.set_levels(scl, sda)
        await bench.cycles(4)
        _, value = await bench.read(i2c_csr_model.REG_BUS_STATUS)
        assert (value >> 8 & 1, value >> 9 & 1) == (scl, sda), f"BUS_STATUS 0x{value:03X} with SCL {scl} SDA {sda}"
    # W1C: each sticky bit on its own.
    for bit in STICKY_STATUS_BITS:
        await bench.write(status_reg(0), 1 << bit)
        await bench.read(status_reg(0))
    await bench.write(i2c_csr_model.REG_BUS_STATUS, 0x300)  # the RO level bits: no effect
    await bench.read(i2c_csr_model.REG_BUS_STATUS)
    await bench.write(i2c_csr_model.REG_BUS_STATUS, 1)
    await bench.read(i2c_csr_model.REG_BUS_STATUS)
    # IRQ_ENABLE selects; each new IRQ source alone on irq_o.
    await bench.write(csr_model.REG_IRQ_STATUS, WORD_MASK)
    await bench.write(csr_model.REG_IRQ_ENABLE, 0)
    sources = {
        i2c_csr_model.IRQ_NACK: dict(events={n - 1: dict(nack=1)}),
        i2c_csr_model.IRQ_BUS_CLEAR: dict(bus_clear=True),
        i2c_csr_model.IRQ_BUS_STUCK: dict(bus_stuck=True),
    }
    for bit, stimulus in sources.items():
        await bench.write(csr_model.REG_IRQ_ENABLE, i2c_csr_model.IRQ_MASK_I2C & ~(1 << bit))
        await bench.pulse(**stimulus)
        await bench.cycles(3)
        assert dut.irq_o.value == 0, f"IRQ bit {bit} set but not enabled: irq_o high"
        _, status = await bench.read(csr_model.REG_IRQ_STATUS)
        assert status == 1 << bit, f"IRQ_STATUS 0x{status:03X} after the bit-{bit} source alone"
        await bench.write(csr_model.REG_IRQ_ENABLE, 1 << bit)
        await bench.cycles(3)
        assert dut.irq_o.value == 1, f"IRQ bit {bit} set and enabled: irq_o low"
        await bench.write(csr_model.REG_IRQ_STATUS, 1 << bit)
        await bench.cycles(3)
        assert dut.irq_o.value == 0, f"IRQ bit {bit} cleared: irq_o still high"
    # Events held across clearing writes set the bits again.
    hold = cocotb.start_soon(bench.pulse(events={0: dict(nack=1)}, bus_clear=True, bus_stuck=True, cycles=30))
    await bench.cycles(3)
    await bench.write(status_reg(0), WORD_MASK)
    await bench.write(i2c_csr_model.REG_BUS_STATUS, WORD_MASK)
    await bench.write(csr_model.REG_IRQ_STATUS, WORD_MASK)
    await hold
    await read_bus_registers(bench)
    assert bench.model.sticky[0] >> i2c_csr_model.STATUS_NACK & 1 and bench.model.bus_stuck_sticky
    # Reset clears counters and sticky bits.
    await bench.reset()
    await read_bus_registers(bench)
    await bench.finish(min_reads=30 + 4 * bench.n, min_writes=12)


@cocotb.test(timeout_time=us(40_000), timeout_unit="us")
async def event_wins_over_clear(dut):
    """A NACK, bus-clear or bus-stuck event in the cycles around its W1C write: the bit ends set
    exactly when the event came at or after the edge the write took effect (bounded by the
    monitor: both outcomes are checked against the model with the write at its B handshake, so
    the sweep records where the design put the edge and asserts one edge for all offsets)."""
    bench = make_bench(dut, "i2c_csr_event_wins")
    await bench.start()
    model = bench.model
    bench.check_irq = False
    results = []
    kinds = {
        "status_nack": (status_reg(0), 1 << i2c_csr_model.STATUS_NACK, dict(events={0: dict(nack=1)})),
        "bus_stuck": (i2c_csr_model.REG_BUS_STATUS, 1, dict(bus_stuck=True)),
        "irq_bus_clear": (csr_model.REG_IRQ_STATUS, 1 << i2c_csr_model.IRQ_BUS_CLEAR, dict(bus_clear=True)),
        # An SPI sticky bit for comparison: test_csr.py's event_wins_over_clear pins its edge.
        "irq_drop": (csr_model.REG_IRQ_STATUS, 1 << csr_model.IRQ_DROP, dict(drop=0)),
    }
    for kind, (addr, bit_value, event) in kinds.items():
        outcomes = []
        for offset in range(0, 9):
            await bench.pulse(**event)
            await bench.quiet(2)
            first_event = len(bench.event_log)
            await RisingEdge(dut.clk_i)
            mark = len(bench.writes)
            write_task = cocotb.start_soon(bench.write(addr, bit_value, 0xF, 1, 1, 0))

            async def later(offset=offset, event=event):
                await ClockCycles(dut.clk_i, offset)
                await bench.pulse(**event)

            event_task = cocotb.start_soon(later())
            await write_task
            await event_task
            await bench.quiet(4)
            record = bench.writes[mark]
            handshake = max(record["aw_cycle"], record["w_cycle"])
            event_edge = bench.event_log[first_event][0]
            # Put the model in the state read back; the consistency over offsets is asserted below.
            def with_bit(target, value, kind=kind, bit_value=bit_value):
                if kind == "status_nack":
                    target.sticky[0] = (target.sticky[0] & ~bit_value) | (bit_value if value else 0)
                elif kind == "bus_stuck":
                    target.bus_stuck_sticky = int(value)
                else:
                    target.irq_status = (target.irq_status & ~bit_value) | (bit_value if value else 0)

            got = await bench.read_either(addr, with_bit)
            is_set = bool(got & bit_value)
            outcomes.append((event_edge - handshake, is_set))
        # One threshold: every event before it cleared, every one at or after it set.
        distances = sorted(outcomes)
        first_set = [d for d, is_set in distances if is_set]
        assert first_set, f"{kind}: the event never won over the clear: {distances}"
        threshold = first_set[0]
        wrong = [(d, is_set) for d, is_set in distances if is_set != (d >= threshold)]
        assert not wrong, f"{kind}: no single edge separates lost and winning events: {distances}"
        assert any(not is_set for _, is_set in distances), f"{kind}: the clear never won: {distances}"
        results.append((kind, threshold))
    # The I2C sticky bits take their clear at the same edge as the SPI block's DROP bit.
    assert len({threshold for _, threshold in results}) == 1, f"clear edges differ: {results}"
    bench.check_irq = True
    await bench.write(csr_model.REG_IRQ_STATUS, WORD_MASK)
    await bench.finish(min_reads=36, min_writes=36)


@cocotb.test(timeout_time=us(20_000), timeout_unit="us")
async def reset_clears_i2c_state(dut):
    """Reset with addresses applied, counters and sticky bits set: all back to section 6's
    reset values; a reset with a DEVICE_ADDR write in flight leaves the reset address."""
    bench = make_bench(dut, "i2c_csr_reset")
    await bench.start()
    n = bench.n
    for round_index in range(3):
        for sensor in range(n):
            await bench.write(dev_addr_reg(sensor), 0x10 + sensor + round_index)
        await bench.write_apply()
        await bench.ack_apply()
        await bench.pulse(events={s: dict(nack=1) for s in range(n)}, bus_clear=True, bus_stuck=True, cycles=3)
        await read_bus_registers(bench)
        # A DEVICE_ADDR write cut by the reset (AW and W sent, no B taken).
        task = cocotb.start_soon(bench.write(dev_addr_reg(0), 0x7E, b_delay=40))
        await bench.cycles(4 + round_index)
        await Timer(3 + bench.rng.randrange(14), unit="ns")
        dut.rst_ni.value = 0
        task.cancel()
        bench.idle_inputs()
        bench.write_lock = Lock()
        bench.read_lock = Lock()
        await bench.cycles(3)
        await Timer(11, unit="ns")
        dut.rst_ni.value = 1
        await bench.cycles(4)
        await read_bus_registers(bench)
        for sensor in range(n):
            resp, value = await bench.read(dev_addr_reg(sensor))
            assert value == (0x53 if sensor % 2 == 0 else 0x1D), f"slot {sensor} address after reset 0x{value:02X}"
    await bench.finish(min_reads=3 * n, min_writes=3 * n)


@cocotb.test(timeout_time=us(100_000), timeout_unit="us")
async def random_register_sequence(dut):
    """A long random sequence of accesses, handshake timings, NACK and bus events, level
    changes and applies on a fixed seed, every cycle checked against the model."""
    bench = make_bench(dut, "i2c_csr_random_sequence")
    await bench.start()
    rng = bench.rng
    model = bench.model
    n = bench.n
    regs = [reg.offset for reg in mapped(bench)]
    holes = model.holes()
    i2c_regs = [i2c_csr_model.REG_BUS_STATUS, i2c_csr_model.REG_BUS_CLEAR_COUNT,
                i2c_csr_model.REG_BUS_STUCK_COUNT] + [dev_addr_reg(s) for s in range(n)] + [
                    nack_count_reg(s) for s in range(n)] + [status_reg(s) for s in range(n)]

    def random_addr():
        pick = rng.random()
        if pick < 0.35:
            base = rng.choice(i2c_regs)
        elif pick < 0.80:
            base = rng.choice(regs)
        elif pick < 0.88 and model.out_of_range_sensor_addrs():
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

    for _ in range(700):
        kind = rng.choices(["write", "read", "event", "levels", "status", "apply"], [30, 30, 15, 4, 4, 8])[0]
        if kind == "write":
            addr = random_addr()
            await bench.write(addr, random_data(addr), rng.choice([0xF] * 6 + list(range(16))),
                              rng.randrange(3), rng.randrange(3), rng.randrange(3), prot=rng.randrange(8))
        elif kind == "read":
            await bench.read(random_addr(), rng.randrange(3), rng.randrange(3), prot=rng.randrange(8))
        elif kind == "event":
            await bench.quiet(REINIT_SLACK + 1)
            events = {s: {k: int(rng.random() < 0.2) for k in EVENT_NAMES_I2C} for s in range(n)}
            await bench.pulse(events=events, suspect=rng.choice([None, rng.randrange(n)]),
                              drop=rng.choice([None, rng.randrange(n)]), cycles=rng.randrange(1, 3),
                              bus_clear=rng.random() < 0.3, bus_stuck=rng.random() < 0.3)
            await bench.cycles(1)
        elif kind == "levels":
            await bench.quiet(1)
            await bench.set_levels(rng.randrange(2), rng.randrange(2))
            await bench.cycles(3)
        elif kind == "status":
            await bench.quiet(1)
            await bench.set_status(rng.randrange(n), state=rng.randrange(5), attempts=rng.randrange(8),
                                   fmt=rng.randrange(256))
            await bench.cycles(1)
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
    assert len(bench.bus_event_log) > 20, f"only {len(bench.bus_event_log)} bus events in the sequence"
    await bench.finish(min_reads=250, min_writes=200)


# ----------------------------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------------------------


def build_parameters(cfg: I2cCsrConfig) -> dict:
    return {
        "NUM_SENSORS": cfg.num_sensors,
        "SCL_LOW_CYCLES": cfg.scl_low_cycles,
        "SCL_HIGH_CYCLES": cfg.scl_high_cycles,
        "GLITCH_CYCLES": cfg.glitch_cycles,
        "WATCHDOG_CYCLES": cfg.watchdog_cycles,
        "FIFO_DEPTH": cfg.fifo_depth,
        "STRETCH_LIMIT": cfg.stretch_limit,
    }


def run_config(name: str, seed_name: str, testcase=None, address_space_limit: int | None = None):
    import simrun

    simrun.run(
        toplevel="tb_i2c_csr",
        test_module="test_i2c_csr",
        build_name=f"i2c_csr_{name}",
        seed_name=seed_name,
        sources=SOURCES,
        tests_dir=TESTS_DIR,
        extra_sources=[WRAPPER],
        parameters=None if name == "default" else build_parameters(CONFIGS[name]),
        plusargs=[f"+i2c_csr_config={name}"],
        testcase=testcase,
        address_space_limit=address_space_limit,
    )


def test_i2c_csr_default():
    """Every cocotb test of this file on the default configuration (two sensors)."""
    run_config("default", "i2c_csr_default_config")


def test_i2c_csr_n8():
    """Eight sensors, other timing figures (CONFIG and I2C_TIMING show their low 8 bits)."""
    run_config("n8", "i2c_csr_eight_sensors", [
        "reset_values_and_access_types", "slverr_whole_space", "device_addr_shadow_and_apply",
        "device_addr_write_meets_apply_ack", "nack_and_bus_events", "random_register_sequence"])


def test_i2c_csr_limits():
    """The ends of section 3's ranges: CONFIG, WATCHDOG, I2C_TIMING and STRETCH_LIMIT."""
    run_config("limits", "i2c_csr_range_limits", ["reset_values_and_access_types", "slverr_whole_space"])


def test_i2c_csr_glitch_255():
    """GLITCH_CYCLES 255, the top of section 3's range: CONFIG [31:24] shows 0xFF."""
    run_config("wide_glitch", "i2c_csr_glitch_255", ["reset_values_and_access_types"])


GLITCH_RANGE_MESSAGE = "CFG.glitch_cycles must be 1..255"


@pytest.mark.parametrize("linter", ["verilator", "slang"])
def test_i2c_top_glitch_256_refused(linter):
    """GLITCH_CYCLES 256, beyond section 3's range, stops elaboration of the I2C top with the
    range message; 255 lints clean, so the refusal is the range check's."""
    tool = shutil.which(linter)
    assert tool, f"{linter} not found on PATH: the range check cannot run"
    wrapper = REPO_ROOT / "tests" / "accel_i2c" / "wrappers" / "tb_accel_i2c_cfg.sv"
    file_list = REPO_ROOT / "rtl" / "accel_i2c" / "accel_i2c.f"
    for glitch, refused in ((256, True), (255, False)):
        if linter == "verilator":
            command = [tool, "--lint-only", "-Wall", "--top-module", "tb_accel_i2c_cfg"]
        else:
            command = [tool, "-Werror", "--top", "tb_accel_i2c_cfg"]
        command += ["-F", str(file_list), str(wrapper), f"-GGLITCH_CYCLES={glitch}"]
        result = subprocess.run(command, capture_output=True, text=True, timeout=300, check=False)
        output = result.stdout + result.stderr
        if refused:
            assert result.returncode != 0, f"{linter} accepted GLITCH_CYCLES {glitch}:\n{output}"
            assert GLITCH_RANGE_MESSAGE in output, f"{linter} refused without the range message:\n{output}"
        else:
            assert result.returncode == 0, f"{linter} refused GLITCH_CYCLES {glitch}:\n{output}"


# Address-space cap for the one-sensor build: Verilator 5.052 has failed on one-slot I2C builds
# with --x-assign unique and --public-flat-rw, taking all the memory it could get.
BUILD_MEMORY_LIMIT = 6 << 30


def test_i2c_csr_one_sensor():
    """One sensor (section 3's lower end): the map, the holes of slots 1 .. 7 and DEVICE_ADDR."""
    run_config("one", "i2c_csr_one_sensor", [
        "reset_values_and_access_types", "slverr_whole_space", "device_addr_shadow_and_apply",
        "nack_and_bus_events"], address_space_limit=BUILD_MEMORY_LIMIT)
