"""Open-drain SCL and SDA of the I2C bench: wired AND of the master's pull-downs and the targets',
driven onto `i2c_scl_i` / `i2c_sda_i` after a delay inside the rise or fall time, never on a
rising clock edge. Every target and the monitor see these pin ("wire") levels.
"""

from __future__ import annotations

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import Timer

CLK_NS = 20
CLK_PS = CLK_NS * 1000
# The largest pin delay of a line that follows the pad within the cycle (the default).
FOLLOW_PAD_NS = 19.999


def now_ps() -> int:
    return int(get_sim_time("ps"))


def now_ns() -> float:
    return get_sim_time("ns")


def read_bit(handle):
    """Value of a 1-bit handle, or None when it is not 0 or 1."""
    value = handle.value
    if not value.is_resolvable:
        return None
    return int(value)


class OpenDrainLine:
    """One open-drain line: its pull-downs, its resolved level and the pin (wire) level.

    The line is high unless the master or some target pulls it low. A rise reaches the pin
    after a seeded random delay inside the rise time; a fall after the line's own delay
    (drawn once inside the fall time, since a driven fall does not vary from edge to edge)
    with under 1 ns of jitter. A change reversed before it lands never reaches the pin: the
    line did not cross its threshold. Each pin change carries its cause (the master, or the
    target that changed the line).

    Two settings pin the delays down where a test needs a figure exactly: set_rise_window()
    lands every rise within a given span (a rise that reads high at a chosen clock edge), and
    set_full_fall() makes every fall take the whole fall time (within its last nanosecond).
    """

    def __init__(self, name, pin, rng, clock_phase_ps, rise_ps, fall_ps):
        self.name = name
        self.pin = pin
        self.rng = rng
        self.clock_phase_ps = clock_phase_ps
        self.rise_ps = rise_ps
        self.fall_ps = fall_ps
        self.master_low = False
        self.pullers: set[str] = set()
        self.resolved = 1
        self.wire = 1
        self.wire_changed_ps = 0
        self.wire_cause = None
        self._generation = 0
        self._fall_base_ps = None
        self.rise_window_ps = None
        self.rise_window_causes = None
        self.listeners = []
        self.pin.value = 1

    def set_delays(self, rise_ps, fall_ps):
        self.rise_ps = rise_ps
        self.fall_ps = fall_ps
        self._fall_base_ps = None
        self.rise_window_ps = None
        self.rise_window_causes = None

    def set_rise_window(self, earliest_ps, latest_ps, causes=None):
        """Every rise from now on lands earliest_ps .. latest_ps after the line was let go;
        causes: only the rises these drivers cause (a set of names, "master" among them), the
        others as before (None: every rise)."""
        if not 1 <= earliest_ps <= latest_ps:
            raise ValueError(f"{self.name}: rise window {earliest_ps}..{latest_ps} ps")
        if causes is None:
            self.rise_ps = latest_ps
        self.rise_window_ps = (earliest_ps, latest_ps)
        self.rise_window_causes = None if causes is None else frozenset(causes)

    def set_full_fall(self, fall_ps):
        """Every fall from now on takes fall_ps, less under 1 ns of jitter: a driver that needs
        the whole fall time to pull the line below the input threshold."""
        if fall_ps < 1000:
            raise ValueError(f"{self.name}: a full fall of {fall_ps} ps is under 1 ns")
        self.fall_ps = fall_ps
        self._fall_base_ps = fall_ps - 999

    def set_master(self, low: bool):
        self.master_low = bool(low)
        self._update("master")

    def pull(self, who: str, low: bool):
        if low:
            self.pullers.add(who)
        else:
            self.pullers.discard(who)
        self._update(who)

    def pulled_by(self, who: str) -> bool:
        return who in self.pullers

    def _delay_ps(self, rising: bool, cause=None) -> int:
        if not rising and self._fall_base_ps is None:
            self._fall_base_ps = self.rng.randint(1, max(1, self.fall_ps - 999))
        windowed = self.rise_window_ps is not None and (
            self.rise_window_causes is None or cause in self.rise_window_causes
        )
        while True:
            if rising and windowed:
                delay = self.rng.randint(*self.rise_window_ps)
            elif rising:
                delay = self.rng.randint(1, max(1, self.rise_ps))
            else:
                delay = self._fall_base_ps + self.rng.randint(0, 999)
            if (now_ps() + delay - self.clock_phase_ps) % CLK_PS != 0:
                return delay

    def _update(self, cause):
        level = 0 if (self.master_low or self.pullers) else 1
        if level == self.resolved:
            return
        self.resolved = level
        self._generation += 1
        if level == self.wire:
            return  # reversed before it landed
        delay = self._delay_ps(level == 1, cause)
        cocotb.start_soon(self._land(level, delay, self._generation, cause))

    async def _land(self, level, delay_ps, generation, cause):
        await Timer(delay_ps, unit="ps")
        if generation != self._generation:
            return
        self.wire = level
        self.wire_cause = cause
        self.wire_changed_ps = now_ps()
        self.pin.value = level
        for listener in list(self.listeners):
            listener(self.name, level, self.wire_changed_ps)


class I2cBus:
    """SCL and SDA of one bench; rise_ns and fall_ns are the largest pin delays.

    A delay under one clock period gives "a line that follows the pad within the cycle"
    (specification, section 4.2): the master's change reaches the pin before the next edge.
    """

    def __init__(self, dut, rng, clock_phase_ps, rise_ns=FOLLOW_PAD_NS, fall_ns=FOLLOW_PAD_NS,
                 prefix=""):
        # prefix: the pins are <prefix>scl_i, <prefix>sda_i, <prefix>scl_oe_o, <prefix>sda_oe_o
        # ("" for the engine's test tops, "i2c_" for the block's top).
        self.dut = dut
        self.scl_oe = getattr(dut, f"{prefix}scl_oe_o")
        self.sda_oe = getattr(dut, f"{prefix}sda_oe_o")
        rise_ps = int(round(rise_ns * 1000))
        fall_ps = int(round(fall_ns * 1000))
        scl_pin = getattr(dut, f"{prefix}scl_i")
        sda_pin = getattr(dut, f"{prefix}sda_i")
        self.scl = OpenDrainLine("scl", scl_pin, rng, clock_phase_ps, rise_ps, fall_ps)
        self.sda = OpenDrainLine("sda", sda_pin, rng, clock_phase_ps, rise_ps, fall_ps)
        self._tasks = []

    def set_delays(self, rise_ns, fall_ns):
        for line in (self.scl, self.sda):
            line.set_delays(int(round(rise_ns * 1000)), int(round(fall_ns * 1000)))

    def listen(self, callback):
        """callback(line_name, level, time_ps) at every wire change of either line."""
        self.scl.listeners.append(callback)
        self.sda.listeners.append(callback)

    def start(self):
        """Follow the master's output enables (X counts as released: reset holds them)."""
        self.scl.set_master(read_bit(self.scl_oe) == 1)
        self.sda.set_master(read_bit(self.sda_oe) == 1)
        self._tasks = [
            cocotb.start_soon(self._follow(self.scl_oe, self.scl)),
            cocotb.start_soon(self._follow(self.sda_oe, self.sda)),
        ]

    def stop(self):
        """Stop following the master (another bench takes over the same pins)."""
        for task in self._tasks:
            task.cancel()
        self._tasks = []

    @staticmethod
    async def _follow(handle, line):
        while True:
            await handle.value_change
            line.set_master(read_bit(handle) == 1)

    def levels(self):
        return self.scl.wire, self.sda.wire
