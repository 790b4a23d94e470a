"""Top-level tests of ivory_temp3w: init, readings, faults, alarms, registers, backpressure, reset.

Every test runs the DS1626 model, the bus monitor (the data sheet's AC table and the exact
figures of specification section 4.2) and the controller model, which checks every transfer
and predicts every beat and register value. The wrapper top scales sample_cycles and
eeprom_wait_cycles down; the part's EEPROM write and conversion times scale with them.
"""

from __future__ import annotations

from pathlib import Path

import random

import cocotb
from cocotb.triggers import Timer
from cocotbext.axi import AxiResp

import simrun
import temp3w_model as model
from temp3w_bench import CLK_NS, Temp3wBench
from temp3w_plant import (
    CFG_CPU,
    CFG_R0,
    CFG_R1,
    CMD_READ_CONFIG,
    CMD_READ_TEMP,
    CMD_READ_TH,
    CMD_READ_TL,
    FACTORY_CONFIG,
    POWER_UP_TEMP,
    now_ns,
    to_signed12,
)

REPO = Path(__file__).resolve().parents[2]
WRAPPER = REPO / "tests" / "temp3w" / "wrappers" / "tb_temp3w_cfg.sv"
FILE_LIST = REPO / "rtl" / "temp3w" / "temp3w.f"

# The scaled build: the default CLK divider (the data sheet's real bus timing), a sample period
# of 4,000 cycles (80 us) and an EEPROM wait of 1,500 cycles (30 us).
CFG = model.Cfg(clk_div=50, sample_cycles=4000, eeprom_wait_cycles=1500, fifo_depth=4)
# The fastest legal bus, the shortest sample period it allows and the smallest FIFO.
CFG_FAST = model.Cfg(clk_div=30, sample_cycles=30 * 64, eeprom_wait_cycles=300, fifo_depth=2)


def active_cfg() -> model.Cfg:
    """The configuration of the build that runs (the pytest function passes its divider)."""
    clk_div = int(cocotb.plusargs.get("temp3w_clk_div", CFG.clk_div))
    return CFG_FAST if clk_div == CFG_FAST.clk_div else CFG


def sample_ns(cfg):
    return cfg.sample_cycles * CLK_NS


def init_ns(cfg, writes=3):
    """Boot wait plus a full init with `writes` EEPROM writes, generously."""
    h_ns = cfg.half * CLK_NS
    return cfg.eeprom_wait_cycles * CLK_NS * (1 + writes) + (6 + 2 * writes) * 45 * h_ns + 2 * sample_ns(cfg)


def beats_of(frames):
    return [value for _, value in frames]


def fmt_beat(value):
    return (f"TIME={value & 0xFFFFFFFF:#010x} TEMP={(value >> 32) & 0xFFFF:#06x} "
            f"FLAGS={(value >> 48) & 0xFF:#04x} SEQ={(value >> 56) & 0xFF}")


def compare_beats(expected_readings, frames):
    expected = [r.beat for r in expected_readings if r.pushed]
    got = beats_of(frames)
    for index, (want, have) in enumerate(zip(expected, got)):
        assert want == have, f"beat {index}: got {fmt_beat(have)}, model {fmt_beat(want)}"
    assert len(got) == len(expected), f"{len(got)} beats received, the model expects {len(expected)}"


async def check_registers(bench, epoch, names=None):
    expected = epoch.registers()
    for address, value in expected.items():
        if names is not None and address not in names:
            continue
        got = await bench.read(address)
        if address == model.REG_STATUS and epoch.state == model.STATE_RUN:
            # ATTEMPTS is specified for INIT and FAILED only (STEP keeps the last init step).
            got &= ~0x70
            value &= ~0x70
        assert got == value, f"register {address:#05x}: {got:#x}, model {value:#x}"


async def finish(bench, applies=(), reinits=(), clears=()):
    bench.monitor.check()
    expectation = bench.expectation(applies=applies, reinits=reinits, clears=clears)
    if expectation.errors:
        bench.dut._log.info("transfers:\n" + describe(bench))
    expectation.check()
    check_alarms(bench, expectation)
    return expectation


def check_alarms(bench, expectation):
    expected = []
    for epoch in expectation.epochs:
        expected += epoch.alarm_changes
    # A reset clears both outputs: changes to (0, 0) at a reset assertion are the reset's.
    reset_times = [start for start, _ in bench.resets]
    got = [change for change in bench.alarm_changes
           if not (change[1:] == (0, 0) and any(abs(change[0] - t) < 1e-3 for t in reset_times))]
    assert got == expected, f"alarm output changes {got}, model {expected}"


# ----------------------------------------------------------------------------------------------
# Init
# ----------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def init_writes_only_what_differs(dut):
    """Each of CONFIG, TH and TL differs on a random subset; a second reset writes nothing."""
    cfg = active_cfg()
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    differ = [rng.random() < 0.5 for _ in range(3)]
    if not any(differ):
        differ[rng.randrange(3)] = True
    part_config = FACTORY_CONFIG if differ[0] else (CFG_R1 | CFG_R0 | CFG_CPU)
    part_th = rng.randrange(0x7D0) if differ[1] else 0x7D0
    part_tl = (0xC90 + 1 + rng.randrange(0x100)) & 0xFFF if differ[2] else 0xC90
    bench = Temp3wBench(dut, cfg, part_config=part_config, part_th=part_th, part_tl=part_tl)
    await bench.start()
    await Timer(init_ns(cfg, sum(differ)) + 3 * sample_ns(cfg), unit="ns")
    writes_first = len(bench.part.eeprom_writes)
    assert writes_first == sum(differ), f"{writes_first} EEPROM writes for {sum(differ)} differing values"
    assert bench.part.nv_config == 0xE and bench.part.th == 0x7D0 and bench.part.tl == 0xC90
    assert await bench.read(model.REG_EEPROM_WRITES) == sum(differ)
    await bench.reset()
    await Timer(init_ns(cfg, 0) + 3 * sample_ns(cfg), unit="ns")
    assert len(bench.part.eeprom_writes) == writes_first, "the second init wrote to the EEPROM"
    assert await bench.read(model.REG_EEPROM_WRITES) == 0
    expectation = await finish(bench)
    assert len(expectation.epochs) == 2
    for epoch in expectation.epochs:
        assert len(epoch.readings) >= 2, "no readings after init"
        assert epoch.readings[0].flags & model.FLAG_FIRST
    compare_beats(expectation.readings(), bench.frames)
    await check_registers(bench, expectation.last)


# ----------------------------------------------------------------------------------------------
# Readings
# ----------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def sixteen_readings(dut):
    """16 readings exactly sample_cycles apart on timebase_i, across its 2^32 wrap."""
    cfg = active_cfg()
    bench = Temp3wBench(dut, cfg, timebase_start=0xFFFFFFFF - 7 * cfg.sample_cycles)
    await bench.start()
    await bench.wait_for(lambda: len(bench.readings()) >= 16, init_ns(cfg) // CLK_NS + 17 * cfg.sample_cycles,
                         what="16 readings")
    await Timer(cfg.half * 100 * CLK_NS, unit="ns")
    expectation = await finish(bench)
    readings = expectation.readings()
    assert len(readings) >= 16
    stamps = [r.timestamp for r in readings]
    for first, second in zip(stamps, stamps[1:]):
        assert (second - first) & 0xFFFFFFFF == cfg.sample_cycles
    assert stamps[0] > stamps[-1], "the timestamps did not cross the 2^32 wrap"
    # RST rises 2 cycles after the cycle in which timebase_i equals the due time.
    for reading in readings:
        assert bench.timebase.value_at(reading.rst_rise_ns) == (reading.timestamp + 2) & 0xFFFFFFFF
    # Each reading is the temperature register's value when the command was taken.
    part_reads = [t.value_out for t in bench.part.read_transfers(CMD_READ_TEMP)]
    assert [r.value for r in readings] == part_reads[: len(readings)]
    compare_beats(readings, bench.frames)
    # tready high, FIFO empty: tvalid from cycle R_19 + 4, so the sink takes each beat at the
    # edge that ends that cycle.
    for reading, (accepted_ns, _) in zip(readings, bench.frames):
        assert abs(accepted_ns - (reading.response_ns + 2 * CLK_NS)) < 1e-3, (
            f"beat {reading.seq}: taken at {accepted_ns} ns, tvalid due from {reading.response_ns + CLK_NS} ns")
    await check_registers(bench, expectation.last)


# ----------------------------------------------------------------------------------------------
# Faults
# ----------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def readback_mismatch_retries(dut):
    """Verify reads that differ 1..3 times are retried and init completes; counters count them."""
    cfg = active_cfg()
    bench = Temp3wBench(dut, cfg, part_config=FACTORY_CONFIG, part_th=0x123, part_tl=0xD00)
    rng = bench.rng
    counts = {CMD_READ_CONFIG: rng.randint(1, 3), CMD_READ_TH: rng.randint(1, 3), CMD_READ_TL: rng.randint(1, 3)}
    await bench.start()
    # The first read of each step is the compare read; corrupt the verify reads that follow it.
    for command, count in counts.items():
        await bench.wait_for(lambda c=command: bench.part.read_transfers(c), init_ns(cfg, 12) // CLK_NS,
                             step_cycles=10, what=f"compare read {command:#x}")
        bench.part.corrupt_reads[command] = [count, 0x001]
    await bench.wait_for(lambda: len(bench.readings()) >= 2, init_ns(cfg, 12) // CLK_NS, what="2 readings")
    await Timer(cfg.half * 100 * CLK_NS, unit="ns")
    expectation = await finish(bench)
    epoch = expectation.last
    assert epoch.mismatches == sum(counts.values())
    assert epoch.eeprom_writes == 3 + sum(counts.values())
    assert epoch.state == model.STATE_RUN and epoch.readings
    compare_beats(expectation.readings(), bench.frames)
    await check_registers(bench, epoch)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def readback_mismatch_fails_then_reinit(dut):
    """A step whose verify differs four times is FAILED (IRQ, no transfers); REINIT recovers."""
    cfg = active_cfg()
    bench = Temp3wBench(dut, cfg, part_config=FACTORY_CONFIG)
    await bench.start()
    await bench.write(model.REG_IRQ_ENABLE, 0xFF)
    bench.part.ignore_writes = True
    await bench.wait_for(lambda: len(bench.part.eeprom_writes) >= 4, init_ns(cfg, 5) // CLK_NS, what="four writes")
    await Timer((cfg.eeprom_wait_cycles + 60 * cfg.half) * CLK_NS, unit="ns")
    status = await bench.read(model.REG_STATUS)
    assert status & 0x3 == model.STATE_FAILED, f"STATUS {status:#x}"
    assert int(dut.irq_o.value) == 1
    failed = await finish(bench)
    assert failed.last.state == model.STATE_FAILED and failed.last.attempts == 4
    await check_registers(bench, failed.last)
    transfers_at_fail = len(bench.monitor.transfers)
    await Timer(2 * sample_ns(cfg), unit="ns")
    assert len(bench.monitor.transfers) == transfers_at_fail, "transfers in FAILED"
    bench.part.ignore_writes = False
    await bench.write(model.REG_CONTROL, model.CTRL_REINIT)
    reinit_ns = now_ns()
    await Timer(init_ns(cfg, 1) + 3 * sample_ns(cfg), unit="ns")
    expectation = await finish(bench, reinits=[reinit_ns])
    epoch = expectation.last
    assert epoch.state == model.STATE_RUN and epoch.readings, "REINIT did not reach RUN"
    assert epoch.mismatches == 4 and epoch.irq & model.IRQ_FAILED
    compare_beats(expectation.readings(), bench.frames)
    await check_registers(bench, epoch)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def lost_setup_reinitializes(dut):
    """A brown-out that loses the EEPROM setup: LOST IRQ, init again, FIRST on the next beat."""
    cfg = active_cfg()
    bench = Temp3wBench(dut, cfg)
    await bench.start()
    await bench.wait_for(lambda: len(bench.readings()) >= 3, init_ns(cfg) // CLK_NS, what="3 readings")
    await Timer(cfg.half * 90 * CLK_NS, unit="ns")  # after the configuration read
    bench.part.brown_out()
    await bench.wait_for(lambda: len(bench.readings()) >= 7, init_ns(cfg, 3) // CLK_NS + 8 * cfg.sample_cycles,
                         what="readings after the brown-out")
    await Timer(cfg.half * 100 * CLK_NS, unit="ns")
    expectation = await finish(bench)
    epoch = expectation.last
    assert epoch.lost == 1 and epoch.irq & model.IRQ_LOST
    firsts = [r.seq for r in epoch.readings if r.flags & model.FLAG_FIRST]
    assert len(firsts) == 2, f"FIRST on readings {firsts}"
    # The part starts with its factory configuration, and the brown-out restores it: one
    # configuration write each time (TH and TL are the factory values).
    assert epoch.eeprom_writes == 2
    compare_beats(expectation.readings(), bench.frames)
    await check_registers(bench, epoch)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def power_cycle_keeps_setup(dut):
    """A power cycle that keeps the EEPROM is not a lost setup (specification section 11,
    limitation): no LOST, no init; the readings return the part's power-up temperature."""
    cfg = active_cfg()
    bench = Temp3wBench(dut, cfg)
    await bench.start()
    await bench.wait_for(lambda: len(bench.readings()) >= 3, init_ns(cfg) // CLK_NS, what="3 readings")
    await bench.wait_for(bench.idle_after_reading, 2 * cfg.sample_cycles, step_cycles=3, what="idle bus")
    bench.part.power_cycle()
    cycled = len(bench.readings())
    await bench.wait_for(lambda: len(bench.readings()) >= cycled + 4, 6 * cfg.sample_cycles, what="4 readings")
    await Timer(cfg.half * 100 * CLK_NS, unit="ns")
    expectation = await finish(bench)
    epoch = expectation.last
    assert epoch.lost == 0 and not epoch.irq & model.IRQ_LOST
    assert [r.value for r in epoch.readings[cycled:]] == [POWER_UP_TEMP] * (len(epoch.readings) - cycled)
    assert sum(1 for r in epoch.readings if r.flags & model.FLAG_FIRST) == 1
    compare_beats(expectation.readings(), bench.frames)
    await check_registers(bench, epoch)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def floating_dq(dut):
    """One reading with DQ floating is forwarded as SUSPECT; a part gone for good ends FAILED."""
    cfg = active_cfg()
    bench = Temp3wBench(dut, cfg)
    await bench.start()
    await bench.wait_for(lambda: len(bench.readings()) >= 2, init_ns(cfg) // CLK_NS, what="2 readings")
    # Float only during the next Read Temperature transfer.
    reads = len(bench.readings())
    while not (int(dut.t3w_rst_o.value) == 0 and len(bench.monitor.transfers)
               and bench.monitor.transfers[-1].command == CMD_READ_CONFIG):
        await Timer(CLK_NS, unit="ns")
    bench.part.float_dq = True
    await bench.wait_for(lambda: len(bench.readings()) > reads, 2 * cfg.sample_cycles, step_cycles=5,
                         what="the floating reading")
    bench.part.float_dq = False
    await bench.wait_for(lambda: len(bench.readings()) >= reads + 3, 4 * cfg.sample_cycles, what="later readings")
    # Now the part is gone: every read is all ones, from the next reading on.
    await bench.wait_for(bench.idle_after_reading, 2 * cfg.sample_cycles, step_cycles=3, what="idle bus")
    bench.part.float_dq = True
    await Timer(init_ns(cfg, 4) + 2 * sample_ns(cfg), unit="ns")
    expectation = await finish(bench)
    epoch = expectation.last
    suspects = [r for r in epoch.readings if r.flags & model.FLAG_SUSPECT]
    assert len(suspects) == 2 and all(r.value == 0xFFF for r in suspects)
    assert epoch.state == model.STATE_FAILED and epoch.lost == 1
    compare_beats(expectation.readings(), bench.frames)
    await check_registers(bench, epoch)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def out_of_range_readings(dut):
    """Readings at and beyond -55 and +125 degC: RANGE exactly beyond, forwarded, IRQ."""
    cfg = active_cfg()
    values = [0x7D0, 0x7D1, 0xC90, 0xC8F, 0x7FF, 0x800, 0x000, 0xFFE, 0x190]
    bench = Temp3wBench(dut, cfg)
    await bench.start()
    await bench.script_readings(values, init_ns(cfg) // CLK_NS + (len(values) + 2) * cfg.sample_cycles)
    expectation = await finish(bench)
    epoch = expectation.last
    got = {r.value: bool(r.flags & model.FLAG_RANGE) for r in epoch.readings}
    for value in values:
        signed = to_signed12(value)
        assert got[value] == (signed < -880 or signed > 2000), f"reading {value:#x}"
    assert epoch.irq & model.IRQ_RANGE
    compare_beats(expectation.readings(), bench.frames)
    await check_registers(bench, epoch)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def reinit_and_apply_during_init(dut):
    """REINIT and an APPLY of new TH written while init runs wait for its end, then init again."""
    cfg = active_cfg()
    bench = Temp3wBench(dut, cfg, part_config=FACTORY_CONFIG, part_th=0x100, part_tl=0xD00)
    await bench.start()
    # Inside the EEPROM wait of the configuration write.
    await bench.wait_for(lambda: bench.part.eeprom_writes, init_ns(cfg) // CLK_NS, step_cycles=10,
                         what="the first EEPROM write")
    await bench.write(model.REG_CONTROL, model.CTRL_REINIT)
    reinits = [now_ns()]
    pending = await bench.read(model.REG_CONTROL)
    assert pending & model.CTRL_REINIT, f"CONTROL {pending:#x}: REINIT not pending during init"
    # Inside the TH step: a new TH for the part.
    await bench.wait_for(lambda: bench.part.read_transfers(CMD_READ_TH), init_ns(cfg) // CLK_NS, step_cycles=10,
                         what="the TH step")
    new = model.Settings(th=0x321)
    await bench.write_settings(new)
    await bench.write(model.REG_CONTROL, model.CTRL_APPLY)
    applies = [(now_ns(), new)]
    await bench.wait_for(lambda: len(bench.readings()) >= 3, init_ns(cfg, 6) // CLK_NS + 4 * cfg.sample_cycles,
                         what="readings")
    await Timer(cfg.half * 100 * CLK_NS, unit="ns")
    expectation = await finish(bench, applies=applies, reinits=reinits)
    epoch = expectation.last
    assert bench.part.th == 0x321
    starts = [t for t in bench.monitor.completed() if t.command == model.CMD_START_CONVERT]
    assert len(starts) == 2, f"{len(starts)} Start Convert T transfers: init did not finish before it restarted"
    compare_beats(expectation.readings(), bench.frames)
    await check_registers(bench, epoch)


# ----------------------------------------------------------------------------------------------
# Alarms
# ----------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=14, timeout_unit="ms")
async def alarms_with_hysteresis(dut):
    """over_temp_o / under_temp_o set and clear at the exact thresholds, R_19 + 3 cycles."""
    cfg = active_cfg()
    bench = Temp3wBench(dut, cfg)
    rng = bench.rng
    high = rng.randint(200, 600)
    low = rng.randint(-400, -100)
    hyst = rng.randint(1, 40)
    values = [0, high, high + 1, high - hyst + 1, high - hyst, high + 5, 0, low, low - 1, low + hyst - 1,
              low + hyst, low - 7, high + 1, 0xFFF, low - 1, 0]
    await bench.start()
    await bench.write(model.REG_IRQ_ENABLE, model.IRQ_OVER | model.IRQ_UNDER)
    await bench.wait_for(lambda: len(bench.readings()) >= 1, init_ns(cfg) // CLK_NS, what="first reading")
    settings = model.Settings(high_limit=high & 0xFFFF, low_limit=low & 0xFFFF, hysteresis=hyst)
    apply_ns = await bench.apply_in_idle(settings)
    codes = [v & 0xFFF for v in values]
    await bench.script_readings(codes, (len(codes) + 3) * cfg.sample_cycles)
    expectation = await finish(bench, applies=[(apply_ns, settings)])
    epoch = expectation.last
    assert len(epoch.alarm_changes) >= 6
    for time_ns, _, _ in epoch.alarm_changes:
        reading = min(epoch.readings, key=lambda r: abs(r.response_ns - time_ns))
        # The target: within 4 cycles of the reading's last rising CLK edge.
        assert time_ns - (reading.response_ns - 3 * CLK_NS) <= 4 * CLK_NS
    compare_beats(expectation.readings(), bench.frames)
    await check_registers(bench, epoch)


# ----------------------------------------------------------------------------------------------
# Backpressure
# ----------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=14, timeout_unit="ms")
async def backpressure_drops_newest(dut):
    """tready low for ten sample periods: drop-newest, DROP on the next beat, DROPS; then random."""
    cfg = active_cfg()
    bench = Temp3wBench(dut, cfg)
    await bench.start()
    await bench.wait_for(lambda: len(bench.readings()) >= 2, init_ns(cfg) // CLK_NS, what="2 readings")
    bench.hold_tready(True)
    await Timer(10 * sample_ns(cfg), unit="ns")
    bench.hold_tready(False)
    await Timer(3 * sample_ns(cfg), unit="ns")
    task = bench.random_backpressure(duty=0.3, max_run=cfg.sample_cycles // 3)
    await Timer(12 * sample_ns(cfg), unit="ns")
    task.cancel()
    bench.hold_tready(False)
    await Timer(3 * sample_ns(cfg), unit="ns")
    expectation = await finish(bench)
    epoch = expectation.last
    assert epoch.drops >= 10 - cfg.fifo_depth, f"{epoch.drops} drops"
    dropped_next = [r for r in epoch.readings if r.flags & model.FLAG_DROP]
    assert dropped_next, "no beat carried DROP"
    compare_beats(expectation.readings(), bench.frames)
    await check_registers(bench, epoch)


# ----------------------------------------------------------------------------------------------
# Reset in operation
# ----------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def reset_at_random_points(dut):
    """Resets at random points of transfers: RST low and DQ released at once, boot wait, init."""
    cfg = active_cfg()
    bench = Temp3wBench(dut, cfg, part_config=FACTORY_CONFIG)
    await bench.start()
    rng = bench.rng
    for _ in range(8):
        # Let it run into init or streaming, then cut a transfer at a random bit.
        await Timer(rng.randint(cfg.eeprom_wait_cycles, cfg.eeprom_wait_cycles + 3 * cfg.sample_cycles) * CLK_NS,
                    unit="ns")
        while int(dut.t3w_rst_o.value) == 0:
            await Timer(CLK_NS, unit="ns")
        await Timer(rng.randrange(41 * cfg.half) * CLK_NS, unit="ns")
        await bench.reset(hold_cycles=rng.randint(1, 5))
    await Timer(init_ns(cfg, 3) + 4 * sample_ns(cfg), unit="ns")
    expectation = await finish(bench)
    cut = [t for t in bench.monitor.transfers if t.cut_by_reset]
    assert cut, "no reset landed in a transfer"
    assert expectation.last.readings, "no readings after the last reset"
    # Per epoch, the beats received are a prefix of the model's.
    frames = sorted(bench.frames)
    for index, epoch in enumerate(expectation.epochs):
        end = expectation.epochs[index + 1].release_ns if index + 1 < len(expectation.epochs) else float("inf")
        got = [v for t, v in frames if epoch.release_ns <= t < end]
        want = [r.beat for r in epoch.readings if r.pushed]
        assert got == want[: len(got)], f"epoch {index}: beats differ from the model"
    await check_registers(bench, expectation.last)


# ----------------------------------------------------------------------------------------------
# Register map
# ----------------------------------------------------------------------------------------------

# Section 10: reset value of every register (PARAMS, SAMPLE_CYCLES and EEPROM_WAIT from CFG).
def reset_values(cfg):
    return {
        model.REG_ID: model.ID_VALUE,
        model.REG_VERSION: model.VERSION_VALUE,
        model.REG_PARAMS: cfg.clk_div | cfg.fifo_depth << 16,
        model.REG_SAMPLE_CYCLES: cfg.sample_cycles,
        model.REG_EEPROM_WAIT: cfg.eeprom_wait_cycles,
        model.REG_CONTROL: 0,
        model.REG_STATUS: 0,
        model.REG_IRQ_STATUS: 0,
        model.REG_IRQ_ENABLE: 0,
        model.REG_CONFIG: 0x0E,
        model.REG_TH: 0x7D0,
        model.REG_TL: 0xC90,
        model.REG_HIGH_LIMIT: 0x07D0,
        model.REG_LOW_LIMIT: 0xFC90,
        model.REG_HYSTERESIS: 0x010,
        model.REG_PART_CONFIG: 0,
        model.REG_PART_TH: 0,
        model.REG_PART_TL: 0,
        model.REG_TEMP: 0,
        model.REG_TEMP_TIME: 0,
        model.REG_TEMP_MIN: 0x7FFF,
        model.REG_TEMP_MAX: 0x8000,
        model.REG_READINGS: 0,
        model.REG_DROPS: 0,
        model.REG_LOST_COUNT: 0,
        model.REG_EEPROM_WRITES: 0,
        model.REG_MISMATCHES: 0,
        model.REG_FIFO_STATUS: 0,
    }


# The stored bits of the writable registers.
WRITABLE_MASKS = {
    model.REG_IRQ_ENABLE: 0xFF,
    model.REG_CONFIG: 0xF,
    model.REG_TH: 0xFFF,
    model.REG_TL: 0xFFF,
    model.REG_HIGH_LIMIT: 0xFFFF,
    model.REG_LOW_LIMIT: 0xFFFF,
    model.REG_HYSTERESIS: 0xFFF,
}


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def register_reset_values_and_map(dut):
    """Reset values (read in the boot wait), SLVERR over the whole map, unmapped writes inert."""
    cfg = active_cfg()
    bench = Temp3wBench(dut, cfg)
    await bench.start()
    expected = reset_values(cfg)
    for address, value in expected.items():
        got = await bench.read(address)
        assert got == value, f"reset value of {address:#05x}: {got:#x}, specification {value:#x}"
    assert not bench.monitor.transfers, "a transfer within the boot wait"
    for address in range(0, 1 << 12, 4):
        value, resp = await bench.read_resp(address)
        if address in model.MAPPED:
            assert resp == AxiResp.OKAY, f"read {address:#05x}: {resp}"
        else:
            assert resp == AxiResp.SLVERR, f"read of unmapped {address:#05x}: {resp}"
            assert value == 0, f"read of unmapped {address:#05x} returned {value:#x}"
    for address in range(0, 1 << 12, 4):
        if address in model.MAPPED:
            continue
        resp = await bench.write_resp(address, 0xFFFFFFFF)
        assert resp == AxiResp.SLVERR, f"write to unmapped {address:#05x}: {resp}"
    # Init runs by now; the settings and constants must be untouched.
    for address in (model.REG_ID, model.REG_VERSION, model.REG_PARAMS, model.REG_SAMPLE_CYCLES,
                    model.REG_EEPROM_WAIT, model.REG_IRQ_ENABLE, *list(WRITABLE_MASKS)):
        got = await bench.read(address)
        assert got == expected[address], f"{address:#05x} after writes to unmapped addresses: {got:#x}"
    bench.monitor.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def register_writes_bits_and_strobes(dut):
    """Only the listed bits are stored; WSTRB per byte; read-only registers ignore writes."""
    cfg = active_cfg()
    bench = Temp3wBench(dut, cfg)
    await bench.start()
    for address, mask in WRITABLE_MASKS.items():
        await bench.write(address, 0xFFFFFFFF)
        assert await bench.read(address) == mask, f"{address:#05x} stores bits beyond {mask:#x}"
        await bench.write(address, 0)
        assert await bench.read(address) == 0
        # One byte at a time: the other bytes keep their value.
        shadow = 0
        for byte in range(4):
            value = bench.rng.randrange(256)
            result = await bench.axil.write(address + byte, bytes([value]))
            assert result.resp == AxiResp.OKAY
            shadow = (shadow & ~(0xFF << 8 * byte)) | value << 8 * byte
            got = await bench.read(address)
            assert got == shadow & mask, f"{address:#05x} after byte {byte}: {got:#x}, expected {shadow & mask:#x}"
    for address in (model.REG_ID, model.REG_VERSION, model.REG_PARAMS, model.REG_TEMP, model.REG_READINGS,
                    model.REG_TEMP_MIN, model.REG_FIFO_STATUS):
        before = await bench.read(address)
        await bench.write(address, 0x5A5A5A5A)
        assert await bench.read(address) == before, f"read-only {address:#05x} changed"
    bench.monitor.check()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def apply_only_between_transfers(dut):
    """APPLY written during a reading is taken after it: no torn transfer, then init with the
    new TH; limits-only APPLY keeps the due times; CLEAR_MINMAX; IRQ enable and W1C."""
    cfg = active_cfg()
    bench = Temp3wBench(dut, cfg)
    await bench.start()
    await bench.write(model.REG_IRQ_ENABLE, model.IRQ_APPLY_DONE)
    await bench.wait_for(lambda: len(bench.readings()) >= 2, init_ns(cfg) // CLK_NS, what="2 readings")
    # A limits-only apply in an idle window.
    limits = model.Settings(high_limit=0x0100, low_limit=0xFF00, hysteresis=0x20)
    applies = [(await bench.apply_in_idle(limits), limits)]
    # Taken once the engine is idle: at the end of the configuration read's gap (2H).
    await bench.cycles(2 * cfg.half + 10)
    irq_status = await bench.read(model.REG_IRQ_STATUS)
    irq_enable = await bench.read(model.REG_IRQ_ENABLE)
    assert irq_status & model.IRQ_APPLY_DONE, f"IRQ_STATUS {irq_status:#x} after an APPLY"
    assert int(dut.irq_o.value) == 1, (f"APPLY_DONE with its enable set does not raise irq_o"
                                       f" (IRQ_STATUS {irq_status:#x}, IRQ_ENABLE {irq_enable:#x})")
    await bench.write(model.REG_IRQ_STATUS, model.IRQ_APPLY_DONE)
    assert await bench.read(model.REG_IRQ_STATUS) & model.IRQ_APPLY_DONE == 0, "W1C did not clear APPLY_DONE"
    assert int(dut.irq_o.value) == 0
    # Min / max clear.
    await bench.wait_for(lambda: len(bench.readings()) >= 4, 3 * cfg.sample_cycles, what="2 more readings")
    await bench.write(model.REG_CONTROL, model.CTRL_CLEAR_MINMAX)
    clears = [now_ns()]
    assert await bench.read(model.REG_TEMP_MIN) == model.TEMP_MIN_RESET
    assert await bench.read(model.REG_TEMP_MAX) == model.TEMP_MAX_RESET
    # A TH change written while a reading runs.
    new = replace_settings(limits, th=0x640)
    await bench.write_settings(new)
    await bench.wait_for(lambda: int(dut.t3w_rst_o.value) == 1 and bench.monitor.transfers[-1].bits < 4,
                         2 * cfg.sample_cycles, step_cycles=1, what="a transfer starting")
    await bench.write(model.REG_CONTROL, model.CTRL_APPLY)
    applies.append((now_ns(), new))
    pending = await bench.read(model.REG_CONTROL)
    if int(dut.t3w_rst_o.value) == 1:
        assert pending & model.CTRL_APPLY, f"CONTROL {pending:#x}: APPLY not pending during a transfer"
    await bench.wait_for(lambda: bench.part.th == 0x640, init_ns(cfg, 1) // CLK_NS, what="TH written")
    await bench.wait_for(lambda: len(bench.readings()) >= 8, init_ns(cfg, 1) // CLK_NS + 4 * cfg.sample_cycles,
                         what="readings after the apply")
    await Timer(cfg.half * 100 * CLK_NS, unit="ns")
    assert await bench.read(model.REG_CONTROL) == 0
    expectation = await finish(bench, applies=applies, clears=clears)
    epoch = expectation.last
    assert epoch.settings.th == 0x640 and epoch.eeprom_writes == 2
    assert not [t for t in bench.monitor.transfers if t.end_ns is not None and not t.complete], "torn transfer"
    compare_beats(expectation.readings(), bench.frames)
    await check_registers(bench, epoch)
    assert await bench.read(model.REG_TH) == 0x640


def replace_settings(settings, **changes):
    from dataclasses import replace

    return replace(settings, **changes)


# ----------------------------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------------------------


def run_build(build_name, seed_name, cfg, testcase=None):
    simrun.run(
        toplevel="tb_temp3w_cfg",
        test_module="test_temp3w_top",
        build_name=build_name,
        seed_name=seed_name,
        file_list=FILE_LIST,
        tests_dir=REPO / "tests" / "temp3w",
        extra_sources=[WRAPPER],
        parameters=cfg.parameters(),
        plusargs=[f"+temp3w_clk_div={cfg.clk_div}"],
        testcase=testcase,
    )


def test_temp3w_top_scaled():
    """Every top-level test at the default bus timing, sample period and EEPROM wait scaled."""
    run_build("temp3w_top_scaled", "temp3w_top_scaled", CFG)


def test_temp3w_top_fast():
    """The fastest legal CLK, shortest sample period and smallest FIFO."""
    run_build("temp3w_top_fast", "temp3w_top_fast", CFG_FAST)



def describe(bench, count=12):
    lines = []
    for transfer in bench.monitor.transfers[:count]:
        cmd = "none" if transfer.command is None else f"{transfer.command:#04x}"
        lines.append(f"{transfer.start_ns:.0f}..{transfer.end_ns} cmd {cmd} bits {transfer.bits}"
                     f" read {transfer.read_value} write {transfer.write_value} line {transfer.line_bits}")
    for transfer in bench.part.transfers[:count]:
        lines.append(f"part {transfer.start_ns:.0f} cmd {transfer.command} out {transfer.value_out} in {transfer.value_in}")
    return "\n".join(lines)
