"""Plant model of the SPI side of ADXL345-class sensors on the shared 3-wire bus.

Written from the ADXL345 data sheet (SPI section, SPI timing table, register map) and the
block specification, sections 4 and 14: SPI mode 3, command byte decoded on rising SCLK,
auto-increment under MB, 4-wire mode until DATA_FORMAT.SPI is set, read data driven t_SDO
after each falling SCLK edge, SDIO released t_DIS after nCS rises, data-ready on INT.
"""

from __future__ import annotations

import random
import zlib
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly, Timer

# ADXL345 data sheet, SPI timing table (worst case figures).
T_SDO_NS = 40  # SCLK falling edge to output data valid
T_DIS_NS = 10  # nCS rising edge to SDIO released
# The read bit appears this much inside t_SDO: 40 ns after a falling SCLK edge is a rising
# clk_i edge at 50 MHz, and a pin that changes in the same simulator step as the sampling
# edge is a race between the synchronizer flop and its delay check.
EDGE_GUARD_NS = 0.001

REG_COUNT = 64
REG_DEVID = 0x00
REG_BW_RATE = 0x2C
REG_POWER_CTL = 0x2D
REG_INT_ENABLE = 0x2E
REG_INT_SOURCE = 0x30
REG_DATA_FORMAT = 0x31
REG_DATAX0 = 0x32
REG_DATAZ1 = 0x37

DEVID_VALUE = 0xE5
BW_RATE_RESET = 0x0A
DATA_FORMAT_SPI = 0x40  # 1: 3-wire SPI
POWER_CTL_MEASURE = 0x08
INT_DATA_READY = 0x80  # INT_ENABLE and INT_SOURCE bit

# Registers whose writes the part ignores: DEVID, INT_SOURCE and the data and FIFO status.
READ_ONLY_REGS = frozenset([REG_DEVID, REG_INT_SOURCE] + list(range(0x32, 0x3A)))
# Bits the registers of the init table implement (ADXL345 data sheet, register definitions):
# DATA_FORMAT bit 4, POWER_CTL bits 7:6 and BW_RATE bits 7:5 read zero. A plant built with
# implemented_bits_only keeps only these bits of a write to them.
IMPLEMENTED_BITS = {REG_DATA_FORMAT: 0xEF, REG_POWER_CTL: 0x3F, REG_BW_RATE: 0x1F, REG_INT_ENABLE: 0xFF}
DATA_REGS = tuple(range(REG_DATAX0, REG_DATAZ1 + 1))


def sim_ns() -> float:
    """Current simulation time in ns."""
    return get_sim_time("ns")


def sim_ps() -> int:
    """Current simulation time in ps (the simulator's precision)."""
    return int(get_sim_time("ps"))


class RandomArrival:
    """Seeded random arrival times of asynchronous pin changes, never on a rising clock edge.

    The bench's clock has its rising edges at first_edge_ns + k * clk_period_ns. A pin
    change asked for in the cycle that starts at edge k (a request exactly at an edge
    belongs to the cycle it starts) lands in cycle k + 1, at a phase drawn uniformly from
    the picoseconds strictly between its two edges. Every change is one cycle late and its
    phase is random, while the number of edges between two changes stays what the
    requester meant, so a pulse of n cycles is still sampled high at n edges.
    """

    def __init__(self, rng, clk_period_ns, first_edge_ns):
        self.rng = rng
        self.period_ps = int(round(clk_period_ns * 1000))
        self.first_edge_ps = int(round(first_edge_ns * 1000))

    def on_edge(self, time_ps: int) -> bool:
        return (time_ps - self.first_edge_ps) % self.period_ps == 0

    def landing_ps(self, request_ps: int, after_ps: int | None = None) -> int:
        """Arrival of a change asked for at request_ps; after_ps: the last arrival already
        scheduled on the same pin, which this one must not overtake."""
        cycle = (request_ps - self.first_edge_ps) // self.period_ps
        start = self.first_edge_ps + (cycle + 1) * self.period_ps
        low, high = 1, self.period_ps - 1
        if after_ps is not None and after_ps >= start + low:
            if after_ps - start >= high:
                return after_ps  # no picosecond left in the cycle: lands with the last one
            low = after_ps - start + 1
        return start + self.rng.randint(low, high)

    def delay_within_ps(self, now_ps: int, max_ps: int) -> int:
        """A delay of 1 .. max_ps ps from now_ps whose end is not on a rising clock edge."""
        while True:
            delay = self.rng.randint(1, max_ps)
            if not self.on_edge(now_ps + delay):
                return delay


async def _watch_one(signal, callback, last_step):
    while True:
        await signal.value_change
        await ReadOnly()
        step = get_sim_time()
        if last_step[0] != step:
            last_step[0] = step
            callback()


def watch_signals(signals, callback):
    """Call callback() once in the read-only phase of every time step in which one or more
    of signals changed, when every signal of that step has settled. Returns the tasks."""
    last_step = [None]
    return [cocotb.start_soon(_watch_one(signal, callback, last_step)) for signal in signals]


def read_bit(handle, bit=None):
    """Value of a 1-bit handle, or of one bit of a vector handle; None if not 0 or 1."""
    value = handle.value
    if not value.is_resolvable:
        if bit is None:
            return None
        text = str(value)
        char = text[len(text) - 1 - bit]
        return int(char) if char in "01" else None
    number = int(value)
    return number if bit is None else (number >> bit) & 1


class IntLines:
    """Drives a multi-bit INT input vector (e.g. dut.int_i) one bit at a time.

    Each pin change writes the whole vector. Without `arrival` a change reaches the pin at
    once; with a RandomArrival it lands at the time that object draws (one cycle later, at
    a random phase), in order per pin. get() is the level last asked for, pin() the level on
    the pin; set() returns the time at which the change reaches (or reached) the pin.
    landed(index, level, time_ns) is called as each change reaches the pin.
    """

    def __init__(self, handle, width, arrival=None):
        self.handle = handle
        self.width = width
        self.level = 0
        self.pin_level = 0
        self.arrival = arrival
        self._last_landing_ps = [None] * width
        self._queues = [deque() for _ in range(width)]
        self._workers = [None] * width
        self.handle.value = 0

    def set(self, index, level):
        if not 0 <= index < self.width:
            raise IndexError(f"INT line {index} outside 0..{self.width - 1}")
        level = 1 if level else 0
        changed = self.get(index) != level
        if level:
            self.level |= 1 << index
        else:
            self.level &= ~(1 << index)
        if self.arrival is None:
            self._apply(index, level)
            return sim_ns()
        if not changed:
            last = self._last_landing_ps[index]
            return sim_ns() if last is None else max(last, sim_ps()) / 1000
        landing = self.arrival.landing_ps(sim_ps(), self._last_landing_ps[index])
        self._last_landing_ps[index] = landing
        self._queues[index].append((landing, level))
        if self._workers[index] is None:
            self._workers[index] = cocotb.start_soon(self._deliver(index))
        return landing / 1000

    async def _deliver(self, index):
        queue = self._queues[index]
        while queue:
            landing, level = queue[0]
            wait = landing - sim_ps()
            if wait > 0:
                await Timer(wait, unit="ps")
            queue.popleft()
            self._apply(index, level)
        self._workers[index] = None

    def _apply(self, index, level):
        if level:
            self.pin_level |= 1 << index
        else:
            self.pin_level &= ~(1 << index)
        self.handle.value = self.pin_level
        self.landed(index, level, sim_ns())

    def landed(self, index, level, time_ns):
        """Called when a change reaches the pin."""

    def get(self, index):
        return (self.level >> index) & 1

    def pin(self, index):
        return (self.pin_level >> index) & 1


class SdioBus:
    """Resolves the shared SDIO line: the DUT driver (value, enable), every plant's driver
    and a pull-up.

    Writes the resolved value to the DUT's SDIO input handle whenever any driver changes.
    Records contention (two drivers enabled at once) in .contention (list of (time_ns, text)).
    Contention is judged once per time step, after every driver of that step has settled.

    output_delay: a RandomArrival for the plants' read data: each bit then appears a random
    1 ps .. t_SDO after the falling SCLK edge (never on a rising clock edge); without it, just
    inside t_SDO.
    """

    def __init__(self, sdio_o, sdio_oe, sdio_i, output_delay=None):
        self.sdio_o = sdio_o
        self.sdio_oe = sdio_oe
        self.sdio_i = sdio_i
        self.output_delay = output_delay
        self.contention = []
        self._names = []
        self._drivers = []  # per plant driver: [enable, value]
        self._master = (0, 1)
        self._line = 1
        self._check_pending = False
        self._started = False
        self._pins = {}

    def spi_pins(self, sclk, ncs):
        """The one watcher of an SCLK and nCS pair, shared by every plant on this bus."""
        key = (id(sclk), id(ncs))
        pins = self._pins.get(key)
        if pins is None:
            pins = _SpiPins(sclk, ncs)
            self._pins[key] = pins
        return pins

    def output_delay_ps(self) -> int:
        """Delay of a plant's read bit after the falling SCLK edge of now."""
        if self.output_delay is None:
            return int(round((T_SDO_NS - EDGE_GUARD_NS) * 1000))
        return self.output_delay.delay_within_ps(sim_ps(), int(round(T_SDO_NS * 1000)))

    def add_driver(self, name):
        """Register a plant driver; returns its id for drive()."""
        self._names.append(name)
        self._drivers.append([0, 1])
        return len(self._drivers) - 1

    def drive(self, driver_id, enable, value=1):
        """Set one plant driver: enable 1 drives value onto the line, 0 releases it."""
        self._drivers[driver_id] = [1 if enable else 0, 1 if value else 0]
        self._resolve()

    def driving(self, driver_id):
        return bool(self._drivers[driver_id][0])

    def start(self):
        self._started = True
        self._read_master()
        self._resolve()
        cocotb.start_soon(self._watch_master(self.sdio_o))
        cocotb.start_soon(self._watch_master(self.sdio_oe))

    def line(self) -> int:
        return self._line

    def master(self):
        """(enable, value) of the DUT driver as last seen."""
        return self._master

    def _read_master(self):
        enable = read_bit(self.sdio_oe)
        value = read_bit(self.sdio_o)
        # An unknown enable counts as driving, so that it shows up as contention.
        self._master = (1 if enable is None else enable, 1 if value is None else value)

    async def _watch_master(self, signal):
        while True:
            await signal.value_change
            self._read_master()
            self._resolve()

    def _resolve(self):
        drivers = [value for enable, value in self._drivers if enable]
        master_enable, master_value = self._master
        if master_enable:
            drivers.append(master_value)
        if not drivers:
            line = 1  # pull-up
        else:
            line = min(drivers)
        if len(drivers) > 1 and not self._check_pending and self._started:
            self._check_pending = True
            cocotb.start_soon(self._check_contention())
        self._line = line
        self.sdio_i.value = line

    async def _check_contention(self):
        await ReadOnly()
        self._check_pending = False
        self._read_master()
        names = [self._names[i] for i, (enable, _) in enumerate(self._drivers) if enable]
        if self._master[0]:
            names.append("master")
        if len(names) > 1:
            self.contention.append((sim_ns(), "SDIO driven by " + " and ".join(names)))


class _SpiPins:
    """Reads SCLK and the nCS vector once per changing time step and hands them to every
    plant listening (cheaper than one watcher per plant)."""

    def __init__(self, sclk, ncs):
        self.sclk = sclk
        self.ncs = ncs
        self.listeners = []
        self._started = False

    def add(self, listener):
        self.listeners.append(listener)
        if not self._started:
            self._started = True
            watch_signals([self.sclk, self.ncs], self._changed)

    def read(self):
        ncs_value = self.ncs.value
        ncs = int(ncs_value) if ncs_value.is_resolvable else None
        return read_bit(self.sclk), ncs

    def _changed(self):
        sclk, ncs = self.read()
        for listener in self.listeners:
            listener(sclk, ncs)


@dataclass
class Sample:
    """One data-ready sample generated by a plant.

    int_rise_ns: when the INT rise it caused reached the pin; None when INT was already high,
    also when the sample was held through a burst that read the one before with INT high
    (data-ready was set again as that read cleared it: no low that a clock edge could take).
    due_ns: when the sample fell due; held: it arrived while nCS was low and was loaded as nCS
    rose.
    """

    bytes6: list
    int_rise_ns: float | None
    read_ns: float | None = None
    read_bytes: list | None = None
    due_ns: float | None = None
    held: bool = False


@dataclass
class _Transfer:
    """State of the transaction in progress (nCS low)."""

    start_ns: float
    generation: int
    bits: int = 0
    shift: int = 0
    rw: int | None = None
    mb: int | None = None
    addr: int | None = None
    next_addr: int = 0
    data: list = field(default_factory=list)
    read_bytes: dict = field(default_factory=dict)  # register address -> value returned
    out_byte: int = 0
    out_addr: int = 0
    drove: bool = False


class Adxl345Plant:
    """SPI side of one ADXL345 in 3-wire mode (ADXL345 data sheet, SPI section).

    A transfer counts as aborted when nCS rises before the command byte is complete (also
    with no SCLK edge at all) or in the middle of a data byte; a partial write byte is not
    written. write_log lists every completed write byte, also those a read-only register
    ignores. transactions[i]["data"] holds the complete data bytes as seen on SDIO at the
    rising edges: for a read, what the master receives (0xFF from the pull-up while the
    plant is in 4-wire mode or floats).

    INT falls t_DIS after nCS rises at the end of a burst that read DATAZ1. A sample that
    arrives while nCS is low is held back, as the part holds its data registers during a
    burst, and loaded (INT raised) t_DIS after nCS rises. After a burst that read DATAZ1 the
    held sample sets data-ready again as the read clears it: INT falls and rises in the same
    instant, so its low lasts less than a clock cycle (the two changes land in the same cycle),
    or, with hold_int_over_burst_end, INT does not fall at all. Data-ready and set_int() ask the
    INT lines for the change at once; the lines put it on the pin then, or at a random phase
    one cycle later (IntLines with a RandomArrival). A sample's int_rise_ns is the time the
    rise reaches the pin. Read data is driven the bus's output delay after each falling
    SCLK edge.
    """

    def __init__(self, index, sclk, ncs, bus, int_lines=None, name=None, ncs_bit=None, seed=None,
                 implemented_bits_only=False):
        self.index = index
        self.sclk = sclk
        self.ncs = ncs
        self.bus = bus
        self.int_lines = int_lines
        self.name = name if name is not None else f"adxl345_{index}"
        self.ncs_bit = index if ncs_bit is None else ncs_bit
        # False: every written bit reads back; True: unimplemented bits read zero, as on the part.
        self.implemented_bits_only = implemented_bits_only
        self.regs = [0] * REG_COUNT
        self.regs[REG_DEVID] = DEVID_VALUE
        self.regs[REG_BW_RATE] = BW_RATE_RESET
        self.write_log = []
        self.transactions = []
        self.aborted = 0
        self.samples = []
        self.fault_float = False
        self.fault_stuck_int = False
        # A sample held through a burst that read DATAZ1: False, INT drops for less than a
        # cycle as nCS rises; True, INT stays high (both are what the part may show).
        self.hold_int_over_burst_end = False
        self.fault_readback = {}
        seed_value = seed if seed is not None else zlib.crc32(self.name.encode())
        self.rng = random.Random(seed_value)
        self._driver = bus.add_driver(self.name)
        self._transfer = None
        self._generation = 0
        self._int_level = 0
        self._deferred_sample = None
        self._closing = False
        self._data_ready_task = None
        self._sample_source = None
        self._started = False

    # ------------------------------------------------------------------------------------------
    # Public controls
    # ------------------------------------------------------------------------------------------

    @property
    def three_wire(self) -> bool:
        return bool(self.regs[REG_DATA_FORMAT] & DATA_FORMAT_SPI)

    @property
    def selected(self) -> bool:
        return self._transfer is not None

    @property
    def holding_sample(self) -> bool:
        """A sample arrived during the transfer in progress and waits for nCS to rise."""
        return self._deferred_sample is not None

    def start(self):
        if self._started:
            return
        self._started = True
        pins = self.bus.spi_pins(self.sclk, self.ncs)
        sclk, ncs_vector = pins.read()
        self._previous_sclk = sclk
        self._previous_ncs = None if ncs_vector is None else (ncs_vector >> self.ncs_bit) & 1
        if self._previous_ncs == 0:
            self._begin()
        pins.add(self._pins_changed)

    def set_int(self, level):
        """Ask for INT at level; returns the time the change reaches the pin."""
        self._int_level = 1 if level else 0
        if self.int_lines is not None:
            return self.int_lines.set(self.index, self._int_level)
        return sim_ns()

    @property
    def int_level(self):
        return self._int_level

    def start_data_ready(self, period_ns, phase_ns=0, sample_source=None):
        self.stop_data_ready()
        self._sample_source = sample_source
        self._data_ready_task = cocotb.start_soon(self._data_ready_loop(period_ns, phase_ns))

    def stop_data_ready(self):
        if self._data_ready_task is not None:
            self._data_ready_task.cancel()
            self._data_ready_task = None
        self._deferred_sample = None

    # ------------------------------------------------------------------------------------------
    # Data-ready
    # ------------------------------------------------------------------------------------------

    def _data_ready_enabled(self):
        return bool(self.regs[REG_POWER_CTL] & POWER_CTL_MEASURE) and bool(
            self.regs[REG_INT_ENABLE] & INT_DATA_READY
        )

    def _next_sample(self):
        if self._sample_source is not None:
            values = list(self._sample_source())
        else:
            values = [self.rng.randrange(256) for _ in DATA_REGS]
        if len(values) != len(DATA_REGS) or any(not 0 <= v <= 255 for v in values):
            raise ValueError(f"{self.name}: sample source must give six bytes, got {values}")
        return values

    async def _data_ready_loop(self, period_ns, phase_ns):
        if phase_ns > 0:
            await Timer(phase_ns, unit="ns")
        while True:
            if self._data_ready_enabled():
                values = self._next_sample()
                if self._transfer is not None or self._closing:
                    # Output registers are held while nCS is low; newest sample wins.
                    self._deferred_sample = (values, sim_ns())
                else:
                    self._load_sample(values, sim_ns())
            await Timer(period_ns, unit="ns")

    def _load_sample(self, values, due_ns, held=False, set_again=False):
        """Load a sample into the data registers and set data-ready. set_again: INT was high and the
        end of a burst that read DATAZ1 cleared it in this instant (no low that an edge takes)."""
        for offset, value in enumerate(values):
            self.regs[REG_DATAX0 + offset] = value
        self.regs[REG_INT_SOURCE] |= INT_DATA_READY
        was_low = not self._int_level
        arrival = self.set_int(1)
        rise = arrival if was_low and not set_again else None
        self.samples.append(Sample(bytes6=list(values), int_rise_ns=rise, due_ns=due_ns, held=held))

    # ------------------------------------------------------------------------------------------
    # SPI
    # ------------------------------------------------------------------------------------------

    def _pins_changed(self, sclk, ncs_vector):
        ncs = None if ncs_vector is None else (ncs_vector >> self.ncs_bit) & 1
        previous_sclk = self._previous_sclk
        previous_ncs = self._previous_ncs
        self._previous_sclk = sclk
        self._previous_ncs = ncs
        if ncs != previous_ncs:
            # An SCLK edge in the same instant as an nCS edge is not a clock for the part.
            if ncs == 0:
                self._begin()
            elif self._transfer is not None:
                self._end()
        elif ncs == 0 and self._transfer is not None and sclk != previous_sclk:
            if sclk == 1:
                self._on_rising()
            elif sclk == 0:
                self._on_falling()

    def _begin(self):
        self._generation += 1
        self._transfer = _Transfer(start_ns=sim_ns(), generation=self._generation)

    def _on_rising(self):
        transfer = self._transfer
        bit = self.bus.line()
        transfer.bits += 1
        if transfer.bits <= 8:
            transfer.shift = ((transfer.shift << 1) | bit) & 0xFF
            if transfer.bits == 8:
                command = transfer.shift
                transfer.rw = (command >> 7) & 1
                transfer.mb = (command >> 6) & 1
                transfer.addr = command & 0x3F
                transfer.next_addr = transfer.addr
                transfer.shift = 0
            return
        position = (transfer.bits - 9) % 8
        transfer.shift = ((transfer.shift << 1) | bit) & 0xFF
        if position != 7:
            return
        # A read records the byte on the line, which is what the master receives.
        transfer.data.append(transfer.shift)
        if transfer.rw == 0:
            self._write_register(transfer.next_addr, transfer.shift)
        else:
            transfer.read_bytes[transfer.out_addr] = transfer.shift
        transfer.shift = 0
        self._advance(transfer)

    def _advance(self, transfer):
        if transfer.mb:
            transfer.next_addr = (transfer.next_addr + 1) % REG_COUNT

    def _write_register(self, addr, value):
        self.write_log.append((addr, value, sim_ns()))
        if addr not in READ_ONLY_REGS:
            if self.implemented_bits_only:
                value &= IMPLEMENTED_BITS.get(addr, 0xFF)
            self.regs[addr] = value

    def _read_register(self, addr):
        value = self.regs[addr]
        remaining = self.fault_readback.get(addr, 0)
        if remaining > 0:
            self.fault_readback[addr] = remaining - 1
            value ^= 0x01
        return value

    def _on_falling(self):
        transfer = self._transfer
        if transfer.rw != 1 or transfer.bits < 8:
            return
        position = (transfer.bits - 8) % 8
        if position == 0:
            transfer.out_addr = transfer.next_addr
            transfer.out_byte = self._read_register(transfer.out_addr)
        if not self.three_wire or self.fault_float:
            return
        bit = (transfer.out_byte >> (7 - position)) & 1
        transfer.drove = True
        cocotb.start_soon(self._drive_later(transfer.generation, bit))

    async def _drive_later(self, generation, bit):
        await Timer(self.bus.output_delay_ps(), unit="ps")
        if self._transfer is not None and self._transfer.generation == generation:
            self.bus.drive(self._driver, 1, bit)

    async def _release_later(self, generation):
        await Timer(T_DIS_NS, unit="ns")
        if self._generation == generation and self._transfer is None:
            self.bus.drive(self._driver, 0)

    def _end(self):
        transfer = self._transfer
        self._transfer = None
        now = sim_ns()
        incomplete = transfer.bits < 8 or (transfer.bits - 8) % 8 != 0
        if incomplete:
            self.aborted += 1
        self.transactions.append(
            dict(
                rw=transfer.rw,
                mb=transfer.mb,
                addr=transfer.addr,
                data=list(transfer.data),
                start_ns=transfer.start_ns,
                end_ns=now,
                complete=not incomplete,
                bits=transfer.bits,
                drove=transfer.drove,
            )
        )
        if self.bus.driving(self._driver):
            cocotb.start_soon(self._release_later(transfer.generation))
        data_read = transfer.rw == 1 and REG_DATAZ1 in transfer.read_bytes
        if data_read or self._deferred_sample is not None:
            # Pins change after the read-only phase of this instant: with t_DIS, off the
            # rising clock edge at which nCS rose.
            self._closing = True
            cocotb.start_soon(self._after_burst(transfer, now, data_read))

    async def _after_burst(self, transfer, end_ns, data_read):
        await Timer(T_DIS_NS, unit="ns")
        self._closing = False
        held = self._deferred_sample
        self._deferred_sample = None
        high_before = bool(self._int_level)
        if data_read:
            keep_int = held is not None and self.hold_int_over_burst_end
            self._data_read(transfer, end_ns, keep_int=keep_int)
        if held is not None:
            values, due_ns = held
            self._load_sample(values, due_ns, held=True, set_again=data_read and high_before)

    def _data_read(self, transfer, now, keep_int=False):
        """End of a burst that read DATAZ1: data-ready clears and INT falls (keep_int: a held
        sample sets it again in this instant and INT does not fall)."""
        self.regs[REG_INT_SOURCE] &= ~INT_DATA_READY & 0xFF
        if self.samples and self.samples[-1].read_ns is None:
            # Only the sample in the registers is read; an older unread one was overrun.
            self.samples[-1].read_ns = now
            self.samples[-1].read_bytes = [
                transfer.read_bytes[addr] for addr in DATA_REGS if addr in transfer.read_bytes
            ]
        if not self.fault_stuck_int and not keep_int:
            self.set_int(0)
