"""Register model of ivory_csr in I2C mode, written from the specification, section 6 (and
sections 3, 5, 7 and 8 for the values it shows).

The SPI register model (tests/accel_seq/csr_model.py) extended, not changed: the I2C ID,
CONFIG word, POLL_PERIOD, INIT_ENTRY and ENABLE resets, the global bus registers (BUS_STATUS,
BUS_CLEAR_COUNT, BUS_STUCK_COUNT, I2C_TIMING, STRETCH_LIMIT), IRQ bits 6 .. 8, and per sensor
STATUS.NACK, DEVICE_ADDR (shadow and active, restart at the apply after a write) and
NACK_COUNT. Every offset mapped in neither map answers SLVERR.
"""

from __future__ import annotations

import copy
import dataclasses
from dataclasses import dataclass

import csr_model
import pkg_structs
from csr_model import (
    RESP_OKAY,
    RESP_SLVERR,
    RESTART_EITHER,
    RESTART_NO,
    RESTART_YES,
    RO,
    RWS,
    STATUS_ACCESS,
    WORD_MASK,
    CsrConfig,
    CsrModel,
    RegDef,
    SensorConfig,
    entry_word,
    sensor_reg_addr,
    strobe_mask,
)

ID_VALUE_I2C = 0x4143_4932  # "ACI2"
POLL_PERIOD_DEFAULT_I2C = 62_500  # 800 Hz at 50 MHz
# Stuck-INT window the I2C top gives the reused units as sclk_div (section 11); not shown in
# CONFIG, whose [23:16] reads zero in I2C mode.
STUCK_WINDOW_CYCLES = 50

# Section 7: DATA_FORMAT 0x0F, POWER_CTL 0x08, BW_RATE 0x0D, INT_ENABLE 0x80, mask 0xFF.
DEFAULT_ENTRIES_I2C = ((0x31, 0x0F), (0x2D, 0x08), (0x2C, 0x0D), (0x2E, 0x80))
DEFAULT_TABLE_I2C = tuple(
    [entry_word(1, addr, data, 0xFF) for addr, data in DEFAULT_ENTRIES_I2C]
    + [0] * (csr_model.INIT_ENTRIES - len(DEFAULT_ENTRIES_I2C))
)
FORMAT_AFTER_INIT = 0x0F

# Section 6: only slots 0 and 1 start enabled (the others reset to their addresses).
ENABLE_RESET_SLOTS = 0x03

# ADXL345 data sheet, I2C section: ALT ADDRESS low 0x53, high 0x1D.
ADDR_ALT_LOW = 0x53
ADDR_ALT_HIGH = 0x1D
DEV_ADDR_MASK = 0x7F

# Added global registers.
REG_BUS_STATUS = 0x030
REG_BUS_CLEAR_COUNT = 0x034
REG_BUS_STUCK_COUNT = 0x038
REG_I2C_TIMING = 0x03C
REG_STRETCH_LIMIT = 0x048

# Added per-sensor registers.
SENS_DEVICE_ADDR = 0x38
SENS_NACK_COUNT = 0x3C

# BUS_STATUS fields.
BUS_STATUS_STUCK = 0
BUS_STATUS_SCL = 8
BUS_STATUS_SDA = 9
BUS_STATUS_MASK = 1 << BUS_STATUS_STUCK | 1 << BUS_STATUS_SCL | 1 << BUS_STATUS_SDA
BUS_STATUS_ACCESS = "RO/W1C(bus)"

# IRQ bits added to the SPI block's six.
IRQ_NACK = 6
IRQ_BUS_CLEAR = 7
IRQ_BUS_STUCK = 8
IRQ_MASK_I2C = (1 << 9) - 1

# SENSOR_STATUS: the SPI fields plus [11] NACK (sticky, W1C).
STATUS_NACK = 11
STATUS_MASK_I2C = 0x7F7 | 1 << STATUS_NACK
STATUS_STICKY_MASK_I2C = csr_model.STATUS_STICKY_MASK | 1 << STATUS_NACK

# Counters "wrap" without a stated width: the full 32-bit register, as the SPI model takes it.
COUNTER_MASK = csr_model.COUNTER_MASK

# Struct layouts of the I2C package (ivory_accel_i2c_pkg), most significant field first, as
# pkg_structs lists the SPI ones: the sensor configuration with its device address and the
# sensor event with NACK. Registered under their own names; the SPI layouts stay as they are.
I2C_LAYOUTS = {
    "i2c_sensor_cfg_t": [
        ("dev_addr", 7),
        ("enable", 1),
        ("force_poll", 1),
        ("poll_period", pkg_structs.POLL_PERIOD_W),
        ("init_table", "init_entry_t", pkg_structs.INIT_ENTRIES),
    ],
    "i2c_sensor_event_t": [
        ("nack", 1),
        ("sample", 1),
        ("stale", 1),
        ("stuck", 1),
        ("failed", 1),
        ("init_done", 1),
    ],
}
for _name, _layout in I2C_LAYOUTS.items():
    pkg_structs.LAYOUTS.setdefault(_name, _layout)


def default_dev_addr(sensor: int) -> int:
    """Section 6: 0x53 for even slots, 0x1D for odd ones."""
    return ADDR_ALT_LOW if sensor % 2 == 0 else ADDR_ALT_HIGH


@dataclass(frozen=True)
class I2cCsrConfig:
    """The fields of i2c_cfg_t that the register block shows (section 3)."""

    num_sensors: int = 2
    scl_low_cycles: int = 80
    scl_high_cycles: int = 45
    glitch_cycles: int = 8
    watchdog_cycles: int = 125_000
    fifo_depth: int = 16
    stretch_limit: int = 50_000

    def __post_init__(self):
        # Section 3's legal ranges.
        if not 1 <= self.num_sensors <= 8:
            raise ValueError(f"num_sensors {self.num_sensors} outside 1..8")
        if not 80 <= self.scl_low_cycles <= 115:
            raise ValueError(f"scl_low_cycles {self.scl_low_cycles} outside 80..115")
        if self.scl_high_cycles < 45:
            raise ValueError(f"scl_high_cycles {self.scl_high_cycles} under 45")
        if self.scl_low_cycles + self.scl_high_cycles < 125:
            raise ValueError("scl_low_cycles + scl_high_cycles under 125 (400 kHz)")
        if not 1 <= self.glitch_cycles <= WORD_MASK:
            raise ValueError(f"glitch_cycles {self.glitch_cycles} under 1")
        if not 1 <= self.watchdog_cycles <= WORD_MASK:
            raise ValueError(f"watchdog_cycles {self.watchdog_cycles} outside 1..2^32-1")
        if not 2 <= self.fifo_depth <= 32:
            raise ValueError(f"fifo_depth {self.fifo_depth} outside 2..32")
        if not 16 <= self.stretch_limit <= WORD_MASK:
            raise ValueError(f"stretch_limit {self.stretch_limit} under 16")

    @property
    def sensor_mask(self) -> int:
        return (1 << self.num_sensors) - 1

    @property
    def enable_reset(self) -> int:
        """ENABLE after reset (section 6): slots 0 and 1 only, 0x03 (0x01 with one slot)."""
        return self.sensor_mask & ENABLE_RESET_SLOTS

    def spi_config(self) -> CsrConfig:
        """The SPI configuration the reused units take (section 11): the shared fields copied,
        sclk_div the stuck window. Used here only to lay out the SPI part of the map; the
        glitch count is clipped into the SPI range because CONFIG is rebuilt for I2C anyway."""
        return CsrConfig(
            num_sensors=self.num_sensors,
            sclk_div=STUCK_WINDOW_CYCLES,
            glitch_cycles=min(self.glitch_cycles, 255),
            watchdog_cycles=self.watchdog_cycles,
            fifo_depth=self.fifo_depth,
        )

    @property
    def config_word(self) -> int:
        """CONFIG: [3:0] NUM_SENSORS, [15:8] FIFO_DEPTH, [23:16] zero, [31:24] GLITCH_CYCLES
        (low 8 bits)."""
        return self.num_sensors | self.fifo_depth << 8 | (self.glitch_cycles & 0xFF) << 24

    @property
    def timing_word(self) -> int:
        """I2C_TIMING: [7:0] SCL_LOW_CYCLES, [15:8] SCL_HIGH_CYCLES (low 8 bits of each)."""
        return (self.scl_low_cycles & 0xFF) | (self.scl_high_cycles & 0xFF) << 8


def register_map_i2c(cfg: I2cCsrConfig) -> dict[int, RegDef]:
    """Every mapped register of the I2C map by word-aligned byte offset."""
    regs = dict(csr_model.register_map(cfg.spi_config()))

    def change(offset, **fields):
        regs[offset] = dataclasses.replace(regs[offset], **fields)

    change(csr_model.REG_ID, reset=ID_VALUE_I2C)
    change(csr_model.REG_CONFIG, reset=cfg.config_word)
    change(csr_model.REG_WATCHDOG, reset=cfg.watchdog_cycles & WORD_MASK)
    change(csr_model.REG_ENABLE, reset=cfg.enable_reset)
    change(csr_model.REG_IRQ_STATUS, mask=IRQ_MASK_I2C)
    change(csr_model.REG_IRQ_ENABLE, mask=IRQ_MASK_I2C)
    added = [
        RegDef("BUS_STATUS", REG_BUS_STATUS, BUS_STATUS_ACCESS, BUS_STATUS_MASK, None),
        RegDef("BUS_CLEAR_COUNT", REG_BUS_CLEAR_COUNT, RO, WORD_MASK, 0),
        RegDef("BUS_STUCK_COUNT", REG_BUS_STUCK_COUNT, RO, WORD_MASK, 0),
        RegDef("I2C_TIMING", REG_I2C_TIMING, RO, 0xFFFF, cfg.timing_word),
        RegDef("STRETCH_LIMIT", REG_STRETCH_LIMIT, RO, WORD_MASK, cfg.stretch_limit & WORD_MASK),
    ]
    for sensor in range(cfg.num_sensors):
        for entry in range(csr_model.INIT_ENTRIES):
            change(sensor_reg_addr(sensor, csr_model.SENS_INIT_ENTRY0 + 4 * entry), reset=DEFAULT_TABLE_I2C[entry])
        change(sensor_reg_addr(sensor, csr_model.SENS_POLL_PERIOD), reset=POLL_PERIOD_DEFAULT_I2C)
        change(sensor_reg_addr(sensor, csr_model.SENS_STATUS), mask=STATUS_MASK_I2C)
        added += [
            RegDef(f"S{sensor}.DEVICE_ADDR", sensor_reg_addr(sensor, SENS_DEVICE_ADDR), RWS, DEV_ADDR_MASK,
                   default_dev_addr(sensor), sensor),
            RegDef(f"S{sensor}.NACK_COUNT", sensor_reg_addr(sensor, SENS_NACK_COUNT), RO, WORD_MASK, 0, sensor),
        ]
    for reg in added:
        assert reg.offset not in regs, f"{reg.name} overlaps {regs[reg.offset].name}"
        regs[reg.offset] = reg
    return regs


SENSOR_OFFSETS_I2C = [csr_model.SENS_INIT_ENTRY0 + 4 * e for e in range(csr_model.INIT_ENTRIES)] + [
    csr_model.SENS_POLL_PERIOD, csr_model.SENS_STATUS, csr_model.SENS_FORMAT, csr_model.SENS_SAMPLES,
    csr_model.SENS_DROPS, csr_model.SENS_WATCHDOG_EVENTS, SENS_DEVICE_ADDR, SENS_NACK_COUNT,
]


class I2cCsrModel(CsrModel):
    """Software-visible state of the register block in I2C mode.

    Everything the SPI model does it does the same way; the additions are kept in their own
    attributes: dev_addr_shadow / dev_addr_active, nack_count, bus_stuck_sticky, the two bus
    counters and the live bus levels.
    """

    def __init__(self, cfg: I2cCsrConfig = I2cCsrConfig()):
        self.cfg = cfg
        self.regs = register_map_i2c(cfg)
        self.reset()

    def reset(self):
        super().reset()
        n = self.cfg.num_sensors
        self.shadow = [SensorConfig(table=list(DEFAULT_TABLE_I2C), poll_period=POLL_PERIOD_DEFAULT_I2C)
                       for _ in range(n)]
        self.active = copy.deepcopy(self.shadow)
        self.enable_shadow = self.cfg.enable_reset
        self.enable_active = self.cfg.enable_reset
        self.dev_addr_shadow = [default_dev_addr(s) for s in range(n)]
        self.dev_addr_active = list(self.dev_addr_shadow)
        self.nack_count = [0] * n
        self.bus_clear_count = 0
        self.bus_stuck_count = 0
        self.bus_stuck_sticky = 0
        self.scl_level = 1
        self.sda_level = 1
        self._active_value = None

    def out_of_range_sensor_addrs(self) -> list[int]:
        return [
            sensor_reg_addr(sensor, offset)
            for sensor in range(self.cfg.num_sensors, csr_model.MAX_SENSORS)
            for offset in SENSOR_OFFSETS_I2C
        ]

    # ------------------------------------------------------------------------------------------
    # Register access
    # ------------------------------------------------------------------------------------------

    def _value(self, reg: RegDef) -> int:
        if reg.offset == REG_BUS_STATUS:
            return (self.bus_stuck_sticky << BUS_STATUS_STUCK | (self.scl_level & 1) << BUS_STATUS_SCL
                    | (self.sda_level & 1) << BUS_STATUS_SDA)
        if reg.offset == REG_BUS_CLEAR_COUNT:
            return self.bus_clear_count
        if reg.offset == REG_BUS_STUCK_COUNT:
            return self.bus_stuck_count
        name = reg.name.split(".")[-1]
        if name == "DEVICE_ADDR":
            return self.dev_addr_shadow[reg.sensor]
        if name == "NACK_COUNT":
            return self.nack_count[reg.sensor]
        return super()._value(reg)

    def write(self, addr: int, data: int, strb: int = 0xF) -> int:
        reg = self.decode(addr)
        if reg is None:
            return RESP_SLVERR
        written = data & strobe_mask(strb)
        if reg.offset == REG_BUS_STATUS:
            if written >> BUS_STATUS_STUCK & 1:
                self.bus_stuck_sticky = 0
            return RESP_OKAY
        if reg.offset == csr_model.REG_IRQ_STATUS:
            self.irq_status &= ~written & IRQ_MASK_I2C
            return RESP_OKAY
        if reg.access == STATUS_ACCESS:
            self.sticky[reg.sensor] &= ~written & STATUS_STICKY_MASK_I2C
            return RESP_OKAY
        if reg.name.endswith("DEVICE_ADDR"):
            lanes = strobe_mask(strb)
            sensor = reg.sensor
            self.dev_addr_shadow[sensor] = ((self.dev_addr_shadow[sensor] & ~lanes) | written) & DEV_ADDR_MASK
            # Section 6, "DEVICE_ADDR written": a write with at least one WSTRB bit set counts,
            # also one that leaves the value or strobes only bytes 1 .. 3 (the INIT_ENTRY rule,
            # under which a write without any strobe may count or not).
            mark = RESTART_YES if strb & 0xF else RESTART_EITHER
            if self.table_written[sensor] is not RESTART_YES:
                self.table_written[sensor] = mark
            return RESP_OKAY
        return super().write(addr, data, strb)

    # ------------------------------------------------------------------------------------------
    # Apply
    # ------------------------------------------------------------------------------------------

    def apply(self) -> list:
        """As the SPI model's; DEVICE_ADDR is one more shadow, and a sensor whose DEVICE_ADDR
        was written since the last apply restarts as one whose table was written (the write
        marks the same per-sensor flag)."""
        restarts = super().apply()
        self.dev_addr_active = list(self.dev_addr_shadow)
        return restarts

    def active_cfg(self, sensor: int) -> dict:
        fields = super().active_cfg(sensor)
        fields["dev_addr"] = self.dev_addr_active[sensor]
        return fields

    def active_value(self) -> int:
        """The whole sensor_cfg_o vector in i2c_sensor_cfg_t (sensor 0 least significant)."""
        if self._active_value is None:
            self._active_value = pkg_structs.pack_array(
                "i2c_sensor_cfg_t", [self.active_cfg(s) for s in range(self.cfg.num_sensors)]
            )
        return self._active_value

    def active_value_spi(self) -> int:
        """sensor_cfg_o in the SPI block's sensor_cfg_t (for a port without dev_addr)."""
        fields = []
        for sensor in range(self.cfg.num_sensors):
            entry = self.active_cfg(sensor)
            entry.pop("dev_addr")
            fields.append(entry)
        return pkg_structs.pack_array("sensor_cfg_t", fields)

    def dev_addr_value(self) -> int:
        """dev_addr_o[N] packed, 7 bits per sensor, sensor 0 least significant."""
        value = 0
        for sensor, addr in enumerate(self.dev_addr_active):
            value |= (addr & DEV_ADDR_MASK) << (7 * sensor)
        return value

    # ------------------------------------------------------------------------------------------
    # Status inputs
    # ------------------------------------------------------------------------------------------

    def edge(self, events, suspect, drop, fifo_level, bus_clear: bool = False, bus_stuck: bool = False):
        """The SPI model's edge plus the sensors' NACK events and the engine's bus events."""
        super().edge(events, suspect, drop, fifo_level)
        for sensor, event in enumerate(events):
            if event.get("nack", 0):
                self.nack_count[sensor] = (self.nack_count[sensor] + 1) & COUNTER_MASK
                self.sticky[sensor] |= 1 << STATUS_NACK
                self.irq_status |= 1 << IRQ_NACK
        if bus_clear:
            self.bus_clear_count = (self.bus_clear_count + 1) & COUNTER_MASK
            self.irq_status |= 1 << IRQ_BUS_CLEAR
        if bus_stuck:
            self.bus_stuck_count = (self.bus_stuck_count + 1) & COUNTER_MASK
            self.bus_stuck_sticky = 1
            self.irq_status |= 1 << IRQ_BUS_STUCK

    def sample_bus_levels(self, scl: int, sda: int):
        """The synchronized SCL and SDA levels as the register block sees them this cycle."""
        self.scl_level = scl & 1
        self.sda_level = sda & 1


__all__ = [
    "RESP_OKAY", "RESP_SLVERR", "RESTART_EITHER", "RESTART_NO", "RESTART_YES", "I2cCsrConfig", "I2cCsrModel",
]
