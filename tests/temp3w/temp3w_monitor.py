"""Bus monitor of the DS1626 3-wire bus: the data sheet's AC table on every transfer.

DS1626 data sheet, AC electrical characteristics (3-wire interface) and its timing diagrams:
t_RC (RST to first rising CLK), t_CRH (last rising CLK to RST low), t_RI (RST low between
transfers; the EEPROM write time after a write command, note 7), t_CL and t_CH, f_CLK, t_DC and
t_CDH of the master's bits at the rising edge. Contention: the master must have released DQ
before the falling edge at which the part may start to drive a read bit, and must not drive
again until t_RDZ after RST falls. CLK stays high while RST is low (it is the stand-alone
convert input then). A transfer cut by the block's reset is checked only for the release.

With half_cycles (H) given, the exact figures of the block specification, section 4.2, are
checked too: every CLK phase H cycles, the first falling edge H after RST rises, RST low H
after the last rising edge, the read turnaround DqReleaseCycles after R_7, a gap of at least
2H, and (boot_wait_ns) no transfer sooner than eeprom_wait_cycles after reset is released.
"""

from __future__ import annotations

import cocotb
from cocotb.triggers import First, ReadOnly

from temp3w_plant import (
    EEPROM_COMMANDS,
    F_CLK_MAX_HZ,
    NO_DATA_COMMANDS,
    READ_BITS,
    T_CDH_NS,
    T_CH_NS,
    T_CL_NS,
    T_CRH_NS,
    T_DC_NS,
    T_RC_NS,
    T_RDZ_NS,
    T_RI_NS,
    T_WR_NS,
    WRITE_BITS,
    now_ns,
    read_bit,
)

EPSILON_NS = 1e-3
MAX_LISTED = 40


def data_bits(command):
    if command in READ_BITS:
        return READ_BITS[command]
    if command in WRITE_BITS:
        return WRITE_BITS[command]
    return 0


class BusTransfer:
    def __init__(self, start_ns, clk_level):
        self.start_ns = start_ns
        self.end_ns = None
        self.clk_at_start = clk_level
        self.rising_ns: list[float] = []
        self.line_bits: list[int | None] = []  # DQ pin at every rising CLK edge
        self.oe_fall_ns = None
        self.falling_ns: list[float] = []
        self.master_bits: list[int | None] = []
        self.command = None
        self.cut_by_reset = False
        self.last_master_rise_ns = None

    @property
    def bits(self):
        return len(self.rising_ns)

    def master_drives_bit(self, index):
        """Whether bit index (0-based) is the master's: the command and write data."""
        if index < 8:
            return True
        return self.command in WRITE_BITS and index < 8 + WRITE_BITS[self.command]

    def value(self, first, count):
        bits = self.master_bits[first : first + count]
        return sum((bit or 0) << i for i, bit in enumerate(bits))

    @property
    def read_value(self):
        """The data bits on the DQ pin at the rising edges, as the master received them."""
        if self.command not in READ_BITS:
            return None
        bits = self.line_bits[8 : 8 + READ_BITS[self.command]]
        return sum((bit or 0) << i for i, bit in enumerate(bits))

    @property
    def write_value(self):
        if self.command not in WRITE_BITS:
            return None
        return self.value(8, WRITE_BITS[self.command])

    @property
    def complete(self):
        return self.command is not None and self.bits == 8 + data_bits(self.command)


class Temp3wBusMonitor:
    """Watches RST, CLK, DQ out and DQ enable (and the block's reset) and lists violations.

    eeprom_write_ns: the bench's (scaled) EEPROM write time, the RST inactive time required
    after a write command. line: the DqLine, whose recorded contention is reported too.
    """

    def __init__(
        self,
        rst,
        clk,
        dq_o,
        dq_oe,
        line,
        reset_n=None,
        eeprom_write_ns=T_WR_NS,
        half_cycles=None,
        clk_ns=20,
        release_cycles=4,
        boot_wait_ns=None,
        name="t3w",
    ):
        self.rst = rst
        self.clk = clk
        self.dq_o = dq_o
        self.dq_oe = dq_oe
        self.line = line
        self.reset_n = reset_n
        self.eeprom_write_ns = eeprom_write_ns
        self.half_ns = None if half_cycles is None else half_cycles * clk_ns
        self.release_ns = release_cycles * clk_ns
        self.boot_wait_ns = boot_wait_ns
        self._reset_release_ns = None
        self.name = name
        self.errors: list[str] = []
        self.transfers: list[BusTransfer] = []
        self.parts = []
        self._current: BusTransfer | None = None
        self._last_end_ns = None
        self._last_end_eeprom = False
        self._last_end_read = False
        self._last_master_change_ns = -1e18
        self._last_oe_change_ns = -1e18
        self._no_drive_until_ns = -1e18
        self._read_window = False
        self._reset_reported = False
        self._ever_out_of_reset = False

    def start(self):
        cocotb.start_soon(self._run())

    def error(self, text):
        self.errors.append(f"{now_ns():.0f} ns: {text}")

    def problems(self):
        found = list(self.errors)
        found += [f"{time:.0f} ns: {text}" for time, text in self.line.contention]
        for part in self.parts:
            found += list(part.violations)
        return found

    def check(self):
        """Raise AssertionError listing every violation seen."""
        found = self.problems()
        if found:
            shown = "\n  ".join(found[:MAX_LISTED])
            more = f"\n  ... and {len(found) - MAX_LISTED} more" if len(found) > MAX_LISTED else ""
            raise AssertionError(f"{self.name}: {len(found)} bus violation(s):\n  {shown}{more}")

    def completed(self, command=None):
        """Transfers that ran to their full length, not cut by reset."""
        return [
            t
            for t in self.transfers
            if t.end_ns is not None and t.complete and not t.cut_by_reset and (command is None or t.command == command)
        ]

    # ---------------------------------------------------------------------------------------

    def _sample(self):
        return dict(
            rst=read_bit(self.rst),
            clk=read_bit(self.clk),
            dq=read_bit(self.dq_o),
            dqi=read_bit(self.line.dq_i),
            oe=read_bit(self.dq_oe),
            reset=1 if self.reset_n is None else read_bit(self.reset_n),
        )

    async def _run(self):
        signals = [self.rst, self.clk, self.dq_o, self.dq_oe]
        if self.reset_n is not None:
            signals.append(self.reset_n)
        await ReadOnly()
        previous = self._sample()
        while True:
            await First(*[signal.value_change for signal in signals])
            await ReadOnly()
            state = self._sample()
            self._step(previous, state, now_ns())
            previous = state

    def _step(self, prev, new, now):
        in_reset = new["reset"] == 0
        if in_reset:
            if self._current is not None:
                self._current.cut_by_reset = True
            if not self._reset_reported and (new["rst"] != 0 or new["oe"] != 0 or new["clk"] != 1):
                self._reset_reported = True
                self.error(
                    f"in reset: RST={new['rst']} CLK={new['clk']} DQ enable={new['oe']}"
                    " (expected RST low, CLK high, DQ released at once)"
                )
        else:
            self._reset_reported = False
            if prev["reset"] == 0 and new["reset"] == 1:
                self._reset_release_ns = now
            if new["reset"] == 1:
                self._ever_out_of_reset = True
        if self._ever_out_of_reset:
            for key in ("rst", "clk", "oe"):
                if new[key] is None:
                    self.error(f"{key} is not 0 or 1")
                    return
            if new["oe"] == 1 and new["dq"] is None:
                self.error("DQ driven with an unknown level")
        if None in (new["rst"], new["clk"], new["oe"]):
            return

        if new["dq"] != prev["dq"] and (new["oe"] == 1 or prev["oe"] == 1):
            data_change = True
        else:
            data_change = new["oe"] != prev["oe"]
        clk_edge = new["clk"] != prev["clk"] and prev["clk"] is not None

        if new["rst"] != prev["rst"]:
            if clk_edge and not in_reset:
                self.error("CLK changed in the same instant as RST")
            if new["rst"] == 1:
                self._begin(new, now, in_reset)
            else:
                self._end(now, in_reset)
        elif clk_edge and not in_reset:
            if new["rst"] == 1 and self._current is not None:
                if new["clk"] == 1:
                    self._rising(prev, now, new["dqi"])
                else:
                    self._falling(new, now)
            elif new["rst"] == 0:
                self.error("CLK toggled while RST is low")

        if data_change:
            self._data_change(prev, new, now, in_reset)

    def _begin(self, new, now, in_reset):
        if self._last_end_ns is not None and not in_reset:
            gap = now - self._last_end_ns
            if gap < T_RI_NS - EPSILON_NS:
                self.error(f"t_RI {gap:.0f} ns < {T_RI_NS} ns")
            if self._last_end_eeprom and gap < self.eeprom_write_ns - EPSILON_NS:
                self.error(
                    f"RST high {gap:.0f} ns after an EEPROM write command; the data sheet asks"
                    f" for {self.eeprom_write_ns:.0f} ns (t_RI note 7)"
                )
        if not in_reset and self._reset_release_ns is not None and self.boot_wait_ns is not None:
            waited = now - self._reset_release_ns
            if waited < self.boot_wait_ns - EPSILON_NS:
                self.error(f"first transfer {waited:.0f} ns after reset, before the boot wait of {self.boot_wait_ns} ns")
            self._reset_release_ns = None
        if not in_reset and self.half_ns is not None:
            if new["clk"] != 1:
                self.error("CLK not high when RST rises")
            if self._last_end_ns is not None and now - self._last_end_ns < 2 * self.half_ns - EPSILON_NS:
                self.error(f"gap {now - self._last_end_ns:.0f} ns < 2H")
        self._current = BusTransfer(now, new["clk"])
        self._current.cut_by_reset = in_reset
        self.transfers.append(self._current)
        self._read_window = False

    def _end(self, now, in_reset):
        transfer = self._current
        self._current = None
        self._last_end_ns = now
        self._last_end_eeprom = False
        self._last_end_read = False
        if transfer is None:
            return
        transfer.end_ns = now
        if in_reset:
            transfer.cut_by_reset = True
        if transfer.command in READ_BITS and transfer.bits > 8:
            self._no_drive_until_ns = now + T_RDZ_NS
        self._read_window = False
        if transfer.cut_by_reset:
            return
        if transfer.rising_ns:
            hold = now - transfer.rising_ns[-1]
            if hold < T_CRH_NS - EPSILON_NS:
                self.error(f"t_CRH {hold:.0f} ns < {T_CRH_NS} ns")
            if self.half_ns is not None and abs(hold - self.half_ns) > EPSILON_NS:
                self.error(f"RST fell {hold:.0f} ns after the last rising edge, H is {self.half_ns} ns")
        if transfer.command is None:
            self.error(f"transfer of {transfer.bits} CLK cycles ended before the command byte")
            return
        expected = 8 + data_bits(transfer.command)
        if transfer.bits != expected:
            self.error(
                f"command {transfer.command:#04x}: {transfer.bits} CLK cycles, the command needs {expected}"
            )
        self._last_end_eeprom = transfer.command in EEPROM_COMMANDS and transfer.bits >= expected

    def _rising(self, prev, now, line_level):
        # line_level: DQ as it is at the edge (the part never changes DQ on a clock edge, so it is
        # the level just before the edge, which the master's synchronizer captures).
        transfer = self._current
        if transfer.cut_by_reset:
            transfer.rising_ns.append(now)
            transfer.line_bits.append(line_level)
            transfer.master_bits.append(prev["dq"] if prev["oe"] == 1 else None)
            if transfer.bits == 8:
                transfer.command = transfer.value(0, 8)
            return
        if not transfer.rising_ns:
            setup = now - transfer.start_ns
            if setup < T_RC_NS - EPSILON_NS:
                self.error(f"t_RC {setup:.0f} ns < {T_RC_NS} ns")
        else:
            period = now - transfer.rising_ns[-1]
            if period < 1e9 / F_CLK_MAX_HZ - EPSILON_NS:
                self.error(f"CLK period {period:.0f} ns: above f_CLK {F_CLK_MAX_HZ / 1e6} MHz")
        if transfer.falling_ns and (not transfer.rising_ns or transfer.falling_ns[-1] > transfer.rising_ns[-1]):
            low = now - transfer.falling_ns[-1]
            if low < T_CL_NS - EPSILON_NS:
                self.error(f"t_CL {low:.0f} ns < {T_CL_NS} ns")
        if self.half_ns is not None and transfer.falling_ns:
            low = now - transfer.falling_ns[-1]
            if abs(low - self.half_ns) > EPSILON_NS:
                self.error(f"CLK low {low:.0f} ns, H is {self.half_ns} ns")
        index = transfer.bits
        transfer.rising_ns.append(now)
        transfer.line_bits.append(line_level)
        if transfer.master_drives_bit(index):
            if prev["oe"] != 1:
                self.error(f"bit {index}: the master does not drive DQ at the rising CLK edge")
                transfer.master_bits.append(None)
            else:
                transfer.master_bits.append(prev["dq"])
                setup = now - self._last_master_change_ns
                if setup < T_DC_NS - EPSILON_NS:
                    self.error(f"bit {index}: t_DC {setup:.0f} ns < {T_DC_NS} ns")
            transfer.last_master_rise_ns = now
        else:
            transfer.master_bits.append(None)
        if index == 7:
            transfer.command = transfer.value(0, 8)
            known = transfer.command in READ_BITS or transfer.command in WRITE_BITS
            if not known and transfer.command not in NO_DATA_COMMANDS:
                self.error(f"unknown command {transfer.command:#04x}")

    def _falling(self, new, now):
        transfer = self._current
        if transfer.cut_by_reset:
            transfer.falling_ns.append(now)
            return
        if transfer.rising_ns and (not transfer.falling_ns or transfer.rising_ns[-1] > transfer.falling_ns[-1]):
            high = now - transfer.rising_ns[-1]
            if high < T_CH_NS - EPSILON_NS:
                self.error(f"t_CH {high:.0f} ns < {T_CH_NS} ns")
            if self.half_ns is not None and abs(high - self.half_ns) > EPSILON_NS:
                self.error(f"CLK high {high:.0f} ns, H is {self.half_ns} ns")
        elif self.half_ns is not None and not transfer.falling_ns:
            lead = now - transfer.start_ns
            if abs(lead - self.half_ns) > EPSILON_NS:
                self.error(f"first CLK fall {lead:.0f} ns after RST rose, H is {self.half_ns} ns")
        transfer.falling_ns.append(now)
        index = transfer.bits - 8  # read bit this edge starts, if any
        if transfer.command in READ_BITS and 0 <= index < READ_BITS[transfer.command]:
            self._read_window = True
            if new["oe"] != 0 or self._last_oe_change_ns >= now - EPSILON_NS:
                self.error(
                    f"read bit {index}: DQ enable {new['oe']} at the falling CLK edge where the part"
                    " may start to drive (the master must let go before it)"
                )

    def _data_change(self, prev, new, now, in_reset):
        self._last_master_change_ns = now
        if new["oe"] != prev["oe"]:
            self._last_oe_change_ns = now
        if in_reset:
            return
        transfer = self._current
        if transfer is not None and prev["oe"] == 1 and new["oe"] == 0 and transfer.oe_fall_ns is None:
            transfer.oe_fall_ns = now
            if (
                self.half_ns is not None
                and transfer.command in READ_BITS
                and transfer.bits == 8
                and abs(now - transfer.rising_ns[-1] - self.release_ns) > EPSILON_NS
            ):
                self.error(
                    f"read turnaround: DQ released {now - transfer.rising_ns[-1]:.0f} ns after R_7,"
                    f" the specification gives {self.release_ns} ns"
                )
        if transfer is not None and transfer.last_master_rise_ns is not None and not transfer.cut_by_reset:
            hold = now - transfer.last_master_rise_ns
            if hold < T_CDH_NS - EPSILON_NS:
                self.error(f"t_CDH {hold:.0f} ns < {T_CDH_NS} ns after bit {transfer.bits - 1}")
        if new["oe"] == 1 and prev["oe"] != 1:
            if self._read_window or now < self._no_drive_until_ns - EPSILON_NS:
                self.error("the master turned DQ on while the part may drive it")
