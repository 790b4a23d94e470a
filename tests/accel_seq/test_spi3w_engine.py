"""Unit tests of the 3-wire SPI bit engine against ADXL345 plant models on the shared SDIO.

Expected values come from the specification (sections 4.1 to 4.5) and from the test's own
register model of each sensor: the command byte, the nCS-low cycle counts, the handshake
and response timing, the read bytes and the register writes. The bus monitor checks the
timing table in every test. Builds: the eight-sensor wrapper (every cocotb test) and the
default four-sensor engine.
"""

from __future__ import annotations

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer

import pkg_structs
import simrun
from plant import (
    DATA_FORMAT_SPI,
    READ_ONLY_REGS,
    REG_COUNT,
    REG_DATA_FORMAT,
    Adxl345Plant,
    SdioBus,
    read_bit,
    watch_signals,
)
from sigrok_spi import SpiTraceRecorder, decode_writes
from spi_monitor import SpiBusMonitor

CLK_NS = 20
SCLK_DIV = 12  # CFG.sclk_div default
HALF = SCLK_DIV // 2  # H
GAP_CYCLES = 2 * HALF
MAX_BYTES = pkg_structs.MAX_BURST_BYTES
NCS_LOW_SIX_BYTE_READ = 684  # specification 4.2: H + 56 x 2H + H
NCS_LOW_ONE_BYTE = 204  # specification 4.2: H + 16 x 2H + H
RESET_HOLD_CYCLES = (GAP_CYCLES, 3 * GAP_CYCLES)
# Registers with no side effect on reads or writes (THRESH_TAP .. TAP_AXES).
RW_SPAN = (0x1D, 0x2A)

ENGINE_SOURCES = [
    "rtl/accel_seq/ivory_accel_pkg.sv",
    "rtl/common/ivory_sync_cell.sv",
    "rtl/accel_seq/ivory_spi3w_engine.sv",
]
WRAPPER_N8 = "tests/accel_seq/wrappers/tb_spi3w_engine_n8.sv"


def cycles_ns(cycles):
    return cycles * CLK_NS


def ncs_low_cycles(nbytes):
    """nCS-low cycles of a transfer of nbytes data bytes (specification 4.2)."""
    return HALF + 8 * (1 + nbytes) * 2 * HALF + HALF


def command_byte(read, addr, nbytes):
    """Specification 4.1: R/W in bit 7, MB in bit 6 (set whenever more than one data byte),
    address in bits 5:0."""
    return (int(read) << 7) | (int(nbytes > 1) << 6) | addr


def now_ns():
    return get_sim_time("ns")


class EngineBench:
    """The engine with one plant per nCS, the SDIO bus, the bus monitor and a register model."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.num_sensors = len(dut.ncs_o)
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}:{name}")
        self.bus = SdioBus(dut.sdio_o, dut.sdio_oe_o, dut.sdio_i)
        self.plants = [
            Adxl345Plant(s, dut.sclk_o, dut.ncs_o, self.bus, seed=self.rng.randrange(1 << 30))
            for s in range(self.num_sensors)
        ]
        self.monitor = SpiBusMonitor(
            dut.sclk_o,
            dut.ncs_o,
            self.num_sensors,
            dut.sdio_o,
            dut.sdio_oe_o,
            self.bus,
            clk_period_ns=CLK_NS,
            sclk_div=SCLK_DIV,
            rst_n=dut.rst_ni,
            name=f"{name}: monitor",
        )
        # The test's model of every sensor's register file, independent of the plant's.
        self.model = [self._power_on_registers() for _ in range(self.num_sensors)]
        self.expected_writes = [[] for _ in range(self.num_sensors)]
        self.expected_transactions = [[] for _ in range(self.num_sensors)]
        self.expected_aborts = [0] * self.num_sensors
        self.issued = []
        self.ready_log = []
        self.rsp_valid_log = []
        self.responses = []
        self.rsp_event = Event()

    @staticmethod
    def _power_on_registers():
        # ADXL345 data sheet, register map: DEVID 0xE5, BW_RATE 0x0A, the rest 0.
        registers = [0] * REG_COUNT
        registers[0x00] = 0xE5
        registers[0x2C] = 0x0A
        return registers

    # ------------------------------------------------------------------------------------------

    async def start(self, three_wire=True):
        dut = self.dut
        # Reset and a low clock without delay: at time 0 they land before the simulator's
        # first evaluation, so no clock edge meets the random power-up state out of reset.
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        dut.req_valid_i.value = 0
        dut.req_i.value = 0
        dut.sdio_i.value = 1
        await Timer(1, unit="ns")
        Clock(dut.clk_i, CLK_NS, unit="ns").start()
        await Timer(cycles_ns(3) + CLK_NS // 2, unit="ns")
        self._check_idle("during reset")
        if three_wire:
            self.set_three_wire()
        self.bus.start()
        for plant in self.plants:
            plant.start()
        self.monitor.start()
        cocotb.start_soon(self._log_handshake())
        await Timer(cycles_ns(self.rng.randrange(2, 6)), unit="ns")
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await Timer(cycles_ns(2), unit="ns")
        await FallingEdge(dut.clk_i)

    def set_three_wire(self, sensors=None):
        """Put plants in 3-wire mode directly (DATA_FORMAT.SPI), plant and model alike."""
        for s in range(self.num_sensors) if sensors is None else sensors:
            self.plants[s].regs[REG_DATA_FORMAT] |= DATA_FORMAT_SPI
            self.model[s][REG_DATA_FORMAT] |= DATA_FORMAT_SPI

    def set_register(self, sensor, addr, value):
        self.plants[sensor].regs[addr] = value
        self.model[sensor][addr] = value

    def _check_idle(self, when):
        dut = self.dut
        sclk = read_bit(dut.sclk_o)
        ncs = dut.ncs_o.value
        oe = read_bit(dut.sdio_oe_o)
        all_high = (1 << self.num_sensors) - 1
        assert sclk == 1 and ncs.is_resolvable and int(ncs) == all_high and oe == 0, (
            f"{when}: SCLK={sclk} nCS={ncs} SDIO enable={oe}; expected SCLK high, every nCS "
            "high and the enable low"
        )

    async def _log_handshake(self):
        dut = self.dut
        await ReadOnly()
        self.ready_log.append((now_ns(), read_bit(dut.req_ready_o)))
        self.rsp_valid_log.append((now_ns(), read_bit(dut.rsp_valid_o)))
        watch_signals([dut.req_ready_o, dut.rsp_valid_o], self._handshake_changed)

    def _handshake_changed(self):
        dut = self.dut
        now = now_ns()
        ready = read_bit(dut.req_ready_o)
        valid = read_bit(dut.rsp_valid_o)
        if ready != self.ready_log[-1][1]:
            self.ready_log.append((now, ready))
        if valid != self.rsp_valid_log[-1][1]:
            self.rsp_valid_log.append((now, valid))
            if valid == 1:
                self.responses.append((now, pkg_structs.unpack("spi_rsp_t", dut.rsp_o.value)))
                self.rsp_event.set()

    # ------------------------------------------------------------------------------------------

    def _expected_read(self, sensor, addr, nbytes):
        registers = self.model[sensor]
        if not registers[REG_DATA_FORMAT] & DATA_FORMAT_SPI or self.plants[sensor].fault_float:
            return [0xFF] * nbytes  # the plant stays off SDIO: the pull-up
        step = 1 if nbytes > 1 else 0
        return [registers[(addr + i * step) % REG_COUNT] for i in range(nbytes)]

    def _apply_write(self, record, done_bytes):
        sensor = record["sensor"]
        addr = record["addr"]
        for i in range(done_bytes):
            value = record["wdata"][i]
            self.expected_writes[sensor].append((addr, value))
            if addr not in READ_ONLY_REGS:
                self.model[sensor][addr] = value
            if record["nbytes"] > 1:
                addr = (addr + 1) % REG_COUNT

    async def issue(self, sensor, read, addr, nbytes, wdata=None, hold_valid=False):
        """Present one request at a falling clock edge and hold it until accepted.

        Returns the record once the request is taken; the engine's nCS must fall at that
        clock edge. With hold_valid the caller presents the next request at once.
        """
        dut = self.dut
        if wdata is None:
            wdata = [self.rng.randrange(256) for _ in range(nbytes)] if not read else []
        padded = list(wdata) + [0] * (MAX_BYTES - len(wdata))
        if read:
            # Write bytes of a read are ignored: random ones must not matter.
            padded = [self.rng.randrange(256) for _ in range(MAX_BYTES)]
        packed = pkg_structs.pack(
            "spi_req_t",
            sensor=sensor,
            cmd=dict(read=int(read), addr=addr, nbytes=nbytes, wdata=padded),
        )
        await FallingEdge(dut.clk_i)
        dut.req_i.value = packed
        dut.req_valid_i.value = 1
        while True:
            if read_bit(dut.req_ready_o) == 1:
                await RisingEdge(dut.clk_i)
                accept = now_ns()
                break
            await dut.req_ready_o.rising_edge
            await FallingEdge(dut.clk_i)
        record = dict(
            sensor=sensor,
            read=bool(read),
            addr=addr,
            nbytes=nbytes,
            wdata=list(wdata[:nbytes]) if not read else [],
            accept_ns=accept,
            reset=False,
            bits=8 * (1 + nbytes),
        )
        if read:
            record["expected"] = self._expected_read(sensor, addr, nbytes)
        self.issued.append(record)
        if not hold_valid:
            await FallingEdge(dut.clk_i)
            dut.req_valid_i.value = 0
            # The engine holds its own copy: the request may change once accepted.
            dut.req_i.value = self.rng.randrange(1 << pkg_structs.width("spi_req_t"))
        return record

    def commit(self, record):
        """Account a transfer that runs to its end in the model."""
        if not record["read"]:
            self._apply_write(record, record["nbytes"])
        self.expected_transactions[record["sensor"]].append(
            dict(
                rw=int(record["read"]),
                mb=int(record["nbytes"] > 1),
                addr=record["addr"],
                data=list(record["expected"] if record["read"] else record["wdata"]),
                complete=True,
            )
        )

    async def transfer(self, sensor, read, addr, nbytes, wdata=None, idle_cycles=0):
        """One request, committed, then wait for its response and some idle cycles."""
        record = await self.issue(sensor, read, addr, nbytes, wdata)
        self.commit(record)
        await self.wait_responses()
        if idle_cycles:
            await Timer(cycles_ns(idle_cycles), unit="ns")
        return record

    async def release_valid(self):
        """Withdraw valid after a request issued with hold_valid (it has been accepted)."""
        await FallingEdge(self.dut.clk_i)
        self.dut.req_valid_i.value = 0

    async def wait_responses(self):
        """Wait until every committed request has answered."""
        expected = sum(1 for record in self.issued if not record["reset"])
        while len(self.responses) < expected:
            self.rsp_event.clear()
            await self.rsp_event.wait()
        await FallingEdge(self.dut.clk_i)

    async def reset_during(self, record, offset_cycles, hold_cycles=None):
        """Assert reset offset_cycles + 1/2 cycle after the transfer's nCS fall and check
        the outputs in that same instant; account what the sensor has seen."""
        dut = self.dut
        total = ncs_low_cycles(record["nbytes"])
        assert 0 <= offset_cycles < total
        target = record["accept_ns"] + cycles_ns(offset_cycles) + CLK_NS / 2
        if target > now_ns():
            await Timer(target - now_ns(), unit="ns")
        assert now_ns() == target, f"reset planned at {target:.0f} ns, now {now_ns():.0f} ns"
        record["oe_before_reset"] = read_bit(dut.sdio_oe_o)
        dut.rst_ni.value = 0
        await ReadOnly()
        self._check_idle(
            f"{now_ns():.0f} ns, reset asserted {offset_cycles}.5 cycles into a "
            f"{'read' if record['read'] else 'write'} of {record['nbytes']} bytes"
        )
        # Rising SCLK edge j of the transfer is 2Hj cycles after nCS falls (specification 4.2).
        bits = min(int((offset_cycles + 0.5) // (2 * HALF)), record["bits"])
        record["reset"] = True
        record["reset_ns"] = now_ns()
        record["bits_seen"] = bits
        sensor = record["sensor"]
        cut = bits < 8 or (bits - 8) % 8 != 0
        if cut:
            self.expected_aborts[sensor] += 1
        done_bytes = max(0, (bits - 8) // 8)
        data = []
        if record["read"]:
            data = record["expected"][:done_bytes]
        else:
            self._apply_write(record, done_bytes)
            data = record["wdata"][:done_bytes]
        command_done = bits >= 8
        self.expected_transactions[sensor].append(
            dict(
                rw=int(record["read"]) if command_done else None,
                mb=int(record["nbytes"] > 1) if command_done else None,
                addr=record["addr"] if command_done else None,
                data=list(data),
                complete=not cut,
            )
        )
        hold = hold_cycles if hold_cycles is not None else self.rng.randrange(*RESET_HOLD_CYCLES)
        await Timer(cycles_ns(hold), unit="ns")
        self._check_idle("while reset is held")
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def random_transfer_args(self):
        sensor = self.rng.randrange(self.num_sensors)
        read = self.rng.random() < 0.5
        nbytes = self.rng.randint(1, MAX_BYTES)
        addr = self.rng.randrange(REG_COUNT)
        if not read and (addr <= REG_DATA_FORMAT < addr + nbytes or addr + nbytes > REG_COUNT):
            # Keep DATA_FORMAT.SPI so later reads are driven; the model covers either case.
            addr = self.rng.randint(RW_SPAN[0], RW_SPAN[1] + 1 - nbytes)
        return sensor, read, addr, nbytes

    # ------------------------------------------------------------------------------------------

    async def finish(self):
        """Let the bus settle, then check everything recorded against the expectations."""
        await Timer(cycles_ns(4 * GAP_CYCLES), unit="ns")
        await FallingEdge(self.dut.clk_i)
        self.monitor.check()
        self._check_transfers()
        self._check_handshake()
        self._check_plants()
        reads = sum(1 for record in self.issued if record["read"])
        resets = sum(1 for record in self.issued if record["reset"])
        self.dut._log.info(
            "%s: %d transfers checked (%d reads, %d writes, %d cut by reset), %d responses, "
            "%d register writes",
            self.name,
            len(self.issued),
            reads,
            len(self.issued) - reads,
            resets,
            len(self.responses),
            sum(len(writes) for writes in self.expected_writes),
        )

    def _check_transfers(self):
        transfers = self.monitor.transfers
        assert len(transfers) == len(self.issued), (
            f"{len(self.issued)} requests accepted, monitor saw {len(transfers)} transfers"
        )
        responses = list(self.responses)
        for index, (record, seen) in enumerate(zip(self.issued, transfers)):
            where = (
                f"transfer {index} ({'read' if record['read'] else 'write'} sensor "
                f"{record['sensor']} addr {record['addr']:#04x} {record['nbytes']} bytes, "
                f"accepted at {record['accept_ns']:.0f} ns)"
            )
            assert seen["sensor"] == record["sensor"], f"{where}: nCS of sensor {seen['sensor']}"
            assert seen["start_ns"] == record["accept_ns"], (
                f"{where}: nCS fell at {seen['start_ns']:.0f} ns, not at the accepting edge"
            )
            if record["reset"]:
                assert seen["reset"], f"{where}: transfer did not end at the reset"
                assert seen["end_ns"] == record["reset_ns"], (
                    f"{where}: nCS rose at {seen['end_ns']:.0f} ns, reset at "
                    f"{record['reset_ns']:.0f} ns"
                )
                assert len(seen["rising_ns"]) == record["bits_seen"], (
                    f"{where}: {len(seen['rising_ns'])} rising SCLK edges before reset, "
                    f"expected {record['bits_seen']}"
                )
                continue
            assert not seen["reset"], f"{where}: cut by reset"
            expected_cycles = ncs_low_cycles(record["nbytes"])
            assert seen["cycles"] == expected_cycles, (
                f"{where}: nCS low {seen['cycles']} cycles, expected {expected_cycles}"
            )
            expected_command = command_byte(record["read"], record["addr"], record["nbytes"])
            assert seen["command"] == expected_command, (
                f"{where}: command byte {seen['command']}, expected {expected_command:#04x}"
            )
            if not record["read"]:
                assert seen["wbytes"] == record["wdata"], (
                    f"{where}: master sent {[hex(b) for b in seen['wbytes']]}, expected "
                    f"{[hex(b) for b in record['wdata']]}"
                )
            assert responses, f"{where}: no response"
            rsp_ns, rsp = responses.pop(0)
            assert rsp_ns == seen["end_ns"], (
                f"{where}: response at {rsp_ns:.0f} ns, nCS rose at {seen['end_ns']:.0f} ns"
            )
            assert rsp["sensor"] == record["sensor"], f"{where}: response sensor {rsp['sensor']}"
            assert rsp["read"] == int(record["read"]), f"{where}: response read {rsp['read']}"
            if record["read"]:
                expected = record["expected"] + [0] * (MAX_BYTES - record["nbytes"])
            else:
                expected = [0] * MAX_BYTES  # no byte received: every byte unused
            assert rsp["rdata"] == expected, (
                f"{where}: rdata {[hex(b) for b in rsp['rdata']]}, expected "
                f"{[hex(b) for b in expected]}"
            )
        assert not responses, f"{len(responses)} responses without a transfer: {responses}"

    def _check_handshake(self):
        # rsp_valid: one cycle per response.
        log = self.rsp_valid_log
        for (time, value), following in zip(log, log[1:] + [(None, None)]):
            if value == 1:
                assert following[0] is not None and following[0] - time == CLK_NS, (
                    f"rsp_valid high at {time:.0f} ns for longer than one cycle"
                )
        # ready: low from the accepting edge through the transfer and the gap.
        intervals = []
        for (time, value), following in zip(self.ready_log, self.ready_log[1:] + [(None, None)]):
            if value == 1:
                intervals.append((time, following[0] if following[0] is not None else float("inf")))
        for record, seen in zip(self.issued, self.monitor.transfers):
            busy_from = seen["start_ns"]
            busy_to = seen["end_ns"] + cycles_ns(GAP_CYCLES - 1)
            if record["reset"]:
                busy_to = seen["end_ns"]
            for high_from, high_to in intervals:
                assert not (high_from < busy_to and high_to > busy_from), (
                    f"req_ready_o high {high_from:.0f}..{high_to:.0f} ns inside the transfer "
                    f"and gap {busy_from:.0f}..{busy_to:.0f} ns of sensor {seen['sensor']}"
                )

    def _check_plants(self):
        for s, plant in enumerate(self.plants):
            writes = [(addr, value) for addr, value, _ in plant.write_log]
            assert writes == self.expected_writes[s], (
                f"sensor {s}: plant write log {writes[:12]}..., expected "
                f"{self.expected_writes[s][:12]}..."
            )
            assert plant.regs == self.model[s], f"sensor {s}: register file differs from model"
            assert plant.aborted == self.expected_aborts[s], (
                f"sensor {s}: plant counted {plant.aborted} aborted transfers, expected "
                f"{self.expected_aborts[s]}"
            )
            seen = [
                {key: t[key] for key in ("rw", "mb", "addr", "data", "complete")}
                for t in plant.transactions
            ]
            assert seen == self.expected_transactions[s], (
                f"sensor {s}: plant transactions {seen[:4]}..., expected "
                f"{self.expected_transactions[s][:4]}..."
            )


# ----------------------------------------------------------------------------------------------
# Tests. Each carries a watchdog in clock cycles (the test fails when it runs out).
# ----------------------------------------------------------------------------------------------


def watchdog(cycles):
    return cocotb.test(timeout_time=cycles_ns(cycles), timeout_unit="ns")


@watchdog(200_000)
async def every_length_every_sensor(dut):
    """Writes then read-backs of every length 1..6 on every nCS, under MB when longer than one."""
    bench = EngineBench(dut, "every_length_every_sensor")
    await bench.start()
    for sensor in range(bench.num_sensors):
        for nbytes in range(1, MAX_BYTES + 1):
            addr = bench.rng.randint(RW_SPAN[0], RW_SPAN[1] + 1 - nbytes)
            await bench.transfer(sensor, False, addr, nbytes, idle_cycles=bench.rng.randrange(4))
            await bench.transfer(sensor, True, addr, nbytes, idle_cycles=bench.rng.randrange(4))
        # Reads over read-only and power-on registers: DEVID, BW_RATE, the data registers.
        await bench.transfer(sensor, True, 0x00, 1)
        await bench.transfer(sensor, True, 0x2C, 2)
        await bench.transfer(sensor, True, 0x32, MAX_BYTES)
    await bench.finish()


@watchdog(250_000)
async def random_transfers(dut):
    """Random reads and writes of random sensors, addresses and lengths, random idle time,
    some presented back to back."""
    bench = EngineBench(dut, "random_transfers")
    await bench.start()
    for s in range(bench.num_sensors):
        for addr in range(1, REG_COUNT):
            if addr != REG_DATA_FORMAT:
                bench.set_register(s, addr, bench.rng.randrange(256))
        # No data-ready runs here: INT_SOURCE.DATA_READY is clear, as reading DATAZ1 leaves it.
        bench.set_register(s, 0x30, bench.model[s][0x30] & 0x7F)
    for _ in range(120):
        sensor, read, addr, nbytes = bench.random_transfer_args()
        if bench.rng.random() < 0.3:
            record = await bench.issue(sensor, read, addr, nbytes, hold_valid=True)
            bench.commit(record)
            continue
        await bench.transfer(sensor, read, addr, nbytes, idle_cycles=bench.rng.randrange(30))
    await bench.release_valid()
    await bench.wait_responses()
    await bench.finish()


@watchdog(60_000)
async def back_to_back(dut):
    """Requests waiting while the engine is busy: ready stays low through transfer and gap,
    and the next nCS falls exactly 2H after the previous one rose."""
    bench = EngineBench(dut, "back_to_back")
    await bench.start()
    for _ in range(40):
        sensor, read, addr, nbytes = bench.random_transfer_args()
        record = await bench.issue(sensor, read, addr, nbytes, hold_valid=True)
        bench.commit(record)
    await bench.release_valid()
    await bench.wait_responses()
    await bench.finish()
    transfers = bench.monitor.transfers
    for previous, following in zip(transfers, transfers[1:]):
        gap = following["start_ns"] - previous["end_ns"]
        assert gap == cycles_ns(GAP_CYCLES), (
            f"gap {gap:.0f} ns before the waiting request at {following['start_ns']:.0f} ns, "
            f"expected 2H = {cycles_ns(GAP_CYCLES)} ns"
        )
    # The ready rise that lets the waiting request in is the last cycle of the gap.
    for previous in transfers[:-1]:
        rise = previous["end_ns"] + cycles_ns(GAP_CYCLES - 1)
        assert (rise, 1) in bench.ready_log, f"req_ready_o did not rise at {rise:.0f} ns"


@watchdog(60_000)
async def all_ones_all_zeros(dut):
    """All-ones and all-zeros data and addresses, in both directions."""
    bench = EngineBench(dut, "all_ones_all_zeros")
    await bench.start()
    for pattern in (0xFF, 0x00):
        for nbytes in range(1, MAX_BYTES + 1):
            sensor = bench.rng.randrange(bench.num_sensors)
            addr = bench.rng.randint(RW_SPAN[0], RW_SPAN[1] + 1 - nbytes)
            await bench.transfer(sensor, False, addr, nbytes, wdata=[pattern] * nbytes)
            await bench.transfer(sensor, True, addr, nbytes)
        for sensor in range(bench.num_sensors):
            for addr in range(0x38, REG_COUNT):
                bench.set_register(sensor, addr, pattern)
            # Address bits all ones: 0x3F, and a burst that wraps to 0x00 (DEVID).
            await bench.transfer(sensor, True, 0x3F, 1)
            await bench.transfer(sensor, True, 0x3A, MAX_BYTES)
            await bench.transfer(sensor, False, 0x3F, 1, wdata=[pattern ^ 0xFF])
    await bench.finish()


@watchdog(40_000)
async def four_wire_reads_see_pull_up(dut):
    """Before DATA_FORMAT.SPI is set the sensor does not drive SDIO: reads return 0xFF.
    Writing DATA_FORMAT through the engine then turns the read path on."""
    bench = EngineBench(dut, "four_wire_reads_see_pull_up")
    await bench.start(three_wire=False)
    sensor = bench.rng.randrange(bench.num_sensors)
    for nbytes in range(1, MAX_BYTES + 1):
        record = await bench.transfer(sensor, True, 0x00, nbytes)
        assert record["expected"] == [0xFF] * nbytes
    assert not any(t["drove"] for t in bench.plants[sensor].transactions), (
        "the plant drove SDIO in 4-wire mode"
    )
    await bench.transfer(sensor, False, REG_DATA_FORMAT, 1, wdata=[0x4F])
    assert bench.plants[sensor].three_wire, "DATA_FORMAT write did not reach the plant"
    record = await bench.transfer(sensor, True, 0x00, 1)
    assert record["expected"] == [0xE5]
    record = await bench.transfer(sensor, True, 0x2C, 2)
    assert record["expected"] == [0x0A, 0x00]
    await bench.finish()


@watchdog(40_000)
async def frame_counts_and_command_bits(dut):
    """nCS-low cycle counts of the specification (684 for a six-byte read, 204 for one byte) and the
    command byte bits (R/W, MB, address) seen on the wire."""
    bench = EngineBench(dut, "frame_counts_and_command_bits")
    await bench.start()
    assert ncs_low_cycles(6) == NCS_LOW_SIX_BYTE_READ
    assert ncs_low_cycles(1) == NCS_LOW_ONE_BYTE
    sensor = bench.num_sensors - 1
    cases = [(True, 0x32, 6), (True, 0x00, 1), (False, 0x1D, 1), (False, 0x2A, 1),
             (True, 0x15, 2), (False, 0x20, 6), (True, 0x3F, 1), (False, 0x00, 1)]
    for read, addr, nbytes in cases:
        await bench.transfer(sensor, read, addr, nbytes)
    await bench.finish()
    for (read, addr, nbytes), seen in zip(cases, bench.monitor.transfers):
        bits = seen["bits_master"][:8]
        expected = [(command_byte(read, addr, nbytes) >> (7 - i)) & 1 for i in range(8)]
        assert bits == expected, f"command bits {bits}, expected {expected}"
        assert bits[0] == int(read) and bits[1] == int(nbytes > 1)
    six_byte_read = bench.monitor.transfers[0]
    one_byte_read = bench.monitor.transfers[1]
    assert six_byte_read["cycles"] == NCS_LOW_SIX_BYTE_READ, six_byte_read["cycles"]
    assert one_byte_read["cycles"] == NCS_LOW_ONE_BYTE, one_byte_read["cycles"]


@watchdog(120_000)
async def reset_at_random_points(dut):
    """Reset at random points of random transfers: nCS high, SCLK high and SDIO released in
    the instant reset asserts; the sensor sees an aborted transaction; the next transfer
    after release is clean."""
    bench = EngineBench(dut, "reset_at_random_points")
    await bench.start()
    for _ in range(30):
        sensor, read, addr, nbytes = bench.random_transfer_args()
        record = await bench.issue(sensor, read, addr, nbytes)
        offset = bench.rng.randrange(ncs_low_cycles(nbytes))
        await bench.reset_during(record, offset)
        sensor, read, addr, nbytes = bench.random_transfer_args()
        await bench.transfer(sensor, read, addr, nbytes)
    await bench.finish()
    assert sum(bench.expected_aborts) > 0, "no reset landed in the middle of a byte"


@watchdog(40_000)
async def reset_between_command_and_turnaround(dut):
    """Reset during the 8th bit of a read: after the 7th rising SCLK edge and before the
    master releases SDIO (one cycle after the 8th rising edge)."""
    bench = EngineBench(dut, "reset_between_command_and_turnaround")
    await bench.start()
    seventh_rise = 7 * 2 * HALF
    eighth_rise = 8 * 2 * HALF
    offsets = [seventh_rise, seventh_rise + 1, seventh_rise + HALF - 1, seventh_rise + HALF,
               eighth_rise - 2, eighth_rise - 1, eighth_rise]
    for offset in offsets:
        sensor = bench.rng.randrange(bench.num_sensors)
        nbytes = bench.rng.randint(1, MAX_BYTES)
        record = await bench.issue(sensor, True, 0x32 if nbytes == 6 else 0x1D, nbytes)
        await bench.reset_during(record, offset)
        assert record["oe_before_reset"] == 1, (
            f"master did not drive SDIO {offset}.5 cycles into the read (release is one "
            "cycle after the 8th rising edge)"
        )
        assert not bench.plants[sensor].transactions[-1]["drove"]
        await bench.transfer(sensor, True, record["addr"], nbytes)
        await bench.transfer(sensor, False, 0x1D, 1)
    await bench.finish()


@watchdog(80_000)
async def sigrok_decodes_writes(dut):
    """sigrok-cli's SPI decoder (mode 3) reads the write transfers of a trace; its bytes
    equal the requests sent."""
    bench = EngineBench(dut, "sigrok_decodes_writes")
    await bench.start()
    trace = Path.cwd() / "spi_writes.vcd"
    recorder = SpiTraceRecorder(
        trace, dut.sclk_o, dut.ncs_o, bench.num_sensors, dut.sdio_o, dut.sdio_oe_o
    )
    recorder.start()
    sent = [[] for _ in range(bench.num_sensors)]
    for nbytes in list(range(1, MAX_BYTES + 1)) * 3:
        sensor = bench.rng.randrange(bench.num_sensors)
        addr = bench.rng.randint(RW_SPAN[0], RW_SPAN[1] + 1 - nbytes)
        idle = bench.rng.randrange(8)
        record = await bench.transfer(sensor, False, addr, nbytes, idle_cycles=idle)
        step = 1 if nbytes > 1 else 0
        sent[sensor] += [(addr + i * step, value) for i, value in enumerate(record["wdata"])]
    recorder.close()
    await bench.finish()
    for sensor in range(bench.num_sensors):
        decoded = decode_writes(trace, sensor)
        assert decoded == sent[sensor], (
            f"sensor {sensor}: sigrok-cli decoded {decoded}, requests sent {sent[sensor]}"
        )
    assert sum(len(writes) for writes in sent) == 3 * sum(range(1, MAX_BYTES + 1))


# ----------------------------------------------------------------------------------------------
# Builds (one pytest function each)
# ----------------------------------------------------------------------------------------------


def test_spi3w_engine_n8():
    """Every cocotb test on the eight-sensor wrapper."""
    simrun.run(
        toplevel="tb_spi3w_engine_n8",
        test_module="test_spi3w_engine",
        build_name="engine_n8",
        seed_name="engine_eight_sensors",
        sources=ENGINE_SOURCES,
        extra_sources=[WRAPPER_N8],
    )


def test_spi3w_engine_default():
    """The default configuration (four sensors), engine as its own top."""
    simrun.run(
        toplevel="ivory_spi3w_engine",
        test_module="test_spi3w_engine",
        build_name="engine_default",
        seed_name="engine_default_config",
        sources=ENGINE_SOURCES,
        testcase=[
            "every_length_every_sensor",
            "back_to_back",
            "reset_at_random_points",
            "reset_between_command_and_turnaround",
        ],
    )
