"""I2C bus monitor: the Fast-mode timing table, START/STOP legality and a decode of every
transfer, on the bench's pin levels (I2C-bus specification, Fast-mode characteristics of the
SDA and SCL bus lines).
"""

from __future__ import annotations

from i2c_bus import now_ps

PS_PER_NS = 1000

FAST_MODE_NS = {
    "scl_period_min": 2500,  # f_SCL <= 400 kHz
    "low_min": 1300,
    "high_min": 600,
    "hd_sta_min": 600,
    "su_sta_min": 600,
    "su_dat_min": 100,
    "hd_dat_max": 900,
    # A transmitter's own hold after SCL falls (I2C-bus specification, Fast-mode table note;
    # ADXL345 data sheet, I2C timing table note): checked on the master's data changes.
    "hd_dat_tx_min": 300,
    "su_sto_min": 600,
    "buf_min": 1300,
}
BUS_CLEAR_CLOCKS_MAX = 9
# An SCL low phase this long inside a transfer is a held bus, not a bit.
HELD_LOW_NS = 20_000
# SCL high this long between two clocks of a bus clear: the clear ended without a STOP (the
# master gave up) and the next clock starts another one.
CLEAR_GAP_NS = 4_000

IDLE = "idle"
TRANSFER = "transfer"
CLEAR = "clear"
SUSPENDED = "suspended"


class I2cBusMonitor:
    """Checks every transfer against the Fast-mode figures: f_SCL <= 400 kHz, t_LOW >= 1.3 us,
    t_HIGH >= 0.6 us, t_HD;STA >= 0.6 us, t_SU;STA >= 0.6 us, t_SU;DAT >= 100 ns, t_HD;DAT
    0 .. 0.9 us (the master's own changes at least 300 ns after SCL fell), t_SU;STO >= 0.6 us,
    t_BUF >= 1.3 us. An SDA change while SCL is high is a START or a STOP; a repeated START
    and a STOP come only after a ninth clock. SCL clocks outside a transfer are a bus clear:
    at most nine, ended by a STOP: either a START and a STOP in the high phase of the last
    clock (t_SU;STA, the START held t_HD;STA before the STOP), or a STOP prepared in a clock
    of its own. START and STOP are the
    master's: an SDA change with SCL high that a target caused (a line held or let go) is
    none. A reset of the master, or a transfer the test declares abandonable (a bus held
    stuck), suspends the checks until the next START. check() fails on any violation.
    """

    def __init__(self, bus, rst_n=None, name="i2c monitor", limits=None):
        self.bus = bus
        self.rst_n = rst_n
        self.name = name
        self.limits = dict(FAST_MODE_NS if limits is None else limits)
        self.violations: list[str] = []
        self.transfers: list[dict] = []
        self.bus_clears: list[dict] = []
        self.measured: dict[str, float] = {}
        # Every measurement of every figure, in order: (time_ps of the edge that ended it, ns).
        self.history: dict[str, list[tuple[int, float]]] = {}
        self.allow_abandon = False
        self.state = IDLE
        self.scl, self.sda = 1, 1
        self.last_scl_fall = None
        self.last_scl_rise = None
        self.last_sda_change = None
        self.start_time = None
        self.first_fall_pending = False
        self.both_high_since = 0
        self.bit_index = 0
        self.shift = 0
        self.current = None
        self.clear = None
        self.resets = 0
        self.started = False

    # ------------------------------------------------------------------------------------------

    def start(self):
        self.scl, self.sda = self.bus.levels()
        self.both_high_since = now_ps()
        self.bus.listen(self._changed)
        self.started = True

    def reset_asserted(self):
        """The master was reset: whatever was on the bus is cut."""
        self.resets += 1
        self._suspend("reset")

    def check(self, when="end of test"):
        if not self.started:
            raise AssertionError(f"{self.name}: never started, nothing was checked")
        if self.violations:
            shown = "\n  ".join(self.violations[:12])
            more = len(self.violations) - 12
            raise AssertionError(
                f"{self.name}: {len(self.violations)} violation(s) at {when}:\n  {shown}"
                + (f"\n  ... and {more} more" if more > 0 else "")
            )

    def completed(self):
        """Transfers that ended with a STOP."""
        return [transfer for transfer in self.transfers if transfer["stopped"]]

    # ------------------------------------------------------------------------------------------

    def _violation(self, time_ps, text):
        self.violations.append(f"{time_ps / PS_PER_NS:.3f} ns: {text}")

    def _measure(self, key, value_ns, minimum=True):
        self.history.setdefault(key, []).append((now_ps(), value_ns))
        best = self.measured.get(key)
        if best is None or (value_ns < best if minimum else value_ns > best):
            self.measured[key] = value_ns

    def _min(self, time_ps, figure, since_ps, what):
        if since_ps is None:
            return
        value_ns = (time_ps - since_ps) / PS_PER_NS
        self._measure(figure, value_ns)
        if value_ns < self.limits[figure]:
            self._violation(
                time_ps, f"{what} {value_ns:.1f} ns, below the Fast-mode {self.limits[figure]} ns"
            )

    def _suspend(self, why):
        if self.state == TRANSFER and self.current is not None:
            self.current["aborted"] = why
            self.current["end_ps"] = now_ps()
        if self.state == CLEAR and self.clear is not None:
            self.clear["aborted"] = why
        self.state = SUSPENDED
        self.current = None
        self.clear = None

    def _changed(self, line, level, time_ps):
        was_both_high = self.scl == 1 and self.sda == 1
        if line == "scl":
            self.scl = level
            if level:
                self._scl_rise(time_ps)
            else:
                self._scl_fall(time_ps)
        else:
            self.sda = level
            if self.scl:
                if self.bus.sda.wire_cause != "master":
                    # A target taking or letting go of SDA while SCL is high (a stuck line, a
                    # target freed): no condition of the master's.
                    if self.state == TRANSFER:
                        cause = self.bus.sda.wire_cause
                        self._violation(time_ps, f"{cause} changed SDA while SCL was high")
                elif level:
                    self._stop(time_ps)
                else:
                    self._start(time_ps)
            else:
                self._data_change(time_ps)
            self.last_sda_change = time_ps
        if self.scl == 1 and self.sda == 1 and not was_both_high:
            self.both_high_since = time_ps

    def _scl_fall(self, time_ps):
        if self.state == CLEAR and self.clear is not None and self.clear["start_cond_ps"]:
            self._violation(time_ps, "bus clear: SCL clocked after its START, no STOP")
            self.clear["start_cond_ps"] = None
        if self.state == CLEAR and self.last_scl_rise is not None:
            if (time_ps - self.last_scl_rise) / PS_PER_NS > CLEAR_GAP_NS:
                self._end_clear(self.last_scl_rise, stopped=False)
        if self.state in (TRANSFER, CLEAR):
            self._min(time_ps, "high_min", self.last_scl_rise, "t_HIGH")
            if self.first_fall_pending:
                self._min(time_ps, "hd_sta_min", self.start_time, "t_HD;STA")
            elif self.last_scl_fall is not None:
                self._min(time_ps, "scl_period_min", self.last_scl_fall, "SCL period")
        elif self.state in (IDLE, SUSPENDED):
            # Clocks with no START: a bus clear.
            self.state = CLEAR
            self.clear = {
                "start_ps": time_ps,
                "end_ps": None,
                "rises": 0,
                "clocks": 0,
                "stopped": False,
                "aborted": None,
                "start_cond_ps": None,
                "start_stop": False,
            }
            self.bus_clears.append(self.clear)
        self.first_fall_pending = False
        self.last_scl_fall = time_ps

    def _scl_rise(self, time_ps):
        if self.state == TRANSFER and self.allow_abandon and self.last_scl_fall is not None:
            if (time_ps - self.last_scl_fall) / PS_PER_NS > HELD_LOW_NS:
                self._suspend("SCL held low, transfer abandoned")
        if self.state in (TRANSFER, CLEAR):
            self._min(time_ps, "low_min", self.last_scl_fall, "t_LOW")
            if self.last_sda_change is not None and self.last_scl_fall is not None:
                if self.last_sda_change > self.last_scl_fall:
                    self._min(time_ps, "su_dat_min", self.last_sda_change, "t_SU;DAT")
        self.last_scl_rise = time_ps
        if self.state == CLEAR:
            # Every rise is counted; the STOP's own clock is taken off when the STOP comes.
            self.clear["rises"] += 1
            # A STOP may take one clock of its own after the nine (see _end_clear).
            if self.clear["rises"] > BUS_CLEAR_CLOCKS_MAX + 1:
                self._violation(
                    time_ps,
                    f"bus clear: SCL rise {self.clear['rises']}, more than nine clocks and a STOP",
                )
        elif self.state == TRANSFER:
            self._sample_bit(self.sda)

    def _sample_bit(self, sda):
        segment = self.current["segments"][-1]
        if self.bit_index < 8:
            self.shift = ((self.shift << 1) | sda) & 0xFF
            self.bit_index += 1
            return
        acked = sda == 0
        if segment["address"] is None:
            segment["address"] = self.shift >> 1
            segment["read"] = bool(self.shift & 1)
            segment["address_ack"] = acked
        else:
            segment["bytes"].append((self.shift, acked))
        self.bit_index = 0
        self.shift = 0

    def _new_segment(self, time_ps):
        self.current["segments"].append(
            {"start_ps": time_ps, "address": None, "read": None, "address_ack": None, "bytes": []}
        )
        self.bit_index = 0
        self.shift = 0

    def _start(self, time_ps):
        if self.state == TRANSFER:
            segment = self.current["segments"][-1]
            # A condition comes in the high phase of the clock after a ninth clock: one
            # rise into the next byte.
            if self.bit_index != 1 or segment["address"] is None:
                self._violation(
                    time_ps,
                    f"repeated START inside a byte (bit {self.bit_index - 1}) or before any byte",
                )
            self._min(time_ps, "su_sta_min", self.last_scl_rise, "t_SU;STA")
            self._new_segment(time_ps)
        else:
            if self.state == CLEAR:
                if (time_ps - self.last_scl_rise) / PS_PER_NS > CLEAR_GAP_NS:
                    self._end_clear(self.last_scl_rise, stopped=False)
                else:
                    # The bus clear's START, in the high phase of its last clock: it resets
                    # every target; the STOP follows with SCL still high.
                    self._min(time_ps, "su_sta_min", self.last_scl_rise, "t_SU;STA (bus clear)")
                    self.clear["start_cond_ps"] = time_ps
                    return
            self._min(time_ps, "buf_min", self.both_high_since, "t_BUF (both lines high to START)")
            self.current = {
                "start_ps": time_ps,
                "end_ps": None,
                "segments": [],
                "stopped": False,
                "aborted": None,
            }
            self.transfers.append(self.current)
            self._new_segment(time_ps)
            self.state = TRANSFER
        self.start_time = time_ps
        self.first_fall_pending = True

    def _stop(self, time_ps):
        if self.state == TRANSFER:
            segment = self.current["segments"][-1]
            if self.bit_index != 1 or segment["address"] is None:
                self._violation(
                    time_ps, f"STOP inside a byte (bit {self.bit_index - 1}) or before any byte"
                )
            self._min(time_ps, "su_sto_min", self.last_scl_rise, "t_SU;STO")
            self.current["stopped"] = True
            self.current["end_ps"] = time_ps
            self.current = None
            self.state = IDLE
        elif self.state == CLEAR:
            if self.clear["start_cond_ps"]:
                self._min(
                    time_ps, "hd_sta_min", self.clear["start_cond_ps"], "bus clear START held"
                )
            self._min(time_ps, "su_sto_min", self.last_scl_rise, "t_SU;STO (bus clear)")
            self._end_clear(time_ps, stopped=True)
        # A STOP on an idle or suspended bus (a target letting go of SDA) ends nothing.

    def _end_clear(self, time_ps, stopped):
        clear = self.clear
        clear["end_ps"] = time_ps
        clear["stopped"] = stopped
        # Two legal endings: a START and a STOP in the high phase of the last clock
        # (start_stop), or a STOP prepared in a clock of its own, which is not counted.
        clear["start_stop"] = stopped and clear["start_cond_ps"] is not None
        stop_clock = stopped and not clear["start_stop"]
        clear["clocks"] = clear["rises"] - 1 if stop_clock else clear["rises"]
        if clear["clocks"] > BUS_CLEAR_CLOCKS_MAX:
            self._violation(time_ps, f"bus clear of {clear['clocks']} clocks, more than nine")
        self.clear = None
        self.state = IDLE

    def _data_change(self, time_ps):
        if self.state not in (TRANSFER, CLEAR) or self.last_scl_fall is None:
            return
        hold_ns = (time_ps - self.last_scl_fall) / PS_PER_NS
        if self.state == TRANSFER and self.allow_abandon and hold_ns > HELD_LOW_NS:
            self._suspend("abandoned while SCL was held low")
            return
        self._measure("hd_dat_max", hold_ns, minimum=False)
        if self.bus.sda.wire_cause == "master":
            self._measure("hd_dat_tx_min", hold_ns)
            if hold_ns < self.limits["hd_dat_tx_min"]:
                self._violation(
                    time_ps,
                    f"master's data hold {hold_ns:.1f} ns after SCL fell, below the "
                    f"{self.limits['hd_dat_tx_min']} ns a transmitter provides",
                )
        if hold_ns > self.limits["hd_dat_max"]:
            self._violation(
                time_ps,
                f"t_HD;DAT {hold_ns:.1f} ns after SCL fell, above the Fast-mode "
                f"{self.limits['hd_dat_max']} ns",
            )
