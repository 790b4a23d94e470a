"""Register model of ivory_csr, written from the block specification, sections 9, 10 and 13.

The register map (offsets, access types, reset values, field widths), the shadow and active
configuration with the apply and restart rules, sticky status bits, counters and the interrupt.
"""

from __future__ import annotations

import copy
from dataclasses import dataclass

import pkg_structs

RESP_OKAY = 0
RESP_SLVERR = 2

WORD_MASK = 0xFFFF_FFFF
ADDR_SPACE = 1 << 12  # 12-bit byte address
WORD_COUNT = ADDR_SPACE // 4

ID_VALUE = 0x4143_5351  # "ACSQ"
VERSION_VALUE = 0x0001_0001  # major 1, minor 1

INIT_ENTRIES = pkg_structs.INIT_ENTRIES
POLL_PERIOD_DEFAULT = 15625
POLL_PERIOD_MASK = (1 << pkg_structs.POLL_PERIOD_W) - 1

# Global register offsets.
REG_ID = 0x000
REG_VERSION = 0x004
REG_CONFIG = 0x008
REG_WATCHDOG = 0x00C
REG_APPLY = 0x010
REG_REINIT = 0x014
REG_TIMEBASE = 0x018
REG_IRQ_STATUS = 0x020
REG_IRQ_ENABLE = 0x024
REG_FIFO_STATUS = 0x028
REG_DROP_COUNT = 0x02C
REG_ENABLE = 0x040
REG_MODE = 0x044

# Per-sensor block: SENSOR_BASE + SENSOR_STRIDE * s + offset.
SENSOR_BASE = 0x100
SENSOR_STRIDE = 0x40
MAX_SENSORS = 8
SENS_INIT_ENTRY0 = 0x00  # eight entries, 4 bytes apart
SENS_POLL_PERIOD = 0x20
SENS_STATUS = 0x24
SENS_FORMAT = 0x28
SENS_SAMPLES = 0x2C
SENS_DROPS = 0x30
SENS_WATCHDOG_EVENTS = 0x34

# IRQ_STATUS / IRQ_ENABLE bits.
IRQ_FAILED = 0
IRQ_STALE = 1
IRQ_STUCK = 2
IRQ_DROP = 3
IRQ_SUSPECT = 4
IRQ_APPLY_DONE = 5
IRQ_MASK = 0x3F

# SENSOR_STATUS fields.
STATUS_STATE_MASK = 0x7
STATUS_STALE = 4
STATUS_STUCK = 5
STATUS_FAILED = 6
STATUS_SUSPECT = 7
STATUS_STICKY_MASK = 0xF0
STATUS_ATTEMPTS_LSB = 8
STATUS_ATTEMPTS_MASK = 0x7

# INIT_ENTRY fields.
ENTRY_ENABLE = 31
ENTRY_ADDR_LSB = 16
ENTRY_MASK_LSB = 8
ENTRY_DATA_LSB = 0
ENTRY_FIELD_MASK = (1 << ENTRY_ENABLE) | (0x3F << ENTRY_ADDR_LSB) | (0xFF << ENTRY_MASK_LSB) | 0xFF

# Access types.
RO = "RO"
RW = "RW"  # plain read/write, takes effect at once
RWS = "RW(s)"  # shadow: read back what was written, takes effect at the next apply
W1S = "W1S"
WO = "WO"
W1C = "W1C"
STATUS_ACCESS = "RO/W1C"

# The counters "wrap" without a stated width: taken as the full 32-bit register.
COUNTER_MASK = WORD_MASK


@dataclass(frozen=True)
class CsrConfig:
    """The configuration struct's fields that the register block shows (section 3)."""

    num_sensors: int = 4
    sclk_div: int = 12
    glitch_cycles: int = 8
    watchdog_cycles: int = 31250
    fifo_depth: int = 16

    def __post_init__(self):
        # Section 3's legal ranges; CONFIG shows each of these fields whole.
        if not 1 <= self.num_sensors <= 8:
            raise ValueError(f"num_sensors {self.num_sensors} outside 1..8")
        if not (6 <= self.sclk_div <= 254 and self.sclk_div % 2 == 0):
            raise ValueError(f"sclk_div {self.sclk_div} not even in 6..254")
        if not 1 <= self.glitch_cycles <= 255:
            raise ValueError(f"glitch_cycles {self.glitch_cycles} outside 1..255")
        if not 1 <= self.watchdog_cycles <= 0xFFFF_FFFF:
            raise ValueError(f"watchdog_cycles {self.watchdog_cycles} outside 1..2^32-1")
        if not 2 <= self.fifo_depth <= 32:
            raise ValueError(f"fifo_depth {self.fifo_depth} outside 2..32")

    @property
    def sensor_mask(self) -> int:
        return (1 << self.num_sensors) - 1


@dataclass(frozen=True)
class RegDef:
    """One mapped register: where it is, how it behaves and its field mask."""

    name: str
    offset: int
    access: str
    mask: int  # bits that exist (read back or writable); others read zero
    reset: int | None  # None: not a constant (live value)
    sensor: int | None = None
    entry: int | None = None


def strobe_mask(strb: int) -> int:
    """32-bit byte-enable mask of a 4-bit WSTRB."""
    mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


def sensor_reg_addr(sensor: int, offset: int) -> int:
    return SENSOR_BASE + SENSOR_STRIDE * sensor + offset


def register_map(cfg: CsrConfig) -> dict[int, RegDef]:
    """Every mapped register by word-aligned byte offset."""
    config_word = (
        cfg.num_sensors
        | cfg.fifo_depth << 8
        | cfg.sclk_div << 16
        | cfg.glitch_cycles << 24
    )
    regs = [
        RegDef("ID", REG_ID, RO, WORD_MASK, ID_VALUE),
        RegDef("VERSION", REG_VERSION, RO, WORD_MASK, VERSION_VALUE),
        RegDef("CONFIG", REG_CONFIG, RO, WORD_MASK, config_word),
        RegDef("WATCHDOG", REG_WATCHDOG, RO, WORD_MASK, cfg.watchdog_cycles & WORD_MASK),
        RegDef("APPLY", REG_APPLY, W1S, 0x1, 0),
        RegDef("REINIT", REG_REINIT, WO, cfg.sensor_mask, 0),
        RegDef("TIMEBASE", REG_TIMEBASE, RO, WORD_MASK, None),
        RegDef("IRQ_STATUS", REG_IRQ_STATUS, W1C, IRQ_MASK, 0),
        RegDef("IRQ_ENABLE", REG_IRQ_ENABLE, RW, IRQ_MASK, 0),
        RegDef("FIFO_STATUS", REG_FIFO_STATUS, RO, 0x3F3F, 0),
        RegDef("DROP_COUNT", REG_DROP_COUNT, RO, WORD_MASK, 0),
        RegDef("ENABLE", REG_ENABLE, RWS, cfg.sensor_mask, cfg.sensor_mask),
        RegDef("MODE", REG_MODE, RWS, cfg.sensor_mask, 0),
    ]
    for sensor in range(cfg.num_sensors):
        for entry in range(INIT_ENTRIES):
            regs.append(
                RegDef(
                    f"S{sensor}.INIT_ENTRY{entry}",
                    sensor_reg_addr(sensor, SENS_INIT_ENTRY0 + 4 * entry),
                    RWS,
                    ENTRY_FIELD_MASK,
                    DEFAULT_TABLE[entry],
                    sensor,
                    entry,
                )
            )
        regs += [
            RegDef(f"S{sensor}.POLL_PERIOD", sensor_reg_addr(sensor, SENS_POLL_PERIOD), RWS,
                   POLL_PERIOD_MASK, POLL_PERIOD_DEFAULT, sensor),
            RegDef(f"S{sensor}.STATUS", sensor_reg_addr(sensor, SENS_STATUS), STATUS_ACCESS,
                   0x7F7, 0, sensor),
            RegDef(f"S{sensor}.FORMAT", sensor_reg_addr(sensor, SENS_FORMAT), RO, 0xFF, 0, sensor),
            RegDef(f"S{sensor}.SAMPLES", sensor_reg_addr(sensor, SENS_SAMPLES), RO, WORD_MASK, 0, sensor),
            RegDef(f"S{sensor}.DROPS", sensor_reg_addr(sensor, SENS_DROPS), RO, WORD_MASK, 0, sensor),
            RegDef(f"S{sensor}.WATCHDOG_EVENTS", sensor_reg_addr(sensor, SENS_WATCHDOG_EVENTS), RO,
                   WORD_MASK, 0, sensor),
        ]
    return {reg.offset: reg for reg in regs}


# Reset value of one sensor's init table (INIT_ENTRY0..7): the four writes of section 10 as
# (address, data, mask), enabled, in the entry fields ([31] ENABLE, [21:16] ADDR, [15:8] MASK,
# [7:0] DATA). Each mask is the bits the register implements (ADXL345 data sheet, register
# definitions): DATA_FORMAT bit 4, POWER_CTL bits 7:6 and BW_RATE bits 7:5 read zero.
DEFAULT_ENTRIES = ((0x31, 0x4F, 0xEF), (0x2D, 0x08, 0x3F), (0x2C, 0xFF, 0x1F), (0x2E, 0x80, 0xFF))


def entry_fields(word: int) -> dict:
    """An INIT_ENTRY register value as init_entry_t fields."""
    return dict(
        enable=word >> ENTRY_ENABLE & 1,
        addr=word >> ENTRY_ADDR_LSB & 0x3F,
        mask=word >> ENTRY_MASK_LSB & 0xFF,
        data=word >> ENTRY_DATA_LSB & 0xFF,
    )


def entry_word(enable: int, addr: int, data: int, mask: int = 0xFF) -> int:
    """INIT_ENTRY register value from its fields."""
    return (enable & 1) << ENTRY_ENABLE | (addr & 0x3F) << ENTRY_ADDR_LSB | (mask & 0xFF) << ENTRY_MASK_LSB | (
        data & 0xFF
    )


DEFAULT_TABLE = tuple(
    [entry_word(1, addr, data, mask) for addr, data, mask in DEFAULT_ENTRIES]
    + [0] * (INIT_ENTRIES - len(DEFAULT_ENTRIES))
)


@dataclass
class SensorConfig:
    """One sensor's configuration group (shadow or active)."""

    table: list
    poll_period: int

    @classmethod
    def reset_value(cls):
        return cls(table=list(DEFAULT_TABLE), poll_period=POLL_PERIOD_DEFAULT)


@dataclass
class SensorInputs:
    """Levels from one sensor controller (sensor_status_t)."""

    state: int = 0
    attempts: int = 0
    format: int = 0


# Outcome of a restart check for one sensor at an apply.
RESTART_NO = False
RESTART_YES = True
RESTART_EITHER = None  # the specification allows both


class CsrModel:
    """Software-visible state of the register block."""

    def __init__(self, cfg: CsrConfig = CsrConfig()):
        self.cfg = cfg
        self.regs = register_map(cfg)
        self.reset()

    # ------------------------------------------------------------------------------------------
    # Reset and decode
    # ------------------------------------------------------------------------------------------

    def reset(self):
        n = self.cfg.num_sensors
        self.irq_status = 0
        self.irq_enable = 0
        self.enable_shadow = self.cfg.sensor_mask
        self.mode_shadow = 0
        self.shadow = [SensorConfig.reset_value() for _ in range(n)]
        self.enable_active = self.cfg.sensor_mask
        self.mode_active = 0
        self.active = [SensorConfig.reset_value() for _ in range(n)]
        # Per sensor: was the table written since the last apply (RESTART_* values).
        self.table_written = [RESTART_NO] * n
        self.apply_pending = False
        self.sticky = [0] * n  # STATUS bits 7:4
        self.samples = [0] * n
        self.drops = [0] * n
        self.watchdog_events = [0] * n
        self.drop_count = 0
        self.high_water = 0
        # Live inputs as last sampled.
        self.status_in = [SensorInputs() for _ in range(n)]
        self.fifo_level = 0
        self.time = 0
        self._active_value = None

    def decode(self, addr: int) -> RegDef | None:
        """The register at a byte address (addr[1:0] ignored), or None for a hole."""
        return self.regs.get((addr % ADDR_SPACE) & ~0x3)

    def holes(self) -> list[int]:
        """Word-aligned byte addresses that are not mapped (answer SLVERR)."""
        return [4 * word for word in range(WORD_COUNT) if 4 * word not in self.regs]

    def out_of_range_sensor_addrs(self) -> list[int]:
        """Every register address of every sensor at or above num_sensors (all holes)."""
        offsets = [SENS_INIT_ENTRY0 + 4 * e for e in range(INIT_ENTRIES)] + [
            SENS_POLL_PERIOD, SENS_STATUS, SENS_FORMAT, SENS_SAMPLES, SENS_DROPS, SENS_WATCHDOG_EVENTS,
        ]
        return [
            sensor_reg_addr(sensor, offset)
            for sensor in range(self.cfg.num_sensors, MAX_SENSORS)
            for offset in offsets
        ]

    def clone(self) -> "CsrModel":
        # The register map and the configuration are immutable: share them.
        return copy.deepcopy(self, memo={id(self.regs): self.regs, id(self.cfg): self.cfg})

    # ------------------------------------------------------------------------------------------
    # Register access
    # ------------------------------------------------------------------------------------------

    def read(self, addr: int) -> tuple[int, int]:
        """(resp, data) of a read."""
        reg = self.decode(addr)
        if reg is None:
            return RESP_SLVERR, 0
        return RESP_OKAY, self._value(reg) & reg.mask

    def _value(self, reg: RegDef) -> int:
        name = reg.name.split(".")[-1]
        sensor = reg.sensor
        if reg.offset == REG_APPLY:
            return int(self.apply_pending)
        if reg.offset == REG_REINIT:
            return 0
        if reg.offset == REG_TIMEBASE:
            return self.time & WORD_MASK
        if reg.offset == REG_IRQ_STATUS:
            return self.irq_status
        if reg.offset == REG_IRQ_ENABLE:
            return self.irq_enable
        if reg.offset == REG_FIFO_STATUS:
            return (self.fifo_level & 0x3F) | (self.high_water & 0x3F) << 8
        if reg.offset == REG_DROP_COUNT:
            return self.drop_count
        if reg.offset == REG_ENABLE:
            return self.enable_shadow
        if reg.offset == REG_MODE:
            return self.mode_shadow
        if sensor is None:
            return reg.reset
        if reg.entry is not None:
            return self.shadow[sensor].table[reg.entry]
        inputs = self.status_in[sensor]
        if name == "POLL_PERIOD":
            return self.shadow[sensor].poll_period
        if name == "STATUS":
            return (
                (inputs.state & STATUS_STATE_MASK)
                | self.sticky[sensor]
                | (inputs.attempts & STATUS_ATTEMPTS_MASK) << STATUS_ATTEMPTS_LSB
            )
        if name == "FORMAT":
            return inputs.format
        if name == "SAMPLES":
            return self.samples[sensor]
        if name == "DROPS":
            return self.drops[sensor]
        if name == "WATCHDOG_EVENTS":
            return self.watchdog_events[sensor]
        raise KeyError(reg.name)

    def reinit_mask(self, addr: int, data: int, strb: int) -> int:
        """Sensors whose init a write restarts (REINIT), 0 for any other address."""
        reg = self.decode(addr)
        if reg is None or reg.offset != REG_REINIT:
            return 0
        return data & strobe_mask(strb) & self.cfg.sensor_mask

    def write(self, addr: int, data: int, strb: int = 0xF) -> int:
        """Apply one write; returns the expected response."""
        reg = self.decode(addr)
        if reg is None:
            return RESP_SLVERR
        lanes = strobe_mask(strb)
        written = data & lanes
        if reg.access == RO:
            return RESP_OKAY
        if reg.access == W1S:
            if written & 1:
                self.apply_pending = True
            return RESP_OKAY
        if reg.access == WO:
            return RESP_OKAY  # REINIT: the restart pulse is the whole effect (reinit_mask)
        if reg.access == W1C:
            self.irq_status &= ~written & IRQ_MASK
            return RESP_OKAY
        if reg.access == STATUS_ACCESS:
            self.sticky[reg.sensor] &= ~written & STATUS_STICKY_MASK
            return RESP_OKAY

        def merge(old):
            return ((old & ~lanes) | written) & reg.mask

        if reg.offset == REG_IRQ_ENABLE:
            self.irq_enable = merge(self.irq_enable)
        elif reg.offset == REG_ENABLE:
            self.enable_shadow = merge(self.enable_shadow)
        elif reg.offset == REG_MODE:
            self.mode_shadow = merge(self.mode_shadow)
        elif reg.entry is not None:
            group = self.shadow[reg.sensor]
            group.table[reg.entry] = merge(group.table[reg.entry])
            # A write with no byte enabled writes nothing; whether it counts as a table write
            # is not stated, so both outcomes are accepted.
            mark = RESTART_YES if strb & 0xF else RESTART_EITHER
            if self.table_written[reg.sensor] is not RESTART_YES:
                self.table_written[reg.sensor] = mark
        elif reg.name.endswith("POLL_PERIOD"):
            group = self.shadow[reg.sensor]
            group.poll_period = merge(group.poll_period)
        else:
            raise KeyError(reg.name)
        return RESP_OKAY

    # ------------------------------------------------------------------------------------------
    # Apply
    # ------------------------------------------------------------------------------------------

    def apply(self) -> list:
        """The scheduler's apply_ack: copy every shadow to the active copy.

        Returns, per sensor, whether restart_o pulses (RESTART_YES, RESTART_NO or
        RESTART_EITHER). A sensor restarts when its table was written since the last apply
        or when it became enabled. A restart of a sensor that is disabled after the apply
        does nothing (section 6: restart acts when the sensor is enabled), so the pulse is
        allowed but not required for it.
        """
        restarts = []
        for sensor in range(self.cfg.num_sensors):
            bit = 1 << sensor
            newly_enabled = bool(self.enable_shadow & bit) and not self.enable_active & bit
            outcome = RESTART_YES if newly_enabled else self.table_written[sensor]
            if outcome is RESTART_YES and not self.enable_shadow & bit:
                outcome = RESTART_EITHER
            restarts.append(outcome)
        self.enable_active = self.enable_shadow
        self.mode_active = self.mode_shadow
        self.active = copy.deepcopy(self.shadow)
        self.table_written = [RESTART_NO] * self.cfg.num_sensors
        self.apply_pending = False
        self.irq_status |= 1 << IRQ_APPLY_DONE
        self._active_value = None
        return restarts

    def active_cfg(self, sensor: int) -> dict:
        """sensor_cfg_t fields of one sensor's active configuration."""
        group = self.active[sensor]
        return dict(
            enable=self.enable_active >> sensor & 1,
            force_poll=self.mode_active >> sensor & 1,
            poll_period=group.poll_period,
            init_table=[entry_fields(word) for word in group.table],
        )

    def active_value(self) -> int:
        """The whole sensor_cfg_o vector (sensor 0 least significant)."""
        if self._active_value is None:
            self._active_value = pkg_structs.pack_array(
                "sensor_cfg_t", [self.active_cfg(s) for s in range(self.cfg.num_sensors)]
            )
        return self._active_value

    # ------------------------------------------------------------------------------------------
    # Status inputs, one clock edge at a time
    # ------------------------------------------------------------------------------------------

    def edge(self, events, suspect, drop, fifo_level):
        """The inputs present in the cycle before a clock edge take effect at that edge.

        events: per sensor a sensor_event_t field dict; suspect, drop: sensor index or None;
        fifo_level: 0..63.
        """
        for sensor, event in enumerate(events):
            if event.get("sample", 0):
                self.samples[sensor] = (self.samples[sensor] + 1) & COUNTER_MASK
            if event.get("stale", 0):
                self.sticky[sensor] |= 1 << STATUS_STALE
                self.irq_status |= 1 << IRQ_STALE
                self.watchdog_events[sensor] = (self.watchdog_events[sensor] + 1) & COUNTER_MASK
            if event.get("stuck", 0):
                self.sticky[sensor] |= 1 << STATUS_STUCK
                self.irq_status |= 1 << IRQ_STUCK
            if event.get("failed", 0):
                self.sticky[sensor] |= 1 << STATUS_FAILED
                self.irq_status |= 1 << IRQ_FAILED
        if suspect is not None and suspect < self.cfg.num_sensors:
            self.sticky[suspect] |= 1 << STATUS_SUSPECT
            self.irq_status |= 1 << IRQ_SUSPECT
        if drop is not None:
            self.drop_count = (self.drop_count + 1) & COUNTER_MASK
            if drop < self.cfg.num_sensors:
                self.drops[drop] = (self.drops[drop] + 1) & COUNTER_MASK
            self.irq_status |= 1 << IRQ_DROP
        self.high_water = max(self.high_water, fifo_level & 0x3F)

    def sample_levels(self, status, fifo_level, time):
        """Live levels as the register block sees them in the current cycle."""
        self.status_in = [SensorInputs(s.state, s.attempts, s.format) for s in status]
        self.fifo_level = fifo_level & 0x3F
        self.time = time & WORD_MASK

    @property
    def irq(self) -> int:
        return int(bool(self.irq_status & self.irq_enable))
