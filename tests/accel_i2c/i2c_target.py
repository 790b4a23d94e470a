"""ADXL345 I2C target model on the bench's open-drain bus, with fault injection. Written from
the ADXL345 data sheet (I2C section, I2C timing table, register map) and the I2C-bus
specification (START, repeated START, STOP, ACK in the ninth clock).
"""

from __future__ import annotations

import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Timer

from i2c_bus import now_ns, now_ps

ADDR_ALT_LOW = 0x53
ADDR_ALT_HIGH = 0x1D

REG_COUNT = 64
REG_DEVID = 0x00
REG_BW_RATE = 0x2C
REG_POWER_CTL = 0x2D
REG_INT_ENABLE = 0x2E
REG_INT_SOURCE = 0x30
REG_DATA_FORMAT = 0x31
REG_DATAX0 = 0x32
REG_DATAZ1 = 0x37
REG_FIFO_STATUS = 0x39
DEVID_VALUE = 0xE5
BW_RATE_RESET = 0x0A
INT_DATA_READY = 0x80
POWER_CTL_MEASURE = 0x08

# Registers whose writes the part ignores: DEVID, INT_SOURCE, the data and FIFO status.
READ_ONLY_REGS = frozenset([REG_DEVID, REG_INT_SOURCE, REG_FIFO_STATUS] + list(range(0x32, 0x38)))
DATA_REGS = frozenset(range(REG_DATAX0, REG_DATAZ1 + 1))

# ADXL345 data sheet, I2C timing table, note on a transmitter's output hold: at least 300 ns
# after SCL falls; the upper end stays under t_HD;DAT 0.9 us with a 300 ns rise time added.
HOLD_NS = (300, 500)
STRETCH_PULL_NS = (5, 100)  # a stretching target pulls SCL soon after it falls

IDLE = "idle"
ADDRESS = "address"
ACK_ADDRESS = "ack_address"
RECEIVE = "receive"
ACK_RECEIVE = "ack_receive"
TRANSMIT = "transmit"
MASTER_ACK = "master_ack"
IGNORE = "ignore"


@dataclass
class Sample:
    """One data-ready sample the target's data-ready generator produced."""

    bytes6: list
    int_rise_ns: float | None  # None: INT was already high (the last sample was not read)
    read_ns: float | None = None
    read_bytes: list | None = None


def power_on_registers():
    """ADXL345 data sheet, register map: DEVID 0xE5, BW_RATE 0x0A, every other register 0."""
    registers = [0] * REG_COUNT
    registers[REG_DEVID] = DEVID_VALUE
    registers[REG_BW_RATE] = BW_RATE_RESET
    return registers


class Adxl345I2cTarget:
    """One ADXL345 on the bus: 7-bit address 0x53 (ALT ADDRESS low) or 0x1D (high), single- and
    multiple-byte writes and reads, the register pointer stepping after each byte of a
    multiple-byte access, DATA_READY on INT until the burst has read the data registers. It
    reacts only to the pin levels: it samples SDA at each rising SCL and changes its own
    pull-down a hold time after each falling SCL (at least 300 ns, the I2C timing
    table's note on a transmitter's output hold).

    Faults (attributes, changeable at any time):
      nack_address        do not acknowledge the device address (either direction)
      nack_read_address   acknowledge address + W but not address + R
      nack_byte           index of the byte after address + W not acknowledged
                          (0 register byte, 1.. write data bytes); None: acknowledge all
      all_ones            every byte sent reads 0xFF (the target stays off SDA)
      corrupt             {register: xor mask} applied to every read of that register
      stretch_ns          SCL held low this long after each selected falling SCL edge
                          (None: no stretching; float('inf'): until release_scl())
      stretch_clocks      set of falling-edge indices inside a transfer (1 = the first fall
                          after START) that are stretched; None: every one
      sda_stuck           SDA pulled low without end (set_sda_stuck)
      hold_sda_falls      SDA pulled low until this many more SCL falls have passed

    Option: hold_through_restart (default False) holds the data registers from the acknowledge of
    address + W of a transfer, through its repeated START, to the STOP (a part that takes the
    whole combined transfer as its multiple-byte read); by default the hold starts at the
    acknowledge of address + R.
    """

    def __init__(self, bus, address, name="target", seed=0, int_pin=None, int_set=None):
        # INT goes to int_pin (a handle, written at once) or through int_set(level), which
        # returns the time in ns at which the change reaches the pin (a top-level bench's
        # asynchronous arrival).
        self.bus = bus
        self.address = address
        self.name = name
        self.rng = random.Random(seed)
        self.int_pin = int_pin
        self.int_set = int_set
        self.regs = power_on_registers()
        self.nack_address = False
        self.nack_read_address = False
        self.nack_byte = None
        self.all_ones = False
        self.corrupt: dict[int, int] = {}
        self.stretch_ns = None
        self.stretch_clocks = None
        self.sda_stuck = False
        self.hold_sda_falls = 0
        self.hold_sda_active = False
        self.hold_sda_freed_after = None
        self.hold_through_restart = False
        # Protocol state.
        self.phase = IDLE
        self.bits = 0
        self.shift = 0
        self.read = False
        self.pointer = 0
        self.rx_index = 0
        self.tx_byte = 0
        self.falls = 0
        self.sda_low_wanted = False
        self._sda_generation = 0
        self._scl_generation = 0
        self.stretching = False
        self.int_level = 0
        self._read_data_regs = set()
        # Data-ready generator (start_data_ready): samples as the part produced them.
        self.samples: list[Sample] = []
        self._data_ready_task = None
        self._sample_source = None
        self._deferred_sample = None
        self.addressed = False  # between this target's address ACK and the STOP or Sr
        self.holding_through_restart = False  # hold_through_restart: from Sr to the STOP
        # Records.
        self.transfers: list[dict] = []
        self.writes: list[tuple[int, int]] = []
        self.current = None
        self.stretches = 0
        bus.listen(self._wire_changed)

    # ------------------------------------------------------------------------------------------
    # Test controls

    def set_sda_stuck(self, stuck: bool):
        self.sda_stuck = bool(stuck)
        self._apply_sda()

    def hold_sda_for_falls(self, falls: int):
        """Pull SDA low now and release it a hold time after the falls-th next SCL fall."""
        self.hold_sda_falls = falls
        self.hold_sda_active = falls > 0
        self.hold_sda_freed_after = None
        self._apply_sda()

    def release_scl(self):
        self._scl_generation += 1
        self.stretching = False
        self.bus.scl.pull(self.name, False)

    def new_sample(self, values):
        """Load six data bytes into DATAX0..DATAZ1 and raise INT (DATA_READY); returns the time
        the INT change reaches the pin."""
        for offset, value in enumerate(values):
            self.regs[REG_DATAX0 + offset] = value & 0xFF
        self._read_data_regs = set()
        self.regs[REG_INT_SOURCE] |= INT_DATA_READY
        return self._set_int(1)

    def start_data_ready(self, period_ns, phase_ns=0, sample_source=None):
        """Produce a sample every period_ns from phase_ns on, while POWER_CTL measures and
        INT_ENABLE enables DATA_READY (ADXL345 data sheet, register map). A sample that comes
        while the master reads this target waits for the STOP: the part holds its data
        registers during a multiple-byte read. Each sample is kept in samples."""
        self.stop_data_ready()
        self._sample_source = sample_source
        self._data_ready_task = cocotb.start_soon(self._data_ready_loop(period_ns, phase_ns))

    def stop_data_ready(self):
        if self._data_ready_task is not None:
            self._data_ready_task.cancel()
            self._data_ready_task = None
        self._deferred_sample = None

    def data_ready_enabled(self):
        return bool(self.regs[REG_POWER_CTL] & POWER_CTL_MEASURE) and bool(
            self.regs[REG_INT_ENABLE] & INT_DATA_READY
        )

    def _next_sample(self):
        if self._sample_source is not None:
            values = list(self._sample_source())
        else:
            values = [self.rng.randrange(256) for _ in range(len(DATA_REGS))]
        if len(values) != len(DATA_REGS) or any(not 0 <= value <= 255 for value in values):
            raise ValueError(f"{self.name}: a sample is six bytes, got {values}")
        return values

    async def _data_ready_loop(self, period_ns, phase_ns):
        if phase_ns > 0:
            await Timer(phase_ns, unit="ns")
        while True:
            if self.data_ready_enabled():
                self.produce_sample(self._next_sample())
            await Timer(period_ns, unit="ns")

    def produce_sample(self, values):
        """A sample taken now, as the data-ready generator takes them: while the master reads
        this target the part holds its data registers and loads the sample at the STOP (the
        newest sample wins); otherwise at once. Returns True when the sample was held."""
        if self.addressed or self.holding_through_restart:
            self._deferred_sample = list(values)
            return True
        self.load_sample(values)
        return False

    def load_sample(self, values):
        """A sample now, recorded in samples as the generator's are; returns the time the
        INT change reaches the pin."""
        was_low = not self.int_level
        arrival = self.new_sample(values)
        self.samples.append(Sample(bytes6=list(values), int_rise_ns=arrival if was_low else None))
        return arrival


    def close_record(self):
        """The bench's word that the master gave the transfer up (reset, a stuck bus): the
        next START opens a new record and restarts the clock count. The bus state is kept;
        the hold through a repeated START ends with the transfer it was for."""
        if self.current is not None:
            self.current["abandoned"] = True
        self.current = None
        self._end_restart_hold()

    def driving_sda_low(self) -> bool:
        return self.bus.sda.pulled_by(self.name)

    def transmitting(self) -> bool:
        return self.phase in (TRANSMIT, MASTER_ACK)

    # ------------------------------------------------------------------------------------------
    # Pins

    def _set_int(self, level):
        self.int_level = level
        if self.int_set is not None:
            return self.int_set(level)
        if self.int_pin is not None:
            self.int_pin.value = level
        return now_ns()

    def _apply_sda(self):
        low = self.sda_low_wanted or self.sda_stuck or self.hold_sda_active
        self.bus.sda.pull(self.name, low)

    def _drive_later(self, low: bool):
        """Set the target's own SDA drive a hold time from now (after a falling SCL)."""
        self._sda_generation += 1
        generation = self._sda_generation
        delay_ps = self.rng.randint(HOLD_NS[0] * 1000, HOLD_NS[1] * 1000)
        cocotb.start_soon(self._drive_at(low, delay_ps, generation))

    async def _drive_at(self, low, delay_ps, generation):
        await Timer(delay_ps, unit="ps")
        if generation != self._sda_generation:
            return
        self.sda_low_wanted = low
        self._apply_sda()

    def _release_now(self):
        self._sda_generation += 1
        self.sda_low_wanted = False
        self._apply_sda()

    async def _end_hold(self):
        await Timer(self.rng.randint(HOLD_NS[0] * 1000, HOLD_NS[1] * 1000), unit="ps")
        self.hold_sda_active = False
        self.hold_sda_freed_after = self.falls
        self._apply_sda()

    async def _stretch(self, generation, fall_ps):
        await Timer(self.rng.randint(*STRETCH_PULL_NS), unit="ns")
        if generation != self._scl_generation:
            return
        self.stretching = True
        self.stretches += 1
        self.bus.scl.pull(self.name, True)
        if self.stretch_ns == float("inf"):
            return
        end_ps = fall_ps + int(self.stretch_ns * 1000)
        wait = end_ps - now_ps()
        if wait > 0:
            await Timer(wait, unit="ps")
        if generation != self._scl_generation:
            return
        self.stretching = False
        self.bus.scl.pull(self.name, False)

    # ------------------------------------------------------------------------------------------
    # Protocol

    def _wire_changed(self, line, level, time_ps):
        scl, sda = self.bus.levels()
        if line == "sda" and scl == 1:
            if level == 0:
                self._start()
            else:
                self._stop()
        elif line == "scl":
            if level == 1:
                self._scl_rise(sda)
            else:
                self._scl_fall(time_ps)

    def _start(self):
        repeated = self.current is not None
        self._end_transfer(repeated=repeated)
        # A START resets the interface: whatever the target was about to send is dropped (a
        # drive that lands after SCL rose again, when a reset cut the clock short, makes one).
        self._release_now()
        self.phase = ADDRESS
        self.bits = 0
        self.shift = 0
        if not repeated:
            # Clocks are counted from the START; a repeated START goes on counting.
            self.falls = 0
            self.current = {"segments": [], "stopped": False, "start_ps": now_ps(), "end_ps": None}
            self.transfers.append(self.current)

    def _stop(self):
        self._end_transfer(repeated=False)
        self.phase = IDLE
        if self.current is not None:
            self.current["stopped"] = True
            self.current["end_ps"] = now_ps()
        self.current = None
        # A STOP with the target still driving would be a broken bus: release anyway.
        self._release_now()

    def _end_transfer(self, repeated):
        # DATA_READY clears once the burst has read every data register (STOP or Sr ends it).
        burst_read = self._read_data_regs >= DATA_REGS
        if burst_read and self.int_level:
            self.regs[REG_INT_SOURCE] &= ~INT_DATA_READY
            self._set_int(0)
        if burst_read and self.samples and self.samples[-1].read_ns is None:
            # Only the sample in the registers is read; an older unread one was overrun.
            segment = self._segment()
            self.samples[-1].read_ns = now_ns()
            self.samples[-1].read_bytes = list(segment["sent"]) if segment else None
        self._read_data_regs = set()
        was_addressed = self.addressed
        self.addressed = False
        if repeated and self.hold_through_restart and was_addressed:
            self.holding_through_restart = True
            return
        self._end_restart_hold()

    def _end_restart_hold(self):
        """The hold through a repeated START is over; a sample held meanwhile loads now unless
        the target is still addressed (then at the STOP or START that ends the transfer)."""
        self.holding_through_restart = False
        if self._deferred_sample is not None and not self.addressed:
            values = self._deferred_sample
            self._deferred_sample = None
            self.load_sample(values)

    def _segment(self):
        return self.current["segments"][-1] if self.current and self.current["segments"] else None

    def _scl_rise(self, sda):
        if self.phase in (ADDRESS, RECEIVE):
            if self.bits < 8:
                self.shift = ((self.shift << 1) | sda) & 0xFF
                self.bits += 1
        elif self.phase == MASTER_ACK:
            self.master_acked = sda == 0
            segment = self._segment()
            if segment is not None:
                segment["master_acks"].append(self.master_acked)

    def _scl_fall(self, fall_ps):
        self.falls += 1
        if self.hold_sda_falls > 0:
            self.hold_sda_falls -= 1
            if self.hold_sda_falls == 0:
                cocotb.start_soon(self._end_hold())
        if self.stretch_ns is not None and self.phase != IDLE:
            if self.stretch_clocks is None or self.falls in self.stretch_clocks:
                self._scl_generation += 1
                cocotb.start_soon(self._stretch(self._scl_generation, fall_ps))
        if self.phase == ADDRESS and self.bits == 8:
            self._address_done()
        elif self.phase == RECEIVE and self.bits == 8:
            self._byte_received()
        elif self.phase == ACK_ADDRESS:
            if self.read:
                self.phase = TRANSMIT
                self._load_byte()
                self._send_bit()
            else:
                self.phase = RECEIVE
                self.bits = 0
                self.shift = 0
                self._drive_later(False)
        elif self.phase == ACK_RECEIVE:
            self.phase = RECEIVE
            self.bits = 0
            self.shift = 0
            self._drive_later(False)
        elif self.phase == TRANSMIT:
            if self.bits < 8:
                self._send_bit()
            else:
                self.phase = MASTER_ACK
                self._drive_later(False)
        elif self.phase == MASTER_ACK:
            if self.master_acked:
                self.pointer = (self.pointer + 1) % REG_COUNT
                self.phase = TRANSMIT
                self._load_byte()
                self._send_bit()
            else:
                self.phase = IGNORE
                self._drive_later(False)

    def _address_done(self):
        address = self.shift >> 1
        self.read = bool(self.shift & 1)
        acked = address == self.address and not self.nack_address
        if acked and self.read and self.nack_read_address:
            acked = False
        self.current["segments"].append(
            {
                "address": address,
                "read": self.read,
                "acked": acked,
                "received": [],
                "sent": [],
                "master_acks": [],
            }
        )
        if not acked:
            self.phase = IGNORE
            return
        self.addressed = True
        self.phase = ACK_ADDRESS
        self.rx_index = 0
        self._drive_later(True)

    def _byte_received(self):
        value = self.shift
        index = self.rx_index
        self.rx_index += 1
        acked = self.nack_byte is None or index != self.nack_byte
        segment = self._segment()
        segment["received"].append((value, acked))
        if not acked:
            self.phase = IGNORE
            return
        if index == 0:
            self.pointer = value % REG_COUNT
        else:
            if self.pointer not in READ_ONLY_REGS:
                self.regs[self.pointer] = value
            self.writes.append((self.pointer, value))
            self.pointer = (self.pointer + 1) % REG_COUNT
        self.phase = ACK_RECEIVE
        self._drive_later(True)

    def _load_byte(self):
        if self.all_ones:
            value = 0xFF
        else:
            value = self.regs[self.pointer] ^ self.corrupt.get(self.pointer, 0)
        if self.pointer in DATA_REGS:
            self._read_data_regs.add(self.pointer)
        self.tx_byte = value
        self.bits = 0
        segment = self._segment()
        if segment is not None:
            segment["sent"].append(value)

    def _send_bit(self):
        bit = (self.tx_byte >> (7 - self.bits)) & 1
        self.bits += 1
        self._drive_later(bit == 0)
