"""Pin-level model of a DS1626 thermometer on the 3-wire bus (RST, CLK, DQ), with faults.

Written from the DS1626 data sheet: "3-Wire Serial Data Bus", "Command Set", "Configuration
Register", "Operation - Measuring Temperature", "AC Electrical Characteristics" and "EEPROM AC
Electrical Characteristics". Data goes LSB first; the part takes DQ at the rising CLK edge and
drives read data after the falling edge, valid t_CDD later and released t_CDZ after the next
rising edge or t_RDZ after RST falls. Every delay is the table's worst case, so a master that
samples early, or drives while the part may still drive, is caught.
"""

from __future__ import annotations

import random
from collections.abc import Callable
from dataclasses import dataclass, field

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import First, ReadOnly, Timer

# DS1626 data sheet, AC electrical characteristics (3-wire interface), ns.
T_DC_NS = 35  # data in to clock setup, min
T_CDH_NS = 40  # clock to data in hold, min
T_CDD_NS = 150  # clock to data out delay, max
T_CL_NS = 285  # clock low time, min
T_CH_NS = 285  # clock high time, min
F_CLK_MAX_HZ = 1.75e6
T_RC_NS = 100  # RST to clock setup, min
T_CRH_NS = 40  # clock to RST hold, min
T_RI_NS = 125  # RST inactive time, min (10 ms after an EEPROM write command, note 7)
T_CDZ_NS = 50  # clock high to I/O high impedance, max
T_RDZ_NS = 50  # RST low to I/O high impedance, max
# EEPROM AC electrical characteristics: write cycle time, max.
T_WR_NS = 10_000_000
# Temperature conversion time, max, per resolution in bits.
T_CONV_NS = {9: 93_750_000, 10: 187_500_000, 11: 375_000_000, 12: 750_000_000}

# Command set.
CMD_START_CONVERT = 0x51
CMD_STOP_CONVERT = 0x22
CMD_READ_TEMP = 0xAA
CMD_READ_TH = 0xA1
CMD_READ_TL = 0xA2
CMD_WRITE_TH = 0x01
CMD_WRITE_TL = 0x02
CMD_READ_CONFIG = 0xAC
CMD_WRITE_CONFIG = 0x0C
CMD_SOFTWARE_POR = 0x54
# Data bits after the command byte.
READ_BITS = {CMD_READ_TEMP: 12, CMD_READ_TH: 12, CMD_READ_TL: 12, CMD_READ_CONFIG: 8}
WRITE_BITS = {CMD_WRITE_TH: 12, CMD_WRITE_TL: 12, CMD_WRITE_CONFIG: 8}
NO_DATA_COMMANDS = (CMD_START_CONVERT, CMD_STOP_CONVERT, CMD_SOFTWARE_POR)
EEPROM_COMMANDS = tuple(WRITE_BITS)

# Configuration register bits; R1, R0, CPU and 1SHOT are EEPROM, the others SRAM.
CFG_DONE = 0x80
CFG_THF = 0x40
CFG_TLF = 0x20
CFG_NVB = 0x10
CFG_R1 = 0x08
CFG_R0 = 0x04
CFG_CPU = 0x02
CFG_1SHOT = 0x01
CFG_NV_MASK = CFG_R1 | CFG_R0 | CFG_CPU | CFG_1SHOT
# Factory state: R1 = R0 = 1 (data sheet). CPU and 1SHOT taken as 0 (stand-alone, continuous).
FACTORY_CONFIG = CFG_R1 | CFG_R0
FACTORY_TH = 0x7D0  # assumed factory limits; a brown-out fault restores these
FACTORY_TL = 0xC90
# Temperature register before the first conversion (not given in the pages read): 0 degC.
POWER_UP_TEMP = 0x000

# The part's temperature range in 1/16 degC: +125 degC is 0x7D0, -55 degC is 0xC90.
TEMP_MAX = 125 * 16
TEMP_MIN = -55 * 16
EPSILON_NS = 0.001


def now_ns() -> float:
    return get_sim_time("ns")


def to_signed12(value: int) -> int:
    value &= 0xFFF
    return value - 0x1000 if value & 0x800 else value


def resolution_bits(config: int) -> int:
    return 9 + ((config >> 2) & 0x3)


def mask_resolution(value: int, config: int) -> int:
    """Unused LSBs are forced to 0 for resolutions below 12 bits."""
    unused = 12 - resolution_bits(config)
    return value & 0xFFF & ~((1 << unused) - 1)


def read_bit(handle):
    """0 or 1, or None when the pin is X or Z."""
    text = str(handle.value)
    return int(text) if text in ("0", "1") else None


class DqLine:
    """The DQ wire: the master's driver (dq_o, dq_oe), the part's driver and a pull-up.

    The resolved level goes to the master's input dq_i. Contention (both drivers on in one
    instant, judged after the step settles) is recorded in .contention.
    """

    def __init__(self, dq_o, dq_oe, dq_i):
        self.dq_o = dq_o
        self.dq_oe = dq_oe
        self.dq_i = dq_i
        self.part_enable = 0
        self.part_value = 1
        self.contention: list[tuple[float, str]] = []
        self.master_oe_change_ns = 0.0
        self._check_pending = False

    def start(self):
        self._resolve()
        cocotb.start_soon(self._watch(self.dq_o))
        cocotb.start_soon(self._watch(self.dq_oe))

    def master(self):
        enable = read_bit(self.dq_oe)
        value = read_bit(self.dq_o)
        # An unknown enable counts as driving, so it shows up as contention.
        return (1 if enable is None else enable), (1 if value is None else value)

    def drive(self, enable, value=1):
        self.part_enable = 1 if enable else 0
        self.part_value = 1 if value else 0
        self._resolve()

    async def _watch(self, signal):
        while True:
            await signal.value_change
            if signal is self.dq_oe:
                self.master_oe_change_ns = now_ns()
            self._resolve()

    def _resolve(self):
        master_enable, master_value = self.master()
        if master_enable and self.part_enable:
            level = master_value & self.part_value
            if not self._check_pending:
                self._check_pending = True
                cocotb.start_soon(self._check())
        elif master_enable:
            level = master_value
        elif self.part_enable:
            level = self.part_value
        else:
            level = 1  # pull-up
        self.dq_i.value = level

    async def _check(self):
        await ReadOnly()
        self._check_pending = False
        master_enable, _ = self.master()
        if master_enable and self.part_enable:
            self.contention.append((now_ns(), "DQ driven by the master and the part"))


@dataclass
class Transfer:
    """One RST-high period as the part saw it."""

    start_ns: float
    end_ns: float | None = None
    command: int | None = None
    bits_in: list = field(default_factory=list)  # DQ level at every rising CLK edge
    value_out: int | None = None  # read data the part presented
    value_in: int | None = None  # write data taken
    complete: bool = False


class Ds1626:
    """DS1626 on the 3-wire pins: registers, EEPROM busy time, conversions, command set, faults.

    eeprom_write_ns and conversion_ns (per resolution) are the bench's scaled figures.
    temperature_source() returns the next conversion result as a 12-bit two's complement
    code (any 12-bit value; out-of-range codes model a faulty part).

    Faults: float_dq (the part never drives: every read bit is the pull-up's one),
    corrupt_reads[command] = [count, xor] (the next count reads of that command are flipped),
    ignore_writes (EEPROM writes never take effect), brown_out() (EEPROM contents back to the
    factory state, conversions stopped, temperature register at its power-up value),
    power_cycle() (the same with the EEPROM kept).
    """

    def __init__(
        self,
        rst,
        clk,
        line: DqLine,
        temperature_source: Callable[[], int],
        eeprom_write_ns: float = T_WR_NS,
        conversion_ns: dict | None = None,
        config: int = FACTORY_CONFIG,
        th: int = FACTORY_TH,
        tl: int = FACTORY_TL,
        log=None,
        seed: int = 1,
    ):
        self.rst = rst
        self.clk = clk
        self.line = line
        self.temperature_source = temperature_source
        self.eeprom_write_ns = eeprom_write_ns
        self.conversion_ns = dict(conversion_ns or T_CONV_NS)
        self.log = log
        self.rng = random.Random(seed)
        # EEPROM contents and the SRAM part of the configuration register.
        self.nv_config = config & CFG_NV_MASK
        self.th = th & 0xFFF
        self.tl = tl & 0xFFF
        self.flags = CFG_DONE
        self.temperature = POWER_UP_TEMP
        self.nvb_until_ns = -1.0
        self.converting = False
        self.one_shot_pending = False
        # Faults.
        self.float_dq = False
        self.corrupt_reads: dict[int, list[int]] = {}
        self.ignore_writes = False
        # Records.
        self.transfers: list[Transfer] = []
        self.conversions: list[tuple[float, int]] = []
        self.eeprom_writes: list[tuple[float, int, int]] = []
        self.violations: list[str] = []
        self._transfer: Transfer | None = None
        self._generation = 0
        self._conversion_generation = 0
        self._rst = 0
        self._clk = None

    # ---------------------------------------------------------------------------------------
    # Register view
    # ---------------------------------------------------------------------------------------

    @property
    def config(self) -> int:
        busy = CFG_NVB if now_ns() < self.nvb_until_ns else 0
        return (self.flags & (CFG_DONE | CFG_THF | CFG_TLF)) | busy | self.nv_config

    @property
    def eeprom_busy(self) -> bool:
        return now_ns() < self.nvb_until_ns

    def read_transfers(self, command):
        """Completed reads of one command, in order."""
        return [t for t in self.transfers if t.command == command and t.complete]

    def write_transfers(self, command=None):
        """Completed writes (of one command, or of every EEPROM command)."""
        commands = EEPROM_COMMANDS if command is None else (command,)
        return [t for t in self.transfers if t.command in commands and t.complete]

    # ---------------------------------------------------------------------------------------
    # Faults
    # ---------------------------------------------------------------------------------------

    def brown_out(self):
        """Supply dip: EEPROM contents lost (factory state), conversions stop, flags reset."""
        self.nv_config = FACTORY_CONFIG
        self.th = FACTORY_TH
        self.tl = FACTORY_TL
        self._power_on_reset()

    def power_cycle(self):
        """Supply cycled: the EEPROM keeps its contents; flags, temperature and conversions reset."""
        self._power_on_reset()

    def _power_on_reset(self):
        self.flags = CFG_DONE
        self.temperature = POWER_UP_TEMP
        self.converting = False
        self.one_shot_pending = False
        self._conversion_generation += 1

    # ---------------------------------------------------------------------------------------
    # Pins
    # ---------------------------------------------------------------------------------------

    def start(self):
        self._rst = read_bit(self.rst) or 0
        self._clk = read_bit(self.clk)
        cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await First(self.rst.value_change, self.clk.value_change)
            await ReadOnly()
            rst = read_bit(self.rst)
            clk = read_bit(self.clk)
            # RST first: an edge of CLK in the same instant as RST rising belongs to no bit
            # (the bus monitor reports the t_RC violation).
            if rst != self._rst:
                if rst == 1:
                    self._begin()
                else:
                    self._end()
                self._rst = rst
                self._clk = clk
                continue
            if clk != self._clk:
                previous = self._clk
                self._clk = clk
                if self._rst == 1 and previous is not None and clk is not None:
                    if clk == 1:
                        self._rising()
                    else:
                        self._falling()

    def _begin(self):
        self._generation += 1
        self._transfer = Transfer(start_ns=now_ns())
        self.transfers.append(self._transfer)

    def _end(self):
        transfer = self._transfer
        self._transfer = None
        self._generation += 1
        if transfer is None:
            return
        transfer.end_ns = now_ns()
        if transfer.command in WRITE_BITS and len(transfer.bits_in) >= 8 + WRITE_BITS[transfer.command]:
            self._write(transfer)
        if self.line.part_enable:
            self._release_later(T_RDZ_NS)

    def _rising(self):
        transfer = self._transfer
        level = self._dq_level()
        transfer.bits_in.append(level)
        count = len(transfer.bits_in)
        if count == 8:
            transfer.command = sum((bit or 0) << i for i, bit in enumerate(transfer.bits_in))
            self._command(transfer)
        elif transfer.command in READ_BITS:
            # The part holds the bit through this rising edge, then lets go.
            if self.line.part_enable:
                self._release_later(T_CDZ_NS)
            if count == 8 + READ_BITS[transfer.command]:
                transfer.complete = True
        elif transfer.command in WRITE_BITS:
            if count == 8 + WRITE_BITS[transfer.command]:
                transfer.complete = True

    def _falling(self):
        transfer = self._transfer
        command = transfer.command
        if command not in READ_BITS or self.float_dq:
            return
        index = len(transfer.bits_in) - 8  # data bit that this falling edge starts
        if not 0 <= index < READ_BITS[command]:
            return
        bit = (transfer.value_out >> index) & 1
        # The output turns on at the edge with no valid level yet (no minimum t_CDD is given)
        # and holds the bit t_CDD later.
        cocotb.start_soon(self._drive_bit(bit, self._generation))

    async def _drive_bit(self, bit, generation):
        await Timer(EPSILON_NS, unit="ns")
        if generation != self._generation:
            return
        self.line.drive(1, 1 - bit)
        await Timer(T_CDD_NS - EPSILON_NS, unit="ns")
        if generation != self._generation:
            return
        self.line.drive(1, bit)

    def _release_later(self, delay_ns):
        async def release():
            await Timer(delay_ns, unit="ns")
            # The next bit cannot turn the driver on again this soon (t_CH, t_RI exceed it).
            self.line.drive(0)

        cocotb.start_soon(release())

    def _dq_level(self):
        enable, value = self.line.master()
        if enable:
            return value
        return self.line.part_value if self.line.part_enable else 1

    # ---------------------------------------------------------------------------------------
    # Commands
    # ---------------------------------------------------------------------------------------

    def _command(self, transfer):
        command = transfer.command
        if command in READ_BITS:
            value = {
                CMD_READ_TEMP: self.temperature,
                CMD_READ_TH: self.th,
                CMD_READ_TL: self.tl,
                CMD_READ_CONFIG: self.config,
            }[command]
            corrupt = self.corrupt_reads.get(command)
            if corrupt and corrupt[0] > 0:
                corrupt[0] -= 1
                value ^= corrupt[1]
            transfer.value_out = value & ((1 << READ_BITS[command]) - 1)
        elif command == CMD_START_CONVERT:
            transfer.complete = True
            self._start_conversion()
        elif command == CMD_STOP_CONVERT:
            transfer.complete = True
            self.converting = False
        elif command == CMD_SOFTWARE_POR:
            transfer.complete = True
            self._power_on_reset()
        elif command not in WRITE_BITS:
            self.violations.append(f"{now_ns():.0f} ns: unknown command {command:#04x}")

    def _write(self, transfer):
        command = transfer.command
        bits = transfer.bits_in[8 : 8 + WRITE_BITS[command]]
        if any(bit is None for bit in bits):
            self.violations.append(f"{now_ns():.0f} ns: write {command:#04x} with an unknown DQ bit")
        value = sum((bit or 0) << i for i, bit in enumerate(bits))
        transfer.value_in = value
        if self.eeprom_busy:
            self.violations.append(
                f"{now_ns():.0f} ns: write {command:#04x} while the EEPROM is busy (NVB = 1)"
            )
            return
        self.nvb_until_ns = now_ns() + self.eeprom_write_ns
        self.eeprom_writes.append((now_ns(), command, value))
        if command == CMD_WRITE_CONFIG:
            # THF and TLF are SRAM: written at once; the EEPROM bits after the write cycle.
            self.flags = (self.flags & ~(CFG_THF | CFG_TLF)) | (value & (CFG_THF | CFG_TLF))
        if not self.ignore_writes:
            cocotb.start_soon(self._commit(command, value, self.nvb_until_ns))

    async def _commit(self, command, value, at_ns):
        if at_ns > now_ns():
            await Timer(at_ns - now_ns(), unit="ns")
        if command == CMD_WRITE_CONFIG:
            self.nv_config = value & CFG_NV_MASK
        elif command == CMD_WRITE_TH:
            self.th = mask_resolution(value, self.nv_config)
        else:
            self.tl = mask_resolution(value, self.nv_config)

    # ---------------------------------------------------------------------------------------
    # Conversions
    # ---------------------------------------------------------------------------------------

    def _start_conversion(self):
        if self.converting:
            return
        self.converting = True
        self._conversion_generation += 1
        cocotb.start_soon(self._convert(self._conversion_generation))

    async def _convert(self, generation):
        while True:
            self.flags &= ~CFG_DONE
            await Timer(self.conversion_ns[resolution_bits(self.nv_config)], unit="ns")
            if generation != self._conversion_generation:
                return
            code = mask_resolution(self.temperature_source(), self.nv_config)
            self.temperature = code
            self.flags |= CFG_DONE
            signed = to_signed12(code)
            if signed >= to_signed12(self.th):
                self.flags |= CFG_THF
            if signed <= to_signed12(self.tl):
                self.flags |= CFG_TLF
            self.conversions.append((now_ns(), code))
            if self.nv_config & CFG_1SHOT or not self.converting:
                self.converting = False
                return
