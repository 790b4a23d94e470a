"""Bus monitor of the shared 3-wire SPI bus: the timing table of the specification,
section 4.2 (sensor limits of the ADXL345 data sheet, SPI timing table, and the design's
exact figures), and the bus rules of section 4.3.

Every figure is measured between observed pin edges. Bit j of a transfer (1-based) has
its falling SCLK edge at (2j - 1) H cycles and its rising edge at 2j H cycles after nCS
falls; after the last bit's high phase the lag lasts H, so nCS rises 2H after the last
rising edge and a transfer of n data bytes holds nCS low for H + 8 (1 + n) 2H + H cycles.
"""

from __future__ import annotations

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly

from plant import read_bit, watch_signals

# ADXL345 data sheet, SPI timing table.
F_SCLK_MAX_HZ = 5e6
T_SCLK_HIGH_MIN_NS = 100
T_SCLK_LOW_MIN_NS = 100
T_DELAY_MIN_NS = 5
T_QUIET_MIN_NS = 5
T_CS_DIS_MIN_NS = 150
T_SETUP_MIN_NS = 5
T_HOLD_MIN_NS = 5

MAX_DATA_BYTES = 6
EPSILON_NS = 1e-3
MAX_LISTED_ERRORS = 60


class SpiBusMonitor:
    """Checks the timing table of the specification, section 4.2, and the bus rules of 4.3.

    rst_n (optional): the DUT's reset; a transfer cut by reset is recorded with reset=True
    and only checked for the immediate release (nCS and SCLK high, SDIO enable low).
    """

    def __init__(
        self,
        sclk,
        ncs,
        num_sensors,
        sdio_o,
        sdio_oe,
        bus,
        clk_period_ns=20,
        sclk_div=12,
        rst_n=None,
        name="spi_bus",
    ):
        self.sclk = sclk
        self.ncs = ncs
        self.num_sensors = num_sensors
        self.sdio_o = sdio_o
        self.sdio_oe = sdio_oe
        self.bus = bus
        self.rst_n = rst_n
        self.name = name
        self.clk_period_ns = clk_period_ns
        self.half = sclk_div // 2
        self.half_ns = self.half * clk_period_ns
        self.errors = []
        self.transfers = []
        self._current = None
        self._last_end_ns = None
        self._in_reset_reported = False
        self._skip_open = False
        self._started = False

    # ------------------------------------------------------------------------------------------

    def start(self):
        if not self._started:
            self._started = True
            cocotb.start_soon(self._run())

    def check(self):
        """Raise AssertionError listing every error and every SDIO contention seen."""
        problems = list(self.errors)
        problems += [f"{time:.0f} ns: contention: {text}" for time, text in self.bus.contention]
        if problems:
            shown = problems[:MAX_LISTED_ERRORS]
            more = len(problems) - len(shown)
            text = "\n  ".join(shown)
            if more:
                text += f"\n  ... and {more} more"
            raise AssertionError(f"{self.name}: {len(problems)} bus error(s):\n  {text}")

    # ------------------------------------------------------------------------------------------

    def _error(self, now, text):
        self.errors.append(f"{now:.0f} ns: {text}")

    def _sample(self):
        ncs_value = self.ncs.value
        if ncs_value.is_resolvable:
            ncs = int(ncs_value)
        else:
            ncs = None
        return dict(
            sclk=read_bit(self.sclk),
            ncs=ncs,
            sdo=read_bit(self.sdio_o),
            oe=read_bit(self.sdio_oe),
            rst=read_bit(self.rst_n) if self.rst_n is not None else 1,
        )

    def _low_sensors(self, ncs):
        if ncs is None:
            return None
        return [s for s in range(self.num_sensors) if not (ncs >> s) & 1]

    async def _run(self):
        signals = [self.sclk, self.ncs, self.sdio_o, self.sdio_oe]
        if self.rst_n is not None:
            signals.append(self.rst_n)
        await ReadOnly()
        self._previous = self._sample()
        low = self._low_sensors(self._previous["ncs"])
        # A transfer already running when the monitor starts is not judged.
        self._skip_open = bool(low)
        watch_signals(signals, self._changed)

    def _changed(self):
        state = self._sample()
        self._step(self._previous, state, get_sim_time("ns"))
        self._previous = state

    # ------------------------------------------------------------------------------------------

    def _step(self, prev, new, now):
        for key in ("sclk", "ncs", "sdo", "oe", "rst"):
            if new[key] is None:
                self._error(now, f"{key} is not 0 or 1")
                return
        in_reset = new["rst"] == 0
        if in_reset:
            if not self._in_reset_reported and (
                new["sclk"] != 1 or self._low_sensors(new["ncs"]) or new["oe"] != 0
            ):
                self._in_reset_reported = True
                self._error(
                    now,
                    f"in reset: SCLK={new['sclk']} nCS={new['ncs']:#x} SDIO enable={new['oe']}"
                    " (expected SCLK high, every nCS high, enable low at once)",
                )
        else:
            self._in_reset_reported = False

        low_prev = self._low_sensors(prev["ncs"])
        low_new = self._low_sensors(new["ncs"])
        if len(low_new) > 1:
            self._error(now, f"nCS of sensors {low_new} low at once")
        sclk_edge = new["sclk"] != prev["sclk"]
        sdo_change = new["sdo"] != prev["sdo"]
        oe_change = new["oe"] != prev["oe"]

        if self._skip_open:
            if not low_new:
                self._skip_open = False
                self._last_end_ns = now
            return

        if not low_prev and low_new:
            self._begin(prev, new, now, low_new[0], sclk_edge)
            return
        if low_prev and not low_new:
            self._finish(prev, new, now, sclk_edge, in_reset)
            return
        if low_prev and low_new and low_prev != low_new:
            self._error(now, f"nCS moved from sensors {low_prev} to {low_new} without a gap")
            return
        if not low_new:
            if sclk_edge:
                self._error(now, f"SCLK changed to {new['sclk']} while no nCS is low")
            if oe_change and new["oe"] == 1:
                self._error(now, "SDIO enable rose while no nCS is low")
            return

        transfer = self._current
        if transfer is None:
            return
        # Order inside one instant: a data change at a rising edge is a hold violation of
        # the edge, so the edge is taken first and the change judged against it.
        if sclk_edge:
            if new["sclk"] == 0:
                self._falling(transfer, now)
            else:
                self._rising(transfer, prev, now)
        if sdo_change or oe_change:
            self._data_change(transfer, prev, new, now, sclk_edge and new["sclk"] == 0)

    def _begin(self, prev, new, now, sensor, sclk_edge):
        transfer = dict(
            sensor=sensor,
            start_ns=now,
            end_ns=None,
            bits_master=[],
            rising_ns=[],
            falling_ns=[],
            oe_fall_ns=None,
            last_data_change_ns=now if new["oe"] == 1 else None,
            last_driven_rise_ns=None,
            read=None,
            reset=False,
        )
        self._current = transfer
        if sclk_edge or new["sclk"] != 1:
            self._error(now, f"sensor {sensor}: SCLK not high when nCS falls")
        if new["oe"] != 1:
            self._error(now, f"sensor {sensor}: master does not drive SDIO during the lead")
        if self._last_end_ns is not None:
            gap = now - self._last_end_ns
            if gap < T_CS_DIS_MIN_NS - EPSILON_NS:
                self._error(now, f"t_CS,DIS {gap:.0f} ns < {T_CS_DIS_MIN_NS} ns")
            if gap < 2 * self.half_ns - EPSILON_NS:
                self._error(now, f"gap {gap:.0f} ns < 2H = {2 * self.half_ns} ns")

    def _falling(self, transfer, now):
        sensor = transfer["sensor"]
        if not transfer["falling_ns"]:
            lead = now - transfer["start_ns"]
            if lead < T_DELAY_MIN_NS - EPSILON_NS:
                self._error(now, f"sensor {sensor}: t_DELAY {lead:.0f} ns < {T_DELAY_MIN_NS} ns")
            if abs(lead - self.half_ns) > EPSILON_NS:
                self._error(now, f"sensor {sensor}: lead {lead:.0f} ns, design figure H = "
                            f"{self.half_ns} ns")
        else:
            high = now - transfer["rising_ns"][-1]
            if high < T_SCLK_HIGH_MIN_NS - EPSILON_NS:
                self._error(now, f"sensor {sensor}: SCLK high {high:.0f} ns < "
                            f"{T_SCLK_HIGH_MIN_NS} ns")
            if abs(high - self.half_ns) > EPSILON_NS:
                self._error(now, f"sensor {sensor}: SCLK high {high:.0f} ns, design figure H")
        if len(transfer["falling_ns"]) != len(transfer["rising_ns"]):
            self._error(now, f"sensor {sensor}: two falling SCLK edges without a rising edge")
        transfer["falling_ns"].append(now)

    def _rising(self, transfer, prev, now):
        sensor = transfer["sensor"]
        falls = transfer["falling_ns"]
        if not falls or len(falls) != len(transfer["rising_ns"]) + 1:
            self._error(now, f"sensor {sensor}: rising SCLK edge without a falling edge")
        else:
            low = now - transfer["falling_ns"][-1]
            if low < T_SCLK_LOW_MIN_NS - EPSILON_NS:
                self._error(now, f"sensor {sensor}: SCLK low {low:.0f} ns < {T_SCLK_LOW_MIN_NS} ns")
            if abs(low - self.half_ns) > EPSILON_NS:
                self._error(now, f"sensor {sensor}: SCLK low {low:.0f} ns, design figure H")
        if transfer["rising_ns"]:
            period = now - transfer["rising_ns"][-1]
            if period < 1e9 / F_SCLK_MAX_HZ - EPSILON_NS:
                self._error(now, f"sensor {sensor}: SCLK period {period:.0f} ns, f_SCLK above "
                            "5 MHz")
        transfer["rising_ns"].append(now)
        index = len(transfer["rising_ns"])  # 1-based bit number
        driving = prev["oe"] == 1
        if driving:
            transfer["bits_master"].append(prev["sdo"])
            setup = now - transfer["last_data_change_ns"]
            if setup < T_SETUP_MIN_NS - EPSILON_NS:
                self._error(now, f"sensor {sensor}: bit {index}: t_SETUP {setup:.0f} ns < "
                            f"{T_SETUP_MIN_NS} ns")
            transfer["last_driven_rise_ns"] = now
        else:
            transfer["bits_master"].append(None)
        if index == 1 and driving:
            transfer["read"] = prev["sdo"] == 1
        master_bit = index <= 8 or transfer["read"] is False
        if master_bit and not driving:
            self._error(now, f"sensor {sensor}: bit {index}: master not driving SDIO at the "
                        "rising edge")
        if transfer["read"] and index > 8 and driving:
            self._error(now, f"sensor {sensor}: bit {index}: master drives SDIO in a read's "
                        "data phase")

    def _data_change(self, transfer, prev, new, now, at_falling):
        sensor = transfer["sensor"]
        master_was = prev["oe"] == 1
        master_is = new["oe"] == 1
        if master_was and transfer["last_driven_rise_ns"] is not None:
            hold = now - transfer["last_driven_rise_ns"]
            if hold < T_HOLD_MIN_NS - EPSILON_NS:
                self._error(now, f"sensor {sensor}: t_HOLD {hold:.0f} ns < {T_HOLD_MIN_NS} ns")
        if master_is and (new["sdo"] != prev["sdo"] or not master_was):
            transfer["last_data_change_ns"] = now
            if not at_falling:
                self._error(now, f"sensor {sensor}: master SDIO changes away from a falling "
                            "SCLK edge (design: data set at the falling edge)")
        if master_was and not master_is:
            transfer["oe_fall_ns"] = now
            rises = transfer["rising_ns"]
            if transfer["read"] and len(rises) == 8:
                expected = rises[7] + self.clk_period_ns
                if abs(now - expected) > EPSILON_NS:
                    self._error(now, f"sensor {sensor}: SDIO released {now - rises[7]:.0f} ns "
                                "after the 8th rising edge, design: one cycle")
            else:
                self._error(now, f"sensor {sensor}: master released SDIO after "
                            f"{len(rises)} rising edges of a "
                            f"{'read' if transfer['read'] else 'write'}")
        if master_is and not master_was:
            self._error(now, f"sensor {sensor}: master enable rose inside a transfer")

    def _finish(self, prev, new, now, sclk_edge, in_reset):
        transfer = self._current
        self._current = None
        self._last_end_ns = now
        if transfer is None:
            return
        sensor = transfer["sensor"]
        transfer["end_ns"] = now
        transfer["reset"] = in_reset
        duration = now - transfer["start_ns"]
        transfer["cycles"] = round(duration / self.clk_period_ns)
        bits = transfer["bits_master"]
        if len(bits) >= 8 and None not in bits[:8]:
            command = 0
            for bit in bits[:8]:
                command = (command << 1) | bit
            transfer["command"] = command
            transfer["rw"] = command >> 7
            transfer["mb"] = (command >> 6) & 1
            transfer["addr"] = command & 0x3F
        else:
            transfer["command"] = transfer["rw"] = transfer["mb"] = transfer["addr"] = None
        transfer["nbytes"] = max(len(bits) // 8 - 1, 0)
        data_bytes = []
        if transfer["rw"] == 0:
            for start in range(8, len(bits) - 7, 8):
                chunk = bits[start : start + 8]
                if None in chunk:
                    break
                value = 0
                for bit in chunk:
                    value = (value << 1) | bit
                data_bytes.append(value)
        transfer["wbytes"] = data_bytes
        self.transfers.append(transfer)

        if new["sclk"] != 1 or (sclk_edge and not in_reset):
            self._error(now, f"sensor {sensor}: SCLK edge or SCLK low when nCS rises")
        if new["oe"] != 0:
            self._error(now, f"sensor {sensor}: SDIO not released when nCS rises")
        if in_reset:
            return
        rises = transfer["rising_ns"]
        count = len(rises)
        if count % 8 or not 16 <= count <= 8 * (1 + MAX_DATA_BYTES):
            self._error(now, f"sensor {sensor}: {count} SCLK cycles, expected 8 x (1 + n), "
                        f"n = 1..{MAX_DATA_BYTES}")
        if rises:
            quiet = now - rises[-1]
            if quiet < T_QUIET_MIN_NS - EPSILON_NS:
                self._error(now, f"sensor {sensor}: t_QUIET {quiet:.0f} ns < {T_QUIET_MIN_NS} ns")
            if abs(quiet - 2 * self.half_ns) > EPSILON_NS:
                self._error(now, f"sensor {sensor}: last rising edge to nCS rise {quiet:.0f} ns, "
                            f"design: last high phase H + lag H = {2 * self.half_ns} ns")
        expected_cycles = self.half + count * 2 * self.half + self.half
        if abs(duration - expected_cycles * self.clk_period_ns) > EPSILON_NS:
            self._error(now, f"sensor {sensor}: nCS low {duration:.0f} ns, design: "
                        f"H + {count} x 2H + H = {expected_cycles} cycles")
        if transfer["read"] and count > 8 and transfer["oe_fall_ns"] is None:
            self._error(now, f"sensor {sensor}: read without an SDIO release")
        if transfer["rw"] is not None and transfer["nbytes"] > 1 and transfer["mb"] != 1:
            self._error(now, f"sensor {sensor}: {transfer['nbytes']} data bytes without MB")
