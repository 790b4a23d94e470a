"""Controller model of ivory_temp3w, written from the block specification.

predict() walks the transfers the bus monitor saw, in order, through the specification's
state machine (section 6: boot wait, init with read / write / EEPROM wait / verify, Start
Convert T, readings on timebase_i with a configuration read after each, lost setup, FAILED),
and checks every transfer's command, write data and start time. The values the part returned
on DQ drive the decisions; everything else comes from the specification: the beats (TIME,
TEMP, FLAGS, SEQ, section 9), the alarm outputs (section 7), the FIFO's drop-newest rule and
the registers of section 10.
"""

from __future__ import annotations

from dataclasses import dataclass, field, replace

from temp3w_plant import (
    CMD_READ_CONFIG,
    CMD_READ_TEMP,
    CMD_READ_TH,
    CMD_READ_TL,
    CMD_START_CONVERT,
    CMD_WRITE_CONFIG,
    CMD_WRITE_TH,
    CMD_WRITE_TL,
    FACTORY_CONFIG,
    FACTORY_TH,
    FACTORY_TL,
    T_CONV_NS,
    TEMP_MAX,
    TEMP_MIN,
    to_signed12,
)

# Re-exported for the benches, which take the part's figures through this module.
__all__ = ["CMD_READ_TEMP", "FACTORY_CONFIG", "FACTORY_TH", "FACTORY_TL", "TEMP_MAX", "TEMP_MIN"]

CLK_NS = 20
CONFIG_NV_MASK = 0x0F
# CONFIG stores R1:R0 only; the controller's byte always has CPU = 1 and 1SHOT = 0 (section 5).
CONFIG_RESOLUTION_MASK = 0x0C
CONFIG_FIXED_BITS = 0x02
INIT_ATTEMPTS = 4  # the first attempt and three retries
# Slack on the start of a transfer that follows a wait (boot wait, EEPROM wait): the
# specification gives the wait, not the cycles of the handshake around it.
WAIT_SLACK_CYCLES = 6

# Register map (section 10).
REG_ID = 0x000
REG_VERSION = 0x004
REG_PARAMS = 0x008
REG_SAMPLE_CYCLES = 0x00C
REG_EEPROM_WAIT = 0x010
REG_CONTROL = 0x014
REG_STATUS = 0x018
REG_IRQ_STATUS = 0x020
REG_IRQ_ENABLE = 0x024
REG_CONFIG = 0x040
REG_TH = 0x044
REG_TL = 0x048
REG_HIGH_LIMIT = 0x04C
REG_LOW_LIMIT = 0x050
REG_HYSTERESIS = 0x054
REG_PART_CONFIG = 0x060
REG_PART_TH = 0x064
REG_PART_TL = 0x068
REG_TEMP = 0x080
REG_TEMP_TIME = 0x084
REG_TEMP_MIN = 0x088
REG_TEMP_MAX = 0x08C
REG_READINGS = 0x0A0
REG_DROPS = 0x0A4
REG_LOST_COUNT = 0x0A8
REG_EEPROM_WRITES = 0x0AC
REG_MISMATCHES = 0x0B0
REG_FIFO_STATUS = 0x0B4
MAPPED = (
    REG_ID, REG_VERSION, REG_PARAMS, REG_SAMPLE_CYCLES, REG_EEPROM_WAIT, REG_CONTROL, REG_STATUS, REG_IRQ_STATUS,
    REG_IRQ_ENABLE, REG_CONFIG, REG_TH, REG_TL, REG_HIGH_LIMIT, REG_LOW_LIMIT, REG_HYSTERESIS, REG_PART_CONFIG,
    REG_PART_TH, REG_PART_TL, REG_TEMP, REG_TEMP_TIME, REG_TEMP_MIN, REG_TEMP_MAX, REG_READINGS, REG_DROPS,
    REG_LOST_COUNT, REG_EEPROM_WRITES, REG_MISMATCHES, REG_FIFO_STATUS,
)
ID_VALUE = 0x54335743
VERSION_VALUE = 0x00010000
CTRL_APPLY = 1 << 0
CTRL_REINIT = 1 << 1
CTRL_CLEAR_MINMAX = 1 << 2
STATE_BOOT, STATE_INIT, STATE_RUN, STATE_FAILED = 0, 1, 2, 3
STEP_CONFIG, STEP_TH, STEP_TL = 0, 1, 2
IRQ_FAILED = 1 << 0
IRQ_LOST = 1 << 1
IRQ_RANGE = 1 << 2
IRQ_OVER = 1 << 3
IRQ_UNDER = 1 << 4
IRQ_SUSPECT = 1 << 5
IRQ_DROP = 1 << 6
IRQ_APPLY_DONE = 1 << 7
FLAG_DROP = 1 << 0
FLAG_SUSPECT = 1 << 1
FLAG_RANGE = 1 << 2
FLAG_FIRST = 1 << 3
FLAG_OVER = 1 << 4
FLAG_UNDER = 1 << 5
TEMP_MIN_RESET = 0x7FFF
TEMP_MAX_RESET = 0x8000

STEPS = (
    (STEP_CONFIG, CMD_READ_CONFIG, CMD_WRITE_CONFIG),
    (STEP_TH, CMD_READ_TH, CMD_WRITE_TH),
    (STEP_TL, CMD_READ_TL, CMD_WRITE_TL),
)


def config_byte(config):
    """Section 5: the configuration byte the controller writes and expects, {0000, R1, R0, 1, 0}."""
    return (config & CONFIG_RESOLUTION_MASK) | CONFIG_FIXED_BITS


def config_readback(written):
    """Section 10: CONFIG reads back R1:R0 as written, CPU = 1 and 1SHOT = 0."""
    return config_byte(written)


def th_tl_mask(config):
    """Section 5: the TH/TL bits in use at the resolution R1:R0 of config (0xFF8 .. 0xFFF)."""
    unused = 3 - ((config >> 2) & 0x3)
    return 0xFFF & ~((1 << unused) - 1)


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


@dataclass
class Cfg:
    """The configuration struct of a build, and the bench's scaled part figures. The field
    defaults are the specification's (section 3)."""

    clk_div: int = 50
    sample_cycles: int = 37_500_000
    eeprom_wait_cycles: int = 550_000
    fifo_depth: int = 4
    # The part's 12-bit conversion time as a fraction of the sample period (the data sheet's
    # 750 ms is the default sample period).
    conversion_fraction: float = 0.9

    @property
    def half(self):
        return self.clk_div // 2

    @property
    def eeprom_write_ns(self):
        """The part's EEPROM write time: the whole of the build's wait. The specification's wait
        is tWR plus 10 % for clock tolerance; a part as slow as the wait is the case with that
        margin used up (a clock 10 % fast), so the verify read still finds the value written."""
        return self.eeprom_wait_cycles * CLK_NS

    @property
    def conversion_ns(self):
        twelve = self.sample_cycles * CLK_NS * self.conversion_fraction
        return {bits: twelve * T_CONV_NS[bits] / T_CONV_NS[12] for bits in T_CONV_NS}

    def parameters(self):
        return dict(
            CLK_DIV=self.clk_div,
            SAMPLE_CYCLES=self.sample_cycles,
            EEPROM_WAIT_CYCLES=self.eeprom_wait_cycles,
            FIFO_DEPTH=self.fifo_depth,
        )


@dataclass
class Settings:
    """Active (and shadow) settings; reset values of section 10. config is what a bench writes
    to CONFIG (any four bits: only R1:R0 are stored)."""

    config: int = 0xE
    th: int = 0x7D0
    tl: int = 0xC90
    high_limit: int = 0x07D0
    low_limit: int = 0xFC90
    hysteresis: int = 0x010

    @property
    def mask(self):
        """The TH/TL mask of this resolution."""
        return th_tl_mask(self.config)

    def part_value(self, step):
        """What the controller writes to the part in step (section 5)."""
        return (config_byte(self.config), self.th & self.mask, self.tl & self.mask)[step]

    def part_fields(self):
        """The stored bits whose change restarts INIT at an apply (section 6): R1:R0 and all
        12 bits of TH and TL."""
        return (self.config & CONFIG_RESOLUTION_MASK, self.th & 0xFFF, self.tl & 0xFFF)


@dataclass
class Reading:
    seq: int
    value: int
    timestamp: int
    flags: int
    over: int
    under: int
    rst_rise_ns: float
    response_ns: float  # edge at which the controller takes the response (R_19 + 2 ends)
    epoch: int
    pushed: bool = True  # False when the FIFO drops it

    @property
    def beat(self):
        temp = to_signed12(self.value) & 0xFFFF
        return self.timestamp | temp << 32 | self.flags << 48 | self.seq << 56


@dataclass
class EpochResult:
    """What the model expects from one reset to the next."""

    release_ns: float
    readings: list = field(default_factory=list)
    state: int = STATE_BOOT
    step: int = STEP_CONFIG
    attempts: int = 0
    over: int = 0
    under: int = 0
    irq: int = 0
    eeprom_writes: int = 0
    mismatches: int = 0
    lost: int = 0
    drops: int = 0
    part_config: int = 0
    part_th: int = 0
    part_tl: int = 0
    temp_min: int = TEMP_MIN_RESET
    temp_max: int = TEMP_MAX_RESET
    settings: Settings = field(default_factory=Settings)
    alarm_changes: list = field(default_factory=list)  # (time_ns, over, under)
    transfers_checked: int = 0
    failed_ns: float | None = None
    high_water: int = 0

    def registers(self):
        last = self.readings[-1] if self.readings else None
        status = self.state | self.step << 2 | self.attempts << 4 | self.over << 8 | self.under << 9
        status |= (1 << 10) if last is not None else 0
        return {
            REG_STATUS: status,
            REG_TEMP: 0 if last is None else to_signed12(last.value) & 0xFFFF,
            REG_TEMP_TIME: 0 if last is None else last.timestamp,
            REG_TEMP_MIN: self.temp_min,
            REG_TEMP_MAX: self.temp_max,
            REG_READINGS: len(self.readings) & 0xFFFFFFFF,
            REG_DROPS: self.drops,
            REG_LOST_COUNT: self.lost,
            REG_EEPROM_WRITES: self.eeprom_writes,
            REG_MISMATCHES: self.mismatches,
            REG_PART_CONFIG: self.part_config,
            REG_PART_TH: self.part_th,
            REG_PART_TL: self.part_tl,
            REG_IRQ_STATUS: self.irq,
            # Level 0: the tests read registers with the FIFO drained.
            REG_FIFO_STATUS: self.high_water << 8,
        }

    def fifo_status(self, level=0):
        return level | self.high_water << 8


@dataclass
class Expectation:
    epochs: list
    errors: list

    @property
    def last(self) -> EpochResult:
        return self.epochs[-1]

    def readings(self):
        return [reading for epoch in self.epochs for reading in epoch.readings]

    def check(self):
        if self.errors:
            shown = "\n  ".join(self.errors[:30])
            raise AssertionError(f"controller model: {len(self.errors)} difference(s):\n  {shown}")


def alarm_update(over, under, value, settings: Settings):
    """Section 7: set beyond the limit, clear once back by the hysteresis, else keep."""
    temp = to_signed12(value)
    high = signed16(settings.high_limit)
    low = signed16(settings.low_limit)
    hyst = settings.hysteresis & 0xFFF
    if temp > high:
        over = 1
    elif temp <= high - hyst:
        over = 0
    if temp < low:
        under = 1
    elif temp >= low + hyst:
        under = 0
    return over, under


def reading_checks(value):
    """Section 8: SUSPECT (all ones) and RANGE (outside -55 .. +125 degC)."""
    signed = to_signed12(value)
    return value & 0xFFF == 0xFFF, signed < TEMP_MIN or signed > TEMP_MAX


class _Diverged(Exception):
    pass


class _Walker:
    """The state machine of section 6 over the transfers of one reset epoch."""

    def __init__(self, cfg: Cfg, timebase, release_ns, epoch_index, applies, reinits, clears, errors, end_ns):
        self.cfg = cfg
        self.end_ns = end_ns
        self.timebase = timebase
        self.errors = errors
        self.applies = sorted(applies, key=lambda item: item[0])
        self.reinits = sorted(reinits)
        self.clears = sorted(clears)
        self.epoch_index = epoch_index
        self.result = EpochResult(release_ns=release_ns)
        self.h_ns = cfg.half * CLK_NS
        self.seq = 0
        self.first_armed = True
        self.due = None
        self.last_end_ns = None
        self._last_change_ns = release_ns
        self._checked_until = release_ns - 1

    def error(self, transfer, text):
        where = f"{transfer.start_ns:.0f} ns" if transfer is not None else "end"
        self.errors.append(f"epoch {self.epoch_index}, transfer at {where}: {text}")

    # -- settings changes from the register block -------------------------------------------------

    def pending_changes(self, before_ns):
        """Applies, REINITs and min/max clears written since the last call, up to before_ns.

        Changes written during INIT wait for its end (section 6), so the lower bound is where
        the previous call stopped, not the last transfer."""
        after_ns = self._checked_until
        self._checked_until = max(self._checked_until, before_ns)
        restart = False
        for time_ns in list(self.clears):
            if after_ns < time_ns <= before_ns:
                self.clears.remove(time_ns)
                self.result.temp_min = TEMP_MIN_RESET
                self.result.temp_max = TEMP_MAX_RESET
        for item in list(self.applies):
            time_ns, settings = item
            if after_ns < time_ns <= before_ns:
                self.applies.remove(item)
                if settings.part_fields() != self.result.settings.part_fields():
                    restart = True
                    self._last_change_ns = time_ns
                self.result.settings = replace(settings)
                self.result.irq |= IRQ_APPLY_DONE
        for time_ns in list(self.reinits):
            if after_ns < time_ns <= before_ns:
                self.reinits.remove(time_ns)
                restart = True
                self._last_change_ns = time_ns
        return restart

    # -- the walk ---------------------------------------------------------------------------------

    def run(self, transfers):
        """Check the transfers in order; the first one that differs in its command ends the walk."""
        try:
            self._walk(iter(transfers))
        except _Diverged:
            pass

    def _take(self, transfers, command, exact_start=None, earliest=None, latest=None, what=""):
        transfer = next(transfers, None)
        if transfer is None:
            # The walk ran out of transfers: the controller must not have stopped early.
            due = exact_start if exact_start is not None else latest
            if due is not None and self.end_ns > due + (45 * self.cfg.half + 10) * CLK_NS:
                self.errors.append(
                    f"epoch {self.epoch_index}: {what}: no transfer by {self.end_ns:.0f} ns, due at {due:.0f} ns")
            return None
        self.result.transfers_checked += 1
        if transfer.command != command:
            got = "none" if transfer.command is None else f"{transfer.command:#04x}"
            self.error(transfer, f"{what}: command {got}, the specification gives {command:#04x}"
                       " (the walk stops here)")
            raise _Diverged()
        if transfer.command in (CMD_READ_CONFIG, CMD_READ_TH, CMD_READ_TL, CMD_READ_TEMP) and transfer.read_value is None:
            self.error(transfer, f"{what}: no read data")
        if exact_start is not None and abs(transfer.start_ns - exact_start) > 1e-3:
            self.error(transfer, f"{what}: RST rose at {transfer.start_ns:.0f} ns, expected {exact_start:.0f} ns")
        if earliest is not None and transfer.start_ns < earliest - 1e-3:
            self.error(transfer, f"{what}: RST rose at {transfer.start_ns:.0f} ns, before {earliest:.0f} ns")
        if latest is not None and transfer.start_ns > latest + 1e-3:
            self.error(transfer, f"{what}: RST rose at {transfer.start_ns:.0f} ns, later than {latest:.0f} ns")
        self.last_end_ns = transfer.end_ns
        return transfer

    def _gap_start(self):
        return self.last_end_ns + 2 * self.h_ns

    def _walk(self, transfers):
        result = self.result
        cfg = self.cfg
        wait_ns = cfg.eeprom_wait_cycles * CLK_NS
        slack_ns = WAIT_SLACK_CYCLES * CLK_NS
        # BOOT_WAIT: settings written now are copied but the wait runs to its end.
        result.state = STATE_BOOT
        boot_end = result.release_ns + wait_ns
        start_at = dict(earliest=boot_end, latest=boot_end + 2 * self.h_ns + slack_ns)
        self.last_end_ns = result.release_ns
        while True:
            # INIT at step CONFIG.
            result.state = STATE_INIT
            failed = False
            for step, read_cmd, write_cmd in STEPS:
                result.step = step
                result.attempts = 0
                wanted = result.settings.part_value(step)
                transfer = self._take(transfers, read_cmd, what=f"init step {step} read", **_start(start_at))
                if transfer is None:
                    return
                start_at = dict(exact=self._gap_start())
                value = self._record_part(step, transfer)
                if self._equal(step, value, wanted):
                    continue
                while True:
                    write_value = wanted
                    transfer = self._take(transfers, write_cmd, what=f"init step {step} write", **_start(start_at))
                    if transfer is None:
                        return
                    if transfer.write_value != write_value:
                        self.error(transfer, f"write data {transfer.write_value:#x}, expected {write_value:#x}")
                    result.eeprom_writes += 1
                    # Section 6: RST low for exactly 2H + eeprom_wait_cycles + 1 cycles.
                    start_at = dict(exact=self.last_end_ns + 2 * self.h_ns + wait_ns + CLK_NS)
                    transfer = self._take(transfers, read_cmd, what=f"init step {step} verify", **_start(start_at))
                    if transfer is None:
                        return
                    start_at = dict(exact=self._gap_start())
                    value = self._record_part(step, transfer)
                    if self._equal(step, value, wanted):
                        break
                    result.mismatches += 1
                    result.attempts += 1
                    if result.attempts >= INIT_ATTEMPTS:
                        failed = True
                        break
                if failed:
                    break
            if failed:
                # FAILED: no transfer until REINIT or an APPLY that changes CONFIG, TH or TL.
                result.state = STATE_FAILED
                result.irq |= IRQ_FAILED
                result.failed_ns = self.last_end_ns
                restart_ns = self._next_restart()
                if restart_ns is None:
                    transfer = next(transfers, None)
                    if transfer is not None:
                        self.error(transfer, "a transfer in FAILED")
                    return
                start_at = dict(earliest=restart_ns, latest=restart_ns + 2 * self.h_ns + 200 * CLK_NS)
                continue
            # START.
            result.state = STATE_INIT
            transfer = self._take(transfers, CMD_START_CONVERT, what="Start Convert T", **_start(start_at))
            if transfer is None:
                return
            response_edge = transfer.start_ns + (16 * cfg.half + 2) * CLK_NS
            self.due = (self.timebase.value_at(response_edge) + cfg.sample_cycles) & 0xFFFFFFFF
            result.state = STATE_RUN
            result.step = STEP_TL
            # RUN.
            restart_at = None
            while True:
                rst_at = self.timebase.edge_of_cycle((self.due + 2) & 0xFFFFFFFF, self.last_end_ns)
                restart = self.pending_changes(rst_at - 3 * CLK_NS)
                if restart:
                    restart_at = self._restart_time(self.last_end_ns)
                    break
                transfer = self._take(transfers, CMD_READ_TEMP, exact_start=rst_at, what=f"reading {self.seq}")
                if transfer is None:
                    return
                self._reading(transfer)
                self.due = (self.due + cfg.sample_cycles) & 0xFFFFFFFF
                transfer = self._take(transfers, CMD_READ_CONFIG, exact_start=self._gap_start(),
                                      what="configuration read after a reading")
                if transfer is None:
                    return
                value = transfer.read_value
                result.part_config = value & 0xFF
                if (value & CONFIG_NV_MASK) != config_byte(result.settings.config):
                    result.lost += 1
                    result.irq |= IRQ_LOST
                    break
            self.first_armed = True
            result.step = STEP_CONFIG
            if restart_at is not None:
                start_at = dict(earliest=restart_at, latest=restart_at + 2 * self.h_ns + 200 * CLK_NS)
            else:
                start_at = dict(exact=self._gap_start())

    def _restart_time(self, idle_from_ns):
        return max(idle_from_ns + 2 * self.h_ns, self._last_change_ns)

    def _next_restart(self):
        """The first REINIT or config-changing APPLY not yet taken (FAILED waits for it)."""
        candidates = [t for t in self.reinits if t > self._checked_until]
        candidates += [t for t, s in self.applies
                       if t > self._checked_until and s.part_fields() != self.result.settings.part_fields()]
        if not candidates:
            # Limit-only applies in FAILED are taken too.
            self.pending_changes(float("inf"))
            return None
        first = min(candidates)
        self.pending_changes(first)
        self._last_change_ns = first
        return first

    def _record_part(self, step, transfer):
        value = transfer.read_value
        if step == STEP_CONFIG:
            self.result.part_config = value & 0xFF
        elif step == STEP_TH:
            self.result.part_th = value & 0xFFF
        else:
            self.result.part_tl = value & 0xFFF
        return value

    def _equal(self, step, value, wanted):
        """Section 6: CONFIG under ConfigNvMask, TH and TL under the active TH/TL mask."""
        if step == STEP_CONFIG:
            return (value & CONFIG_NV_MASK) == (wanted & CONFIG_NV_MASK)
        mask = self.result.settings.mask
        return (value & mask) == (wanted & mask)

    def _reading(self, transfer):
        result = self.result
        value = transfer.read_value
        suspect, out_of_range = reading_checks(value)
        # Section 7: a SUSPECT reading leaves both alarms (and so their IRQ bits and flags).
        over, under = result.over, result.under
        if not suspect:
            over, under = alarm_update(over, under, value, result.settings)
        last_rise = transfer.rising_ns[-1]
        if (over, under) != (result.over, result.under):
            result.alarm_changes.append((last_rise + 3 * CLK_NS, over, under))
        if over and not result.over:
            result.irq |= IRQ_OVER
        if under and not result.under:
            result.irq |= IRQ_UNDER
        result.over, result.under = over, under
        flags = (FLAG_SUSPECT if suspect else 0) | (FLAG_RANGE if out_of_range else 0)
        flags |= FLAG_FIRST if self.first_armed else 0
        flags |= (FLAG_OVER if over else 0) | (FLAG_UNDER if under else 0)
        self.first_armed = False
        if suspect:
            result.irq |= IRQ_SUSPECT
        if out_of_range:
            result.irq |= IRQ_RANGE
        if not suspect and not out_of_range:
            signed = to_signed12(value)
            if signed < signed16(result.temp_min):
                result.temp_min = signed & 0xFFFF
            if signed > signed16(result.temp_max):
                result.temp_max = signed & 0xFFFF
        result.readings.append(
            Reading(
                seq=self.seq,
                value=value,
                timestamp=self.due,
                flags=flags,
                over=over,
                under=under,
                rst_rise_ns=transfer.start_ns,
                response_ns=last_rise + 3 * CLK_NS,
                epoch=self.epoch_index,
            )
        )
        self.seq = (self.seq + 1) & 0xFF


def _start(start_at):
    if start_at is None:
        return {}
    if "exact" in start_at:
        return dict(exact_start=start_at["exact"])
    return dict(earliest=start_at.get("earliest"), latest=start_at.get("latest"))


def fifo_outcome(readings, depth, pop_times):
    """Section 9: beats enter at R_19 + 4; one arriving with depth beats held is dropped.

    pop_times are the edges at which the sink took a beat. Sets Reading.pushed and the DROP
    flag of the next beat that enters; returns (drop count, high-water mark).
    """
    pops = sorted(pop_times)
    held = 0
    pop_index = 0
    pending_drop = False
    drops = 0
    high_water = 0
    for reading in readings:
        enter_ns = reading.response_ns + CLK_NS
        while pop_index < len(pops) and pops[pop_index] < enter_ns - 1e-3:
            pop_index += 1
            held -= 1
        if held >= depth:
            reading.pushed = False
            drops += 1
            pending_drop = True
            continue
        if pending_drop:
            reading.flags |= FLAG_DROP
            pending_drop = False
        held += 1
        high_water = max(high_water, held)
    return drops, high_water


def predict(cfg: Cfg, transfers, resets, timebase, first_edge_ns, now_ns, applies=(), reinits=(), clears=(),
            frames=()) -> Expectation:
    """Walk every reset epoch's transfers; see the module docstring."""
    errors: list[str] = []
    epochs = []
    reset_list = sorted(resets)
    for index, (_, release_ns) in enumerate(reset_list):
        end_ns = reset_list[index + 1][0] if index + 1 < len(reset_list) else float("inf")
        epoch_transfers = [t for t in transfers if release_ns <= t.start_ns < end_ns]
        # A transfer cut by reset counts only if its response was taken (R_(n-1) + 2 ended).
        # A transfer still running when the test ends is not judged.
        kept = [t for t in epoch_transfers if not t.cut_by_reset and t.end_ns is not None]
        cut = [t for t in epoch_transfers if t.cut_by_reset]
        epoch_applies = [(t, s) for t, s in applies if release_ns <= t < end_ns]
        epoch_reinits = [t for t in reinits if release_ns <= t < end_ns]
        epoch_clears = [t for t in clears if release_ns <= t < end_ns]
        walker = _Walker(cfg, timebase, release_ns, index, epoch_applies, epoch_reinits, epoch_clears, errors,
                         min(end_ns, now_ns))
        # Settings written in the boot wait are copied at once (section 6).
        walker.pending_changes(release_ns + cfg.eeprom_wait_cycles * CLK_NS)
        responded = [t for t in cut if t.complete and t.end_ns is not None and t.end_ns > t.rising_ns[-1] + 3 * CLK_NS]
        walker.run(sorted(kept + responded, key=lambda t: t.start_ns))
        epochs.append(walker.result)
        if end_ns != float("inf"):
            walker.result.over = walker.result.under = 0
    # The FIFO sees each epoch's readings; reset empties it.
    pops = [time_ns for time_ns, _ in frames]
    for epoch_index, epoch in enumerate(epochs):
        epoch_pops = [p for p in pops if p >= epoch.release_ns and (epoch_index + 1 >= len(epochs)
                                                                    or p < epochs[epoch_index + 1].release_ns)]
        epoch.drops, epoch.high_water = fifo_outcome(epoch.readings, cfg.fifo_depth, epoch_pops)
        if epoch.drops:
            epoch.irq |= IRQ_DROP
    return Expectation(epochs=epochs, errors=errors)
