"""Top-level tests of the register port while four sensors stream at 3200 Hz (sections 6, 9, 10).

Through cocotbext-axi: identification and time base, a range change by APPLY, disable and enable,
REINIT, a shadow write during an init retry and APPLY during a transfer. The stream is checked
beat by beat against model.py, split at every re-init; the SPI monitor checks the bus.
"""

from __future__ import annotations

import random
import zlib

import cocotb
from cocotb.triggers import Timer

import csr_model
import model
import pkg_structs
from csr_model import sensor_reg_addr
from plant import Adxl345Plant
from top_bench import CLK_NS, NUM_SENSORS, ODR_PERIOD_NS, TopBench, now_ns

# Data-ready phases a quarter period apart, so no two sensors want the bus together.
PHASES_NS = [60_007 + sensor * (ODR_PERIOD_NS // NUM_SENSORS) for sensor in range(NUM_SENSORS)]
# A sample read holds nCS low 684 cycles, 696 with the gap (specification section 4.2).
SAMPLE_READ_NCS_CYCLES = 684
SAMPLE_READ_CYCLES = 696
# nCS rise of a transfer to nCS fall of the next one when an apply sits in between: the gap,
# the apply cycle, the cycle without grant, the grant and the hand-over (section 9).
APPLY_GAP_SLACK_CYCLES = 8
NEW_FORMAT = 0x4B  # 3-wire, full resolution, left-justified, +-4 g (bit 6 kept)
REG_DATA_FORMAT = model.REG_DATA_FORMAT

DEFAULT_WORDS = list(csr_model.DEFAULT_TABLE)
REGS = csr_model.register_map(csr_model.CsrConfig(num_sensors=NUM_SENSORS))


def watchdog(periods: float) -> float:
    """A test's time limit in us."""
    return periods * ODR_PERIOD_NS / 1000


def table_of(words) -> tuple:
    """INIT_ENTRY register words as the model's table: the enabled entries in order."""
    return tuple(
        model.InitEntry(word >> 16 & 0x3F, word & 0xFF, word >> 8 & 0xFF) for word in words if word >> 31 & 1
    )


def is_data_read(transaction) -> bool:
    return (
        bool(transaction.get("complete"))
        and transaction.get("rw") == 1
        and transaction.get("mb") == 1
        and transaction.get("addr") == model.REG_DATAX0
        and len(transaction.get("data", [])) == model.SAMPLE_BYTES
    )


def describe(transaction) -> str:
    kind = "R" if transaction.get("rw") == 1 else "W"
    data = " ".join(f"{value:02X}" for value in transaction.get("data", []))
    return f"{kind} 0x{transaction.get('addr', -1):02X} [{data}] at {transaction.get('start_ns'):.0f} ns"


class RegisterBench(TopBench):
    """The block with four plants, the bus monitor, the stream scoreboard and the AXI4-Lite master."""

    def __init__(self, dut, seed_name: str):
        super().__init__(dut, NUM_SENSORS)
        self.seed_name = seed_name
        self.rng = random.Random(zlib.crc32(seed_name.encode()))
        self.errors: list[str] = []
        self._faults = {}

    async def start(self, faults=None):
        """The common start-up (faults: sensor -> the plant's fault_readback), then data-ready
        on every plant at its phase of PHASES_NS."""
        self._faults = faults or {}
        await super().start()
        for plant, phase in zip(self.plants, PHASES_NS):
            plant.start_data_ready(ODR_PERIOD_NS, phase_ns=phase)

    def make_plant(self, index):
        plant = Adxl345Plant(index, self.dut.spi_sclk_o, self.dut.spi_ncs_o, self.sdio, self.int_lines,
                             seed=zlib.crc32(f"{self.seed_name}:{index}".encode()))
        plant.fault_readback = dict(self._faults.get(index, {}))
        return plant

    # ------------------------------------------------------------------------------------------
    # Time
    # ------------------------------------------------------------------------------------------

    async def cycles(self, count: int):
        """A delay of `count` clock periods (the phase to the clock kept)."""
        await self.delay(count)

    async def until_ns(self, time_ns: float):
        if time_ns > now_ns():
            await Timer(round(time_ns - now_ns()), unit="ns")

    def bus_busy(self) -> bool:
        return not self.bus_idle()

    async def wait_until(self, condition, what: str, limit_cycles: int, poll_cycles: int = 5):
        for _ in range(limit_cycles // poll_cycles + 1):
            if condition():
                return
            await self.cycles(poll_cycles)
        raise AssertionError(f"{what}: not within {limit_cycles} cycles")

    async def wait_streaming(self):
        """Every sensor through init and one DATA read further."""
        await self.wait_until(lambda: all(any(is_data_read(t) for t in plant.transactions) for plant in self.plants),
                              "first DATA read of every sensor", 3 * ODR_PERIOD_NS // CLK_NS, 50)

    async def wait_read_of(self, sensor: int, after_ns: float, limit_cycles: int = ODR_PERIOD_NS // CLK_NS + 2000):
        """Wait until a DATA read of `sensor` started after after_ns has ended; returns it."""
        def finished():
            return [t for t in self.plants[sensor].transactions if is_data_read(t) and t["start_ns"] > after_ns]
        await self.wait_until(lambda: bool(finished()), f"sensor {sensor} DATA read", limit_cycles, 2)
        return finished()[0]

    async def wait_ncs_low(self, sensor: int, limit_cycles: int = ODR_PERIOD_NS // CLK_NS + 2000) -> float:
        """Wait until nCS of `sensor` falls; returns the time."""
        ncs = self.dut.spi_ncs_o
        deadline = now_ns() + limit_cycles * CLK_NS
        while now_ns() < deadline:
            await ncs.value_change
            if not int(ncs.value) >> sensor & 1:
                return now_ns()
        raise AssertionError(f"sensor {sensor}: nCS did not fall within {limit_cycles} cycles")

    async def drain(self):
        """Stop data-ready and let the last reads and beats finish."""
        for plant in self.plants:
            plant.stop_data_ready()
        await self.cycles(2 * SAMPLE_READ_CYCLES * NUM_SENSORS)
        await self.wait_until(lambda: not self.bus_busy(), "bus idle", 5000, 5)
        await self.cycles(200)

    # ------------------------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------------------------

    async def read(self, addr: int) -> tuple[int, float, float]:
        """(value, issue time, completion time); the response must be OKAY."""
        start = now_ns()
        value = await self.read_reg(addr)
        return value, start, now_ns()

    async def write(self, addr: int, value: int) -> tuple[float, float]:
        """(issue time, completion time); the response must be OKAY."""
        start = now_ns()
        return start, await self.write_reg(addr, value)

    async def check_reads(self, expect: dict):
        for addr, want in expect.items():
            value, _, _ = await self.read(addr)
            if value != want:
                self.errors.append(f"register 0x{addr:03X} ({REGS[addr].name}) reads 0x{value:08X},"
                                   f" expected 0x{want:08X}")

    def reads_granted_by(self, sensor: int, time_ns: float) -> int:
        """DATA reads of a sensor granted by time_ns (the grant is one cycle before nCS falls)."""
        return sum(1 for t in self.plants[sensor].transactions if is_data_read(t) and t["start_ns"] - CLK_NS <= time_ns)

    async def check_status(self, states: dict, formats: dict, attempts: dict | None = None):
        """SENSOR_STATUS STATE (and ATTEMPTS), FORMAT and SAMPLES of every sensor, bus quiet."""
        for sensor in range(NUM_SENSORS):
            status, _, _ = await self.read(sensor_reg_addr(sensor, csr_model.SENS_STATUS))
            state = status & csr_model.STATUS_STATE_MASK
            if state != states[sensor]:
                self.errors.append(f"sensor {sensor}: STATUS.STATE {state}, expected {states[sensor]}")
            if attempts is not None and (status >> 8 & 7) != attempts.get(sensor, 0):
                self.errors.append(f"sensor {sensor}: STATUS.ATTEMPTS {status >> 8 & 7}, expected "
                                   f"{attempts.get(sensor, 0)}")
            if status & 0xF0:
                self.errors.append(f"sensor {sensor}: sticky fault bits 0x{status & 0xF0:02X} set in a fault-free run")
            fmt, _, _ = await self.read(sensor_reg_addr(sensor, csr_model.SENS_FORMAT))
            if fmt != formats[sensor]:
                self.errors.append(f"sensor {sensor}: FORMAT 0x{fmt:02X}, expected 0x{formats[sensor]:02X}")
            samples, start, end = await self.read(sensor_reg_addr(sensor, csr_model.SENS_SAMPLES))
            low = self.reads_granted_by(sensor, start - 2 * CLK_NS)
            high = self.reads_granted_by(sensor, end + 2 * CLK_NS)
            if not low <= samples <= high:
                self.errors.append(f"sensor {sensor}: SAMPLES {samples}, DATA reads granted {low}..{high}")

    # ------------------------------------------------------------------------------------------
    # Expectation and final checks
    # ------------------------------------------------------------------------------------------

    def segments(self, sensor: int, tables, skip: int = 0):
        """Split a plant's transactions after `skip` into (init, DATA reads, table) per init run."""
        transactions = self.plants[sensor].transactions[skip:]
        segments, errors, position = [], [], 0
        for index, table in enumerate(tables):
            count = len(model.expected_init_transactions(table))
            init = transactions[position:position + count]
            errors += [f"init run {index}: {text}" for text in model.check_init_transactions(sensor, init, table)]
            for entry, readback in zip(table, init[1::2]):
                if list(readback.get("data", [])) != [entry.data]:
                    errors.append(f"sensor {sensor} init run {index}: readback of 0x{entry.addr:02X} gave "
                                  f"{readback.get('data')} (the plant holds what was written)")
            position += count
            reads = []
            while position < len(transactions) and is_data_read(transactions[position]):
                reads.append(transactions[position])
                position += 1
            segments.append((init, reads, table))
        for transaction in transactions[position:]:
            errors.append(f"sensor {sensor}: transaction outside the expected init runs and reads:"
                          f" {describe(transaction)}")
        return segments, errors

    def expectation(self, tables: dict, skips: dict | None = None) -> model.Expectation:
        """The model's beats per sensor, one init run after another; seq runs on across them."""
        end = now_ns()
        errors, beats, runs_all, reads_all = [], {}, {}, {}
        for sensor in range(NUM_SENSORS):
            runs = model.int_high_runs(sensor, self.int_lines.changes[sensor], self.timebase, self.cfg, end)
            segments, seg_errors = self.segments(sensor, tables[sensor], (skips or {}).get(sensor, 0))
            errors += seg_errors
            sensor_beats, seq_offset, boundary = [], 0, None
            for index, (init, reads, table) in enumerate(segments):
                last = index == len(segments) - 1
                # A data-ready that qualified after the last read of an init run is served in
                # the next one (by its level at the entry to RUN).
                limit = None if last or not reads else reads[-1]["start_ns"] - CLK_NS
                own = [run for run in runs if run.qualifies and (boundary is None or run.qualify_ns > boundary)
                       and (limit is None or run.qualify_ns <= limit)]
                seg_beats, seg_errors = model.sensor_expected_beats(sensor, own, init, reads, self.cfg, table)
                errors += [f"init run {index}: {text}" for text in seg_errors]
                for beat in seg_beats:
                    beat.fields["seq"] = (beat.fields["seq"] + seq_offset) & 0xFF
                seq_offset += len(reads)
                sensor_beats += seg_beats
                if reads:
                    boundary = reads[-1]["start_ns"] - CLK_NS
                elif init:
                    boundary = init[-1]["end_ns"] if boundary is None else boundary
            beats[sensor] = sensor_beats
            runs_all[sensor] = runs
            reads_all[sensor] = [read for _, reads, _ in segments for read in reads]
        in_push_order = sorted((b for s in beats.values() for b in s), key=lambda beat: beat.read_end_ns)
        ready = model.ReadyWave(self.tready_changes, self.tready_initial, self.timebase)
        model.apply_fifo(in_push_order, ready, self.cfg)
        return model.Expectation(beats=beats, errors=errors, runs=runs_all, reads=reads_all)

    def finish(self, tables: dict, skips: dict | None = None) -> model.Expectation:
        problems = list(self.errors) + self.bus_problems()
        expectation = self.expectation(tables, skips)
        try:
            kept = self.scoreboard.check(expectation)
            if kept < NUM_SENSORS:
                problems.append(f"only {kept} beats compared")
        except AssertionError as error:
            problems.append(str(error))
        if problems:
            raise AssertionError(f"{self.seed_name}:\n" + "\n".join(problems))
        return expectation

    def received(self, sensor: int):
        return [beat.fields for beat in self.scoreboard.by_sensor().get(sensor, [])]


def first_flags(beats) -> list[int]:
    return [index for index, fields in enumerate(beats) if fields["flags"] >> pkg_structs.FLAG_FIRST & 1]


def check_format_switch(bench, sensor, change_ns, old_format, new_format, errors):
    """Beats read before change_ns carry old_format; the first after it carries FIRST and new_format."""
    expectation_reads = [t for t in bench.plants[sensor].transactions if is_data_read(t)]
    beats = bench.received(sensor)
    if len(beats) != len(expectation_reads):
        errors.append(f"sensor {sensor}: {len(beats)} beats for {len(expectation_reads)} DATA reads")
        return
    before = [fields for fields, read in zip(beats, expectation_reads) if read["start_ns"] < change_ns]
    after = [fields for fields, read in zip(beats, expectation_reads) if read["start_ns"] >= change_ns]
    if not before or not after:
        errors.append(f"sensor {sensor}: {len(before)} beats before and {len(after)} after the change")
        return
    if any(fields["format"] != old_format for fields in before):
        errors.append(f"sensor {sensor}: a beat before the change without FORMAT 0x{old_format:02X}")
    if any(fields["format"] != new_format for fields in after):
        errors.append(f"sensor {sensor}: a beat after the change without FORMAT 0x{new_format:02X}")
    if not after[0]["flags"] >> pkg_structs.FLAG_FIRST & 1:
        errors.append(f"sensor {sensor}: first beat after the change lacks FIRST")
    if first_flags(before + after) != [0, len(before)]:
        errors.append(f"sensor {sensor}: FIRST on beats {first_flags(before + after)}, expected [0, {len(before)}]")


def check_others_untouched(bench, sensors, errors):
    """The other sensors ran one init and then only DATA reads, FIRST only on their first beat."""
    for sensor in sensors:
        beats = bench.received(sensor)
        if first_flags(beats) != [0]:
            errors.append(f"sensor {sensor}: FIRST on beats {first_flags(beats)}, expected only the first")
        if any(fields["format"] != model.format_after_init() for fields in beats):
            errors.append(f"sensor {sensor}: FORMAT changed although its table did not")


# ----------------------------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=watchdog(10), timeout_unit="us")
async def range_change_while_streaming(dut):
    """ID, VERSION, CONFIG, TIMEBASE; one sensor's DATA_FORMAT changed by APPLY while four stream."""
    bench = RegisterBench(dut, "top_range_change")
    await bench.start()
    await bench.cycles(10)  # the internal reset leaves through its synchronizer
    # Identification and configuration registers (register model, reset values).
    reference = csr_model.CsrModel(csr_model.CsrConfig(num_sensors=NUM_SENSORS))
    await bench.check_reads({addr: reference.read(addr)[1] for addr in
                             (csr_model.REG_ID, csr_model.REG_VERSION, csr_model.REG_CONFIG, csr_model.REG_WATCHDOG)})
    # Every sensor's reset init table (the shadows read their reset value until written).
    await bench.check_reads({sensor_reg_addr(sensor, csr_model.SENS_INIT_ENTRY0 + 4 * entry): word
                             for sensor in range(NUM_SENSORS) for entry, word in enumerate(DEFAULT_WORDS)})
    stamps = []
    gaps = (0, 37, 1000)
    for gap_cycles in gaps:
        await bench.cycles(gap_cycles)
        value, start, end = await bench.read(csr_model.REG_TIMEBASE)
        low = bench.timebase.value_at(start - CLK_NS)
        high = bench.timebase.value_at(end)
        if not low <= value <= high:
            bench.errors.append(f"TIMEBASE 0x{value:08X} outside the time base 0x{low:08X}..0x{high:08X} of the read")
        stamps.append(value)
    if any(later - earlier < gap for earlier, later, gap in zip(stamps, stamps[1:], gaps[1:])):
        bench.errors.append(f"TIMEBASE does not advance with the clock: {stamps} with gaps of {gaps[1:]} cycles")
    await bench.wait_streaming()
    sensor = 2
    # One more sample of every sensor, then the change right after this sensor's next read.
    await bench.cycles(ODR_PERIOD_NS // CLK_NS)
    read = await bench.wait_read_of(sensor, now_ns())
    await bench.until_ns(read["end_ns"] + 40 * CLK_NS)
    new_word = csr_model.entry_word(1, REG_DATA_FORMAT, NEW_FORMAT)
    await bench.write(sensor_reg_addr(sensor, 0x00), new_word)
    shadow, _, _ = await bench.read(sensor_reg_addr(sensor, 0x00))
    if shadow != new_word:
        bench.errors.append(f"INIT_ENTRY0 shadow reads 0x{shadow:08X}, written 0x{new_word:08X}")
    await bench.cycles(500)  # the shadow write alone starts nothing
    if len(bench.plants[sensor].transactions) != len([t for t in bench.plants[sensor].transactions
                                                       if is_data_read(t)]) + 8:
        bench.errors.append(f"sensor {sensor}: transfers other than DATA reads before APPLY")
    await bench.write(csr_model.REG_IRQ_ENABLE, 1 << csr_model.IRQ_APPLY_DONE)
    if dut.irq_o.value != 0:
        bench.errors.append("irq_o high before any interrupt source")
    change_ns, _ = await bench.write(csr_model.REG_APPLY, 1)
    await bench.wait_until(lambda: len(bench.plants[sensor].write_log) >= 5, "new init sequence", 8000)
    await bench.cycles(3 * ODR_PERIOD_NS // CLK_NS)
    pending, _, _ = await bench.read(csr_model.REG_APPLY)
    if pending:
        bench.errors.append("APPLY still reads 1 long after the apply")
    irq_status, _, _ = await bench.read(csr_model.REG_IRQ_STATUS)
    if not irq_status >> csr_model.IRQ_APPLY_DONE & 1 or irq_status & ~(1 << csr_model.IRQ_APPLY_DONE):
        bench.errors.append(f"IRQ_STATUS 0x{irq_status:02X}, expected APPLY_DONE only")
    if dut.irq_o.value != 1:
        bench.errors.append("irq_o low with APPLY_DONE set and enabled")
    await bench.write(csr_model.REG_IRQ_STATUS, 1 << csr_model.IRQ_APPLY_DONE)
    await bench.cycles(3)
    if dut.irq_o.value != 0:
        bench.errors.append("irq_o still high after APPLY_DONE was cleared")
    await bench.drain()
    await bench.check_status({s: pkg_structs.STATE_RUN for s in range(NUM_SENSORS)},
                             {s: NEW_FORMAT if s == sensor else 0x4F for s in range(NUM_SENSORS)})
    new_words = list(DEFAULT_WORDS)
    new_words[0] = new_word
    writes = [(addr, value) for addr, value, _ in bench.plants[sensor].write_log]
    if writes != model.init_writes() + model.init_writes(table_of(new_words)):
        bench.errors.append(f"sensor {sensor}: register writes {writes}")
    check_format_switch(bench, sensor, change_ns, 0x4F, NEW_FORMAT, bench.errors)
    check_others_untouched(bench, [s for s in range(NUM_SENSORS) if s != sensor], bench.errors)
    tables = {s: [table_of(DEFAULT_WORDS)] for s in range(NUM_SENSORS)}
    tables[sensor] = [table_of(DEFAULT_WORDS), table_of(new_words)]
    bench.finish(tables)


@cocotb.test(timeout_time=watchdog(12), timeout_unit="us")
async def disable_enable_and_reinit(dut):
    """ENABLE bit off + APPLY: no further transfer; on again: init and FIRST; REINIT of another."""
    bench = RegisterBench(dut, "top_disable_reinit")
    await bench.start()
    await bench.wait_streaming()
    off, reinit = 1, 3
    read = await bench.wait_read_of(off, now_ns())
    await bench.until_ns(read["end_ns"] + 40 * CLK_NS)
    await bench.write(csr_model.REG_ENABLE, 0xF & ~(1 << off))
    _, applied_ns = await bench.write(csr_model.REG_APPLY, 1)
    await bench.cycles(20)
    status, _, _ = await bench.read(sensor_reg_addr(off, csr_model.SENS_STATUS))
    if status & 7 != pkg_structs.STATE_DISABLED:
        bench.errors.append(f"sensor {off}: STATE {status & 7} after disable, expected DISABLED")
    count_at_disable = len(bench.plants[off].transactions)
    await bench.cycles(int(1.2 * ODR_PERIOD_NS // CLK_NS))
    late = [t for t in bench.plants[off].transactions if t["start_ns"] > applied_ns]
    if late:
        bench.errors.append(f"sensor {off}: transfers after it was disabled: {[describe(t) for t in late]}")
    if not bench.int_lines.get(off):
        bench.errors.append(f"sensor {off}: INT not pending while disabled (the plant kept producing samples)")
    # REINIT of another sensor while this one is off.
    read = await bench.wait_read_of(reinit, now_ns())
    await bench.until_ns(read["end_ns"] + 40 * CLK_NS)
    reinit_ns, _ = await bench.write(csr_model.REG_REINIT, 1 << reinit)
    value, _, _ = await bench.read(csr_model.REG_REINIT)
    if value:
        bench.errors.append(f"REINIT reads 0x{value:X}, expected 0")
    await bench.cycles(ODR_PERIOD_NS // CLK_NS // 2)
    # Enable again.
    enable_ns, _ = await bench.write(csr_model.REG_ENABLE, 0xF)
    await bench.write(csr_model.REG_APPLY, 1)
    await bench.wait_until(lambda: len(bench.plants[off].transactions) >= count_at_disable + 8, "init after enable",
                           8000)
    await bench.cycles(int(1.5 * ODR_PERIOD_NS // CLK_NS))
    await bench.drain()
    await bench.check_status({s: pkg_structs.STATE_RUN for s in range(NUM_SENSORS)},
                             {s: 0x4F for s in range(NUM_SENSORS)}, attempts={})
    default = table_of(DEFAULT_WORDS)
    tables = {s: [default] for s in range(NUM_SENSORS)}
    tables[off] = [default, default]
    tables[reinit] = [default, default]
    check_format_switch(bench, off, enable_ns, 0x4F, 0x4F, bench.errors)
    check_format_switch(bench, reinit, reinit_ns, 0x4F, 0x4F, bench.errors)
    check_others_untouched(bench, [s for s in range(NUM_SENSORS) if s not in (off, reinit)], bench.errors)
    bench.finish(tables)


@cocotb.test(timeout_time=watchdog(10), timeout_unit="us")
async def shadow_write_during_init_retry(dut):
    """A shadow write while a sensor retries its init changes nothing in that retry; the next
    APPLY then restarts the sensor with the written table."""
    sensor = 1
    bench = RegisterBench(dut, "top_write_in_retry")
    await bench.start(faults={sensor: {REG_DATA_FORMAT: 1}})
    plant = bench.plants[sensor]

    def retry_started():
        return len(plant.transactions) >= 2 and plant.transactions[1]["rw"] == 1

    await bench.wait_until(retry_started, "first readback of DATA_FORMAT", 20000, 2)
    bad = plant.transactions[1]
    if list(bad["data"]) == [0x4F]:
        bench.errors.append("plant fault did not corrupt the first readback")
    new_word = csr_model.entry_word(1, REG_DATA_FORMAT, NEW_FORMAT)
    _, written_ns = await bench.write(sensor_reg_addr(sensor, 0x00), new_word)
    await bench.write(sensor_reg_addr(sensor, 0x0C), csr_model.entry_word(1, 0x2E, 0x80, 0xFE))
    await bench.wait_streaming()
    retry = plant.transactions[2:10]
    if not retry or retry[-1]["start_ns"] <= written_ns:
        bench.errors.append("the register write did not land while the retry was running")
    await bench.cycles(ODR_PERIOD_NS // CLK_NS)
    await bench.check_status({s: pkg_structs.STATE_RUN for s in range(NUM_SENSORS)},
                             {s: 0x4F for s in range(NUM_SENSORS)}, attempts={sensor: 1})
    # Now apply: the written table runs from entry 0 with a fresh attempt count.
    read = await bench.wait_read_of(sensor, now_ns())
    await bench.until_ns(read["end_ns"] + 40 * CLK_NS)
    apply_ns, _ = await bench.write(csr_model.REG_APPLY, 1)
    await bench.cycles(2 * ODR_PERIOD_NS // CLK_NS)
    await bench.drain()
    await bench.check_status({s: pkg_structs.STATE_RUN for s in range(NUM_SENSORS)},
                             {s: NEW_FORMAT if s == sensor else 0x4F for s in range(NUM_SENSORS)}, attempts={})
    new_words = list(DEFAULT_WORDS)
    new_words[0] = new_word
    new_words[3] = csr_model.entry_word(1, 0x2E, 0x80, 0xFE)
    first = plant.transactions[:2]
    shape = [(t["rw"], t["addr"]) for t in first]
    if shape != [(0, REG_DATA_FORMAT), (1, REG_DATA_FORMAT)] or first[0]["data"] != [0x4F]:
        bench.errors.append(f"sensor {sensor}: failed first attempt {[describe(t) for t in first]}")
    tables = {s: [table_of(DEFAULT_WORDS)] for s in range(NUM_SENSORS)}
    tables[sensor] = [table_of(DEFAULT_WORDS), table_of(new_words)]
    check_format_switch(bench, sensor, apply_ns, 0x4F, NEW_FORMAT, bench.errors)
    check_others_untouched(bench, [s for s in range(NUM_SENSORS) if s != sensor], bench.errors)
    bench.finish(tables, skips={sensor: 2})


@cocotb.test(timeout_time=watchdog(10), timeout_unit="us")
async def apply_during_transfer(dut):
    """APPLY written while a sensor's DATA read is on the bus: the read finishes and produces its
    frame, the apply happens in the gap after it and the next transfer is that sensor's init."""
    bench = RegisterBench(dut, "top_apply_on_bus")
    await bench.start()
    await bench.wait_streaming()
    sensor = 0
    new_word = csr_model.entry_word(1, REG_DATA_FORMAT, NEW_FORMAT)
    await bench.write(sensor_reg_addr(sensor, 0x00), new_word)
    await bench.cycles(ODR_PERIOD_NS // CLK_NS // 2)
    # Streaming: the sensor's next transfer is a DATA read.
    start_ns = await bench.wait_ncs_low(sensor)
    _, answered_ns = await bench.write(csr_model.REG_APPLY, 1)
    pending, _, pending_end = await bench.read(csr_model.REG_APPLY)
    transfer_end = start_ns + SAMPLE_READ_NCS_CYCLES * CLK_NS
    if pending_end < transfer_end and pending != 1:
        bench.errors.append("APPLY reads 0 while the transfer is still on the bus")
    if answered_ns >= transfer_end:
        bench.errors.append("APPLY was not written while the transfer was on the bus")
    read = await bench.wait_read_of(sensor, start_ns - 1)
    if abs(read["start_ns"] - start_ns) > 1:
        bench.errors.append(f"sensor {sensor}: the transfer at {start_ns} ns was not a DATA read")
    await bench.cycles(SAMPLE_READ_CYCLES)
    after = sorted((t for plant in bench.plants for t in plant.transactions if t["start_ns"] > read["end_ns"]),
                   key=lambda t: t["start_ns"])
    nxt = after[0] if after else None
    owner = None
    if nxt is not None:
        owner = next(index for index, plant in enumerate(bench.plants)
                     if any(t is nxt for t in plant.transactions))
    is_init_write = nxt is not None and (nxt["rw"], nxt["addr"], nxt["data"]) == (0, REG_DATA_FORMAT, [NEW_FORMAT])
    if owner != sensor or not is_init_write:
        bench.errors.append(f"next transfer after the read is {describe(nxt) if nxt else None} of sensor {owner},"
                            f" expected sensor {sensor}'s DATA_FORMAT write of 0x{NEW_FORMAT:02X}")
    else:
        idle = (nxt["start_ns"] - read["end_ns"]) / CLK_NS
        dut._log.info("APPLY during the read: init write of sensor %d starts %.0f cycles after nCS rose", sensor, idle)
        if idle > bench.cfg.gap_cycles() + APPLY_GAP_SLACK_CYCLES:
            bench.errors.append(f"init write started {idle:.0f} cycles after the read: the apply was not in that gap")
    pending, _, _ = await bench.read(csr_model.REG_APPLY)
    if pending:
        bench.errors.append("APPLY still pending after the gap")
    await bench.cycles(2 * ODR_PERIOD_NS // CLK_NS)
    await bench.drain()
    await bench.check_status({s: pkg_structs.STATE_RUN for s in range(NUM_SENSORS)},
                             {s: NEW_FORMAT if s == sensor else 0x4F for s in range(NUM_SENSORS)})
    new_words = list(DEFAULT_WORDS)
    new_words[0] = new_word
    tables = {s: [table_of(DEFAULT_WORDS)] for s in range(NUM_SENSORS)}
    tables[sensor] = [table_of(DEFAULT_WORDS), table_of(new_words)]
    # The read on the bus at APPLY is the last one with the old FORMAT.
    check_format_switch(bench, sensor, start_ns + 1, 0x4F, NEW_FORMAT, bench.errors)
    check_others_untouched(bench, [s for s in range(NUM_SENSORS) if s != sensor], bench.errors)
    bench.finish(tables)


# ----------------------------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------------------------


def test_top_registers():
    """Every cocotb test of this file on the default top (four sensors)."""
    import simrun

    simrun.run(
        toplevel="ivory_accel_seq",
        test_module="test_top_registers",
        build_name="topreg_default",
        seed_name="top_registers",
    )
