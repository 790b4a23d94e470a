"""Expected behaviour of one I2C sensor through the errors of the specification, section 5.

The SPI block's fault timeline (tests/accel_seq/fault_expect.py: init attempts, FAILED, the
watchdog, stuck INT and POLL, restarts, resets) extended by what section 8 adds for I2C: a
response with an error (address NACK, data NACK, BUS_STUCK) to an init access is a failed
attempt, as a readback mismatch; to a data read it gives no beat, the sequence number still
counts the granted read, the sensor re-runs init and its next beat carries FIRST. A NACK
raises the sensor's NACK event (NACK_COUNT, STATUS.NACK, IRQ NACK).

Inputs are what the bench observed on the pins: each target's transfer records (its own view
of the bus: address, bytes and acknowledges, START and STOP times) and the INT waveforms.
"""

from __future__ import annotations

from dataclasses import dataclass

import fault_expect as fe
import model
import pkg_structs

CLK_NS = model.CLK_PERIOD_NS
SYNC_STAGES = model.SYNC_STAGES

ERR_NONE = 0
ERR_ADDR_NACK = 1
ERR_DATA_NACK = 2
ERR_BUS_STUCK = 3
ERR_NAMES = {ERR_NONE: "none", ERR_ADDR_NACK: "address NACK", ERR_DATA_NACK: "data NACK",
             ERR_BUS_STUCK: "bus stuck"}

STATUS_NACK = 11  # SENSOR_STATUS [11] NACK, sticky (section 6)
POLL_PERIOD_DEFAULT_I2C = 62_500  # section 6
STUCK_WINDOW_CYCLES = 50  # sections 3 and 8, StuckWindowCycles: the stuck-INT window after a read

# Section 7: the I2C init table.
I2C_INIT_TABLE = (
    fe.TableEntry(model.REG_DATA_FORMAT, 0x0F),
    fe.TableEntry(model.REG_POWER_CTL, 0x08),
    fe.TableEntry(model.REG_BW_RATE, 0x0D),
    fe.TableEntry(model.REG_INT_ENABLE, 0x80),
)


@dataclass(frozen=True)
class I2cConfig(model.Config):
    """The I2C block's configuration in the sequencer model's terms. sclk_div is the stuck
    window the I2C top gives the reused units (section 11); the bus figures are section 4.4's
    for a line that follows the pad, and the hand-off is t_BUF plus the scheduler's one cycle
    (section 10)."""

    num_sensors: int = 2
    sclk_div: int = STUCK_WINDOW_CYCLES
    glitch_cycles: int = 8
    watchdog_cycles: int = 125_000
    fifo_depth: int = 16
    scl_low_cycles: int = 80
    scl_high_cycles: int = 45
    stretch_limit: int = 50_000

    @property
    def scl_period(self) -> int:
        return self.scl_low_cycles + self.scl_high_cycles + SYNC_STAGES

    def write_cycles(self, nbytes: int) -> int:
        return self.scl_high_cycles + (19 + 9 * nbytes) * self.scl_period

    def read_cycles(self, nbytes: int) -> int:
        return 2 * self.scl_high_cycles + (29 + 9 * nbytes) * self.scl_period

    def sample_read_cycles(self) -> int:
        return self.read_cycles(model.SAMPLE_BYTES)

    def one_byte_cycles(self) -> int:
        return max(self.write_cycles(1), self.read_cycles(1))

    def gap_cycles(self) -> int:
        return self.scl_low_cycles + 3 + 1


def config_from(values: dict) -> I2cConfig:
    """I2cConfig from a dictionary of section 3's field names (the top bench's config)."""
    fields = {name: values[name] for name in ("num_sensors", "glitch_cycles", "watchdog_cycles", "fifo_depth",
                                               "scl_low_cycles", "scl_high_cycles", "stretch_limit") if name in values}
    return I2cConfig(**fields)


# -------------------------------------------------------------------------------------------------
# Transfers as the target saw them
# -------------------------------------------------------------------------------------------------


def target_transactions_err(target, stuck_ends=()):
    """Every transfer addressed to this target (device address + W with its address), in the
    sequencer model's form (rw, mb, addr, data, start_ns, end_ns, complete) with the response
    error the engine must have given:

    - the write address or the read address not acknowledged: address NACK;
    - the register byte or a write data byte not acknowledged: data NACK;
    - no STOP (the record closed by the bench after a stuck bus, or open): bus stuck, unless the
      bench marked the record cut by a reset (record["cut"], at record["cut_ns"]).

    stuck_ends: times (ns) of the BUS_STUCK decisions the bench saw, used as the end of the
    transfer they ended. rw and addr are None where the wire did not get that far.
    """
    transactions = []
    for record in target.transfers:
        if record is target.current:
            continue  # still on the bus: judged once it has ended
        segments = record["segments"]
        if not segments or segments[0]["address"] != target.address or segments[0]["read"]:
            continue
        write = segments[0]
        received = write["received"]
        register = received[0][0] if received else None
        rw = None
        data = []
        err = ERR_NONE
        if not write["acked"]:
            err = ERR_ADDR_NACK
        elif any(not acked for _, acked in received):
            err = ERR_DATA_NACK
            rw = 0 if len(received) > 1 else None
        elif len(segments) == 1:
            # A write, unless the transfer ended (stuck or cut) before it was told apart from
            # a read's first part: a data byte after the register byte makes it a write.
            ended = record["stopped"]
            rw = 0 if ended or len(received) > 1 else None
            data = [value for value, _ in received[1:]]
        else:
            rw = 1
            read = segments[1]
            if not read["acked"] or read["address"] != target.address or not read["read"]:
                err = ERR_ADDR_NACK
            else:
                data = list(read["sent"])
                acks = read["master_acks"]
                if record["stopped"] and acks != [True] * (len(data) - 1) + [False]:
                    err = None  # the master acknowledged wrongly: no response form fits
        end_ps = record.get("end_ps")
        start_ns = record["start_ps"] / 1000
        if record.get("cut"):
            end_ns = record["cut_ns"]
        elif not record["stopped"]:
            err = ERR_BUS_STUCK if err == ERR_NONE else err
            later = [t for t in stuck_ends if t >= start_ns]
            end_ns = later[0] if later else None
        else:
            end_ns = end_ps / 1000 if end_ps is not None else None
        complete = bool(record["stopped"]) and err == ERR_NONE and bool(data)
        transactions.append(
            dict(
                rw=rw,
                mb=1 if len(data) > 1 else 0,
                addr=register,
                data=data,
                start_ns=start_ns,
                end_ns=end_ns if end_ns is not None else start_ns,
                complete=complete,
                err=err,
                cut=bool(record.get("cut")),
                bits=None,
            )
        )
    return transactions


def monitor_transactions(monitor, address):
    """Transfers to a device address no target answers, from the bus monitor's decode, in the
    form of target_transactions_err: each one an address NACK (the floating SDA of section 5)."""
    transactions = []
    for transfer in monitor.transfers:
        segments = transfer["segments"]
        if not segments or segments[0]["address"] != address or segments[0]["read"]:
            continue
        if not transfer["stopped"] or segments[0]["address_ack"]:
            err = None  # a STOP must follow the unacknowledged address at once
        else:
            err = ERR_ADDR_NACK
        start_ns = transfer["start_ps"] / 1000
        end_ps = transfer.get("end_ps")
        transactions.append(
            dict(rw=None, mb=0, addr=None, data=[], start_ns=start_ns,
                 end_ns=end_ps / 1000 if end_ps is not None else start_ns, complete=False, err=err,
                 cut=False, bits=None)
        )
    return transactions


def describe(transaction) -> str:
    data = " ".join(f"{value:02X}" for value in transaction.get("data", []))
    addr = transaction.get("addr")
    addr_text = "--" if addr is None else f"0x{addr:02X}"
    err = transaction.get("err")
    return (
        f"rw={transaction.get('rw')} addr={addr_text} data=[{data}] err={ERR_NAMES.get(err, err)}"
        f" ({transaction.get('start_ns', 0):.0f}..{transaction.get('end_ns', 0):.0f} ns)"
    )


# -------------------------------------------------------------------------------------------------
# The timeline
# -------------------------------------------------------------------------------------------------


class I2cSensorTimeline(fe.SensorTimeline):
    """fe.SensorTimeline with section 8's response errors. Events added: "nack" (one per
    NACKed transfer) and "bus_stuck" (one per BUS_STUCK response to this sensor's access)."""

    def __init__(self, sensor, cfg: I2cConfig, timebase, table=I2C_INIT_TABLE,
                 poll_period=POLL_PERIOD_DEFAULT_I2C, **kwargs):
        super().__init__(sensor, cfg, timebase, table=table, poll_period=poll_period, **kwargs)
        self.failed_reads: list[dict] = []

    def _error_event(self, transaction):
        end = transaction["end_ns"]
        err = transaction["err"]
        if err in (ERR_ADDR_NACK, ERR_DATA_NACK):
            self.events.append(("nack", end))
        elif err == ERR_BUS_STUCK:
            self.events.append(("bus_stuck", end))

    def _unfit(self, transaction) -> bool:
        """A transfer that no response of section 4.7 describes (a wrong master ACK, a
        transfer to an absent address that did not stop at once): an error of the design."""
        if transaction.get("err", ERR_NONE) is None:
            self._error(transaction["start_ns"], f"no response form fits {describe(transaction)}")
            self.broken = True
            return True
        return False

    def _init_transaction(self, transaction, cut):
        if self._unfit(transaction):
            return
        err = transaction.get("err", ERR_NONE)
        if cut or err == ERR_NONE:
            super()._init_transaction(transaction, cut)
            return
        start = transaction["start_ns"]
        if not self.init_first_seen:
            self.init_first_seen = True
            self._check_init_start(start)
        entry = self.entries[self.entry_index]
        want_rw = 0 if self.phase_write else 1
        what = (
            f"init attempt {self.attempts + 1} entry {self.entry_index}"
            f" ({'write' if self.phase_write else 'readback'} of 0x{entry.addr:02X})"
        )
        # As far as the wire got: direction, register and the write's data byte.
        if transaction.get("rw") not in (None, want_rw) or transaction.get("addr") not in (None, entry.addr):
            self._error(start, f"{what} expected, got {describe(transaction)}")
            self.broken = True
            return
        end = transaction["end_ns"]
        self._error_event(transaction)
        self._set_attempts(end, self.attempts + 1)
        self.entry_index = 0
        self.phase_write = True
        if self.attempts >= fe.INIT_ATTEMPTS:
            self.events.append(("failed", end))
            self._set_state(end, pkg_structs.STATE_FAILED)

    def _data_transaction(self, transaction, cut):
        if self._unfit(transaction):
            return
        err = transaction.get("err", ERR_NONE)
        if cut or err == ERR_NONE:
            super()._data_transaction(transaction, cut)
            return
        start = transaction["start_ns"]
        self._take_close_request(start - CLK_NS)
        if transaction.get("rw") not in (None, 1) or transaction.get("addr") not in (None, model.REG_DATAX0):
            self._error(start, f"DATA read of 0x32 expected, got {describe(transaction)}")
            self.broken = True
            return
        if self.pending is None:
            self._error(start, f"DATA read in {fe.STATE_NAMES[self.state]} without a pending data-ready or poll")
            self.broken = True
            return
        end = transaction["end_ns"]
        self.pending = None
        self.seq += 1
        self.grants.append(start)
        self.failed_reads.append(transaction)
        self._error_event(transaction)
        self.watchdog_ns = None
        if self.poll is not None:
            self.poll_segments[self.poll["segment"]].end_ns = end
        self.poll = None
        self._enter_init(end, ERR_NAMES[err])

    def _check_init_start(self, start):
        reason, since = self.init_reason
        if reason in (ERR_NAMES[ERR_ADDR_NACK], ERR_NAMES[ERR_DATA_NACK], ERR_NAMES[ERR_BUS_STUCK]):
            wait = self.ns(fe.bus_wait_cycles(self.cfg))
            if start > since + wait:
                self._error(start, f"init restarted {(start - since) / CLK_NS:.0f} cycles after the {reason}")
            return
        super()._check_init_start(start)

    def status_word(self, time_ns, cleared_ns=None, margin_cycles=fe.EVENT_MARGIN_CYCLES):
        cleared_ns = cleared_ns or {}
        word = super().status_word(time_ns, cleared_ns, margin_cycles)
        start = cleared_ns.get(STATUS_NACK, -1.0)
        if any(name == "nack" and start < when <= time_ns for name, when in self.events):
            word |= 1 << STATUS_NACK
        return word


def status_text(word: int) -> str:
    text = fe.status_text(word & ~(1 << STATUS_NACK))
    return text + (" NACK" if word >> STATUS_NACK & 1 else "")
