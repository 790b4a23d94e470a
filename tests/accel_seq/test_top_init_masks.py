"""Top-level test of ivory_accel_seq with sensors that read unimplemented register bits as zero:
the reset init table passes its readbacks on the first attempt and the sensors stream.

Each plant keeps only the bits the ADXL345 implements (DATA_FORMAT bit 4, POWER_CTL bits 7:6
and BW_RATE bits 7:5 read zero), so BW_RATE written 0xFF reads back 0x1F. The reset masks of
the register map (specification section 10) accept that; the sensors then stream beats equal
to the model.
"""

from __future__ import annotations

from pathlib import Path

import cocotb

import csr_model
import model
from csr_model import sensor_reg_addr
from plant import Adxl345Plant
from sigrok_spi import SpiTraceRecorder, decode_writes
from top_bench import CLK_NS, NUM_SENSORS, ODR_CYCLES, TopBench, now_ns

# What a part returns for each init write (ADXL345 data sheet, register definitions; the
# specification, section 10): the data with the unimplemented bits zero.
READBACK_OF_PART = {
    model.REG_DATA_FORMAT: 0x4F,
    model.REG_POWER_CTL: 0x08,
    model.REG_BW_RATE: 0x1F,
    model.REG_INT_ENABLE: 0x80,
}
STATE_RUN = 2  # STATUS.STATE encoding, section 10
STREAM_PERIODS = 4  # data-ready periods streamed after init
# Bus quiet this long after the last init access: init is over (done or given up), since no
# INT rises before the bench starts data-ready.
INIT_QUIET_CYCLES = 1000
# Four sensors of eight one-byte accesses each take 4 x 8 x 216 = 6,912 cycles; four failed
# attempts of every sensor (the pre-change outcome) take less than 4 x 4 x 8 x 216.
INIT_LIMIT_CYCLES = 4 * 4 * 8 * 216 + 2 * INIT_QUIET_CYCLES


class MaskBench(TopBench):
    """The block with four plants that store only the implemented bits, and an SPI trace."""

    def __init__(self, dut, trace_path):
        super().__init__(dut, NUM_SENSORS)
        self.trace_path = trace_path
        self.recorder = None
        self.errors: list[str] = []

    def make_plant(self, index):
        return Adxl345Plant(index, self.dut.spi_sclk_o, self.dut.spi_ncs_o, self.sdio, self.int_lines,
                            implemented_bits_only=True)

    def before_release(self):
        self.recorder = SpiTraceRecorder(self.trace_path, self.dut.spi_sclk_o, self.dut.spi_ncs_o, self.num_sensors,
                                         self.dut.spi_sdio_o, self.dut.spi_sdio_oe_o)
        self.recorder.start()

    def data_reads(self, sensor):
        return self.plants[sensor].transactions[len(model.expected_init_transactions()):]

    async def check_reads(self, expected: dict, regs: dict):
        for addr, want in expected.items():
            value = await self.read_reg(addr)
            if value != want:
                self.errors.append(f"{regs[addr].name} (0x{addr:03X}) reads 0x{value:08X}, expected 0x{want:08X}")


def check_init_on_bus(bench, sensor, trace):
    """The table's writes and readbacks, once, in order; the part's readback values; sigrok-cli."""
    errors = []
    plant = bench.plants[sensor]
    init_count = len(model.expected_init_transactions())
    errors += model.check_init_transactions(sensor, plant.transactions[:init_count])
    if len(plant.transactions) != init_count:
        errors.append(f"sensor {sensor}: {len(plant.transactions)} transfers before streaming, the table needs"
                      f" {init_count} (one attempt)")
    want_writes = model.init_writes()
    writes = [(addr, value) for addr, value, _ in plant.write_log]
    if writes != want_writes:
        errors.append(f"sensor {sensor}: plant saw writes {writes}, expected {want_writes}")
    for entry, readback in zip(model.DEFAULT_INIT_TABLE, plant.transactions[1:init_count:2]):
        if readback.get("addr") == entry.addr and list(readback["data"]) != [READBACK_OF_PART[entry.addr]]:
            errors.append(f"sensor {sensor}: readback of 0x{entry.addr:02X} returned {readback['data']},"
                          f" the part gives 0x{READBACK_OF_PART[entry.addr]:02X}")
    decoded = decode_writes(trace, sensor)
    if list(decoded) != want_writes:
        errors.append(f"sensor {sensor}: sigrok-cli decoded {decoded}, expected {want_writes}")
    return errors


async def check_status_after_init(bench):
    """STATE RUN, ATTEMPTS 0, no sticky fault, FORMAT the table's, no FAILED interrupt."""
    for sensor in range(bench.num_sensors):
        status = await bench.read_reg(sensor_reg_addr(sensor, csr_model.SENS_STATUS))
        state = status & csr_model.STATUS_STATE_MASK
        attempts = status >> csr_model.STATUS_ATTEMPTS_LSB & csr_model.STATUS_ATTEMPTS_MASK
        if state != STATE_RUN:
            bench.errors.append(f"sensor {sensor}: STATUS.STATE {state} after init, expected RUN ({STATE_RUN})")
        if attempts != 0:
            bench.errors.append(f"sensor {sensor}: STATUS.ATTEMPTS {attempts}, expected 0 (first attempt passed)")
        if status & csr_model.STATUS_STICKY_MASK:
            bench.errors.append(f"sensor {sensor}: sticky fault bits 0x{status & csr_model.STATUS_STICKY_MASK:02X}")
        fmt = await bench.read_reg(sensor_reg_addr(sensor, csr_model.SENS_FORMAT))
        if fmt != model.format_after_init():
            bench.errors.append(f"sensor {sensor}: FORMAT 0x{fmt:02X}, expected 0x{model.format_after_init():02X}")
    irq_status = await bench.read_reg(csr_model.REG_IRQ_STATUS)
    if irq_status >> csr_model.IRQ_FAILED & 1:
        bench.errors.append(f"IRQ_STATUS 0x{irq_status:02X}: FAILED set")


@cocotb.test(timeout_time=(INIT_LIMIT_CYCLES + (STREAM_PERIODS + 4) * ODR_CYCLES) * CLK_NS, timeout_unit="ns")
async def init_implemented_bits(dut):
    """Parts reading unimplemented bits as zero: reset registers, init passes first time, streaming."""
    trace = Path.cwd() / "init_implemented_bits_spi.vcd"
    bench = MaskBench(dut, trace)
    await bench.start()
    await bench.cycles(10)  # the internal reset leaves through its synchronizer
    # Reset values of VERSION and of every sensor's init table, from the register model.
    reference = csr_model.CsrModel(csr_model.CsrConfig(num_sensors=NUM_SENSORS))
    addrs = [csr_model.REG_VERSION] + [
        sensor_reg_addr(sensor, csr_model.SENS_INIT_ENTRY0 + 4 * entry)
        for sensor in range(NUM_SENSORS)
        for entry in range(csr_model.INIT_ENTRIES)
    ]
    await bench.check_reads({addr: reference.read(addr)[1] for addr in addrs}, reference.regs)

    init_count = len(model.expected_init_transactions())
    await bench.wait_for(lambda: all(len(plant.transactions) >= init_count for plant in bench.plants),
                         "the init accesses of every sensor", INIT_LIMIT_CYCLES)
    await bench.wait_bus_quiet(quiet_cycles=INIT_QUIET_CYCLES, limit_cycles=INIT_LIMIT_CYCLES)
    bench.recorder.close()
    for sensor in range(NUM_SENSORS):
        bench.errors += check_init_on_bus(bench, sensor, trace)
    await check_status_after_init(bench)

    # A few data-ready periods; the first rise comes well inside the watchdog of section 6.
    bench.start_healthy_sources()
    await bench.start_stream(range(NUM_SENSORS), phase_range=(1, ODR_CYCLES // 2))
    try:
        await bench.wait_for(
            lambda: all(sum(1 for sample in plant.samples if sample.read_bytes is not None) >= STREAM_PERIODS
                        for plant in bench.plants),
            f"{STREAM_PERIODS} samples read from every sensor", (STREAM_PERIODS + 2) * ODR_CYCLES)
    except AssertionError as error:
        bench.errors.append(str(error))  # reported with the findings above
    bench.stop_stream()
    await bench.wait_bus_quiet()
    await bench.cycles(200)

    problems = list(bench.errors) + bench.bus_problems()
    expectation = model.expect(bench.cfg, bench.timebase, bench.int_lines.changes,
                               {sensor: plant.transactions for sensor, plant in enumerate(bench.plants)}, now_ns(),
                               ready_changes=bench.tready_changes, ready_initial=bench.tready_initial)
    try:
        bench.scoreboard.check(expectation)
    except AssertionError as error:
        problems.append(str(error))
    received = bench.scoreboard.by_sensor()
    for sensor in range(NUM_SENSORS):
        count = len(received.get(sensor, []))
        if count < STREAM_PERIODS:
            problems.append(f"sensor {sensor}: {count} beats, expected at least {STREAM_PERIODS}")
    assert not problems, "\n".join(problems)
    dut._log.info("init passed first time on four parts with unimplemented bits zero; %d beats over %.0f us",
                  sum(len(beats) for beats in received.values()), now_ns() / 1000)


# -------------------------------------------------------------------------------------------------
# pytest entry point
# -------------------------------------------------------------------------------------------------


def test_init_implemented_bits():
    import simrun

    simrun.run("ivory_accel_seq", "test_top_init_masks", "top_init_masks", "init_implemented_bits",
               testcase="init_implemented_bits")
